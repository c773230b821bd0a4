// Boracite-RS shared definitions

package brc_pkg;

  // Field and code limits
  localparam int SYM_W = 10;
  localparam int LANES = 4;
  localparam int LLR_W = 5;
  localparam int LLR_MAG_W = 4;
  localparam int BIT_IDX_W = 4;
  localparam int N_MAX = 512;
  localparam int PAR_MAX = 48;
  localparam int ETA_MAX = 10;
  localparam int ROWS_MAX = N_MAX / LANES;

  localparam int N_W = 10;
  localparam int PAR_W = 6;
  localparam int ROW_W = 7;
  localparam int ROWCNT_W = 8;
  localparam int FILL_W = 2;
  localparam int ETA_W = 4;
  localparam int ERRCNT_W = 7;
  localparam int ERASCNT_W = 10;
  localparam int TV_W = 10;

  // Output reliability
  localparam int REL_W = 4;
  localparam int REL_CLASSES = 4;
  localparam int REL_CLASS_W = 2;
  localparam int MARGIN_W = 6;

  // Threshold adaptation
  localparam int WIN_W = 4;
  localparam int WIN_MAX = 10;
  localparam int PROBE_W = 3;
  localparam int HYST_W = 8;
  localparam int ADAPT_CNT_W = WIN_MAX + 1;

  // Streams, profiles and jobs
  localparam int STREAMS = 32;
  localparam int STREAM_W = 5;
  localparam int PROFILES = 4;
  localparam int PROF_W = 2;
  localparam int TAG_W = 16;
  localparam int SLOTS_MAX = 64;
  localparam int JOB_W = 6;
  localparam int GEN_W = 3;
  localparam int RETAIN_W = 2;

  // Time
  localparam int TIME_W = 24;
  localparam int DEADLINE_W = 20;
  localparam int GUARD_W = 16;
  localparam int BUDGET_W = 16;
  localparam int LATENCY_W = 16;

  // Bus widths
  localparam int DEC_IN_W = LANES * SYM_W * LLR_W;
  localparam int DEC_OUT_W = LANES * SYM_W;
  localparam int ENC_W = LANES * SYM_W;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;

  // LLR of a fully reliable zero bit
  localparam logic signed [LLR_W-1:0] LLR_STRONG_ZERO = 5'sd15;

  typedef logic [SYM_W-1:0] sym_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef llr_t [SYM_W-1:0] sym_llr_t;
  typedef logic [TIME_W-1:0] time_t;

  // Word outcome
  typedef enum logic [1:0] {
    OUTCOME_CLEAN         = 2'd0,
    OUTCOME_CORRECTED     = 2'd1,
    OUTCOME_UNCORRECTABLE = 2'd2
  } brc_outcome_e;

  // Reason for an uncorrectable word
  typedef enum logic [2:0] {
    REASON_NONE         = 3'd0,
    REASON_LENGTH       = 3'd1,
    REASON_PROFILE      = 3'd2,
    REASON_ERASURES     = 3'd3,
    REASON_NOT_ADMITTED = 3'd4,
    REASON_SOFT_FAILED  = 3'd5,
    REASON_INTEGRITY    = 3'd6,
    REASON_EXPIRED      = 3'd7
  } brc_reason_e;

  // Decoding path
  typedef struct packed {
    logic combined;
    logic soft_dec;
  } brc_path_t;

  // Job table state
  typedef enum logic [3:0] {
    JOB_FREE   = 4'd0,
    JOB_HARD   = 4'd1,
    JOB_QUEUED = 4'd2,
    JOB_REENC  = 4'd3,
    JOB_READY  = 4'd4,
    JOB_INTERP = 4'd5,
    JOB_CORR   = 4'd6,
    JOB_COMMIT = 4'd7,
    JOB_FINAL  = 4'd8
  } brc_job_state_e;

  typedef logic [REL_W-1:0] rel_t;

  // Reliability table of a profile
  typedef struct packed {
    rel_t [REL_CLASSES-1:0] keep;
    rel_t [REL_CLASSES-1:0] fix;
    rel_t                   soft_keep;
    rel_t                   soft_fix;
    rel_t                   unc_cap;
  } brc_rel_table_t;

  // Threshold adaptation of a profile
  typedef struct packed {
    logic                 adapt_en;
    logic [WIN_W-1:0]     win;
    logic [PROBE_W-1:0]   probe;
    logic [HYST_W-1:0]    hyst;
    logic [LLR_MAG_W-1:0] tau_min;
    logic [LLR_MAG_W-1:0] tau_max;
  } brc_adapt_cfg_t;

  // Hard verdict as the threshold controllers see it
  typedef struct packed {
    logic [PROF_W-1:0]    profile;
    logic [LLR_MAG_W-1:0] thresh;
    logic                 fail;
  } brc_adapt_evt_t;

  // Controller state reported per profile
  typedef struct packed {
    logic [ADAPT_CNT_W-1:0] last;
    logic [ADAPT_CNT_W-1:0] fails;
    logic [ADAPT_CNT_W-1:0] count;
    logic                   bound_seen;
    logic                   probing;
    logic                   at_bound;
    logic                   dir_up;
    logic [LLR_MAG_W-1:0]   tau;
  } brc_adapt_status_t;

  // Profile as programmed
  typedef struct packed {
    logic                  enable;
    logic                  soft_en;
    logic                  retain;
    logic                  out_parity;
    logic [N_W-1:0]        n;
    logic [N_W-1:0]        k;
    logic [ETA_W-1:0]      eta;
    logic [LLR_MAG_W-1:0]  erase_thresh;
    logic [DEADLINE_W-1:0] deadline;
    logic [GUARD_W-1:0]    expire_guard;
    logic [BUDGET_W-1:0]   soft_budget;
    brc_rel_table_t        rel;
    brc_adapt_cfg_t        adapt;
  } brc_profile_t;

  // Word geometry derived from n and k
  typedef struct packed {
    logic [N_W-1:0]      n;
    logic [N_W-1:0]      k;
    logic [PAR_W-1:0]    parity;
    logic [ROWCNT_W-1:0] rows;
    logic [FILL_W-1:0]   fill;
  } brc_geom_t;

  // Job identity; gen changes each time the slot is reallocated
  typedef struct packed {
    logic [GEN_W-1:0] gen;
    logic [JOB_W-1:0] id;
  } brc_job_tag_t;

  // Input tuser
  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [PROF_W-1:0]   profile;
    logic [STREAM_W-1:0] stream;
  } brc_dec_tuser_t;

  localparam int DEC_TUSER_W = $bits(brc_dec_tuser_t);

  // Word descriptor, fixed at the first beat and carried with the word
  typedef struct packed {
    brc_job_tag_t        job;
    logic [STREAM_W-1:0] stream;
    logic [TAG_W-1:0]    tag;
    logic [PROF_W-1:0]   profile_id;
    brc_profile_t        profile;
    brc_geom_t           geom;
    logic                combined;
  } brc_word_desc_t;

  // Per-symbol metrics
  typedef struct packed {
    sym_t                 hard;
    logic [LLR_MAG_W-1:0] reliability;
    logic [BIT_IDX_W-1:0] weak_bit;
    logic                 erased;
  } brc_sym_metric_t;

  // Beat from brc_ingest to brc_hdd; lane 0 holds the highest position
  typedef struct packed {
    logic                 sop;
    logic                 eop;
    logic [LANES-1:0]     force_erase;
    logic [LANES-1:0]     erased;
    rel_t [LANES-1:0]     reliability;
    sym_t [LANES-1:0]     hard;
    sym_llr_t [LANES-1:0] llr;
  } brc_beat_t;

  // Word end flags raised by brc_ingest
  typedef struct packed {
    logic length_err;
    logic profile_err;
  } brc_word_err_t;

  // Store row: four symbols, their erasure flags and their output reliabilities
  typedef struct packed {
    rel_t [LANES-1:0] rel;
    logic [LANES-1:0] erased;
    sym_t [LANES-1:0] sym;
  } brc_store_row_t;

  localparam int STORE_ROW_W = $bits(brc_store_row_t);

  // Store write
  typedef struct packed {
    logic [JOB_W-1:0] slot;
    logic [ROW_W-1:0] row;
    logic             last;
    brc_store_row_t   data;
  } brc_store_wr_t;

  // Hard verdict, known before pass 2 writes its first row
  typedef struct packed {
    brc_job_tag_t         job;
    logic                 ok;
    brc_reason_e          reason;
    logic [ERRCNT_W-1:0]  err_count;
    logic [ERASCNT_W-1:0] erasures;
    logic [MARGIN_W-1:0]  margin;
  } brc_verdict_t;

  // Pass-2 fan-out beat for the soft path and combining
  typedef struct packed {
    brc_job_tag_t                job;
    logic [ROW_W-1:0]            row;
    logic                        sop;
    logic                        eop;
    brc_sym_metric_t [LANES-1:0] metric;
    sym_llr_t [LANES-1:0]        llr;
  } brc_p2_beat_t;

  // Per-word output sideband
  typedef struct packed {
    logic [MARGIN_W-1:0] margin;
    logic [ERRCNT_W-1:0] err_count;
    brc_path_t           path;
    brc_reason_e         reason;
    brc_outcome_e        outcome;
    logic [TAG_W-1:0]    tag;
    logic [STREAM_W-1:0] stream;
  } brc_out_side_t;

  // Output tuser
  typedef struct packed {
    rel_t [LANES-1:0] lane_rel;
    brc_out_side_t    side;
    logic [LANES-1:0] lane_valid;
    logic [LANES-1:0] lane_erased;
  } brc_dec_out_tuser_t;

  localparam int DEC_OUT_TUSER_W = $bits(brc_dec_out_tuser_t);

  // Word released to the output
  typedef struct packed {
    logic [JOB_W-1:0] slot;
    brc_geom_t        geom;
    logic             out_parity;
    brc_out_side_t    side;
  } brc_release_t;

  // Completion record
  typedef struct packed {
    logic                 soft_engine;
    logic [MARGIN_W-1:0]  margin;
    logic [LATENCY_W-1:0] latency;
    logic                 retained;
    logic [RETAIN_W-1:0]  retain_slot;
    logic [TV_W-1:0]      tv_index;
    logic [ERASCNT_W-1:0] erasures;
    logic [ERRCNT_W-1:0]  err_count;
    brc_path_t            path;
    brc_reason_e          reason;
    brc_outcome_e         outcome;
    logic [TAG_W-1:0]     tag;
    logic [STREAM_W-1:0]  stream;
  } brc_record_t;

  localparam int RECORD_W = $bits(brc_record_t);

  // Final outcome event for the counters
  typedef struct packed {
    logic         valid;
    brc_outcome_e outcome;
    brc_reason_e  reason;
    brc_path_t    path;
  } brc_final_evt_t;

  // Interrupt sources, bit positions in IRQ_STATUS
  localparam int IRQ_REC_AVAIL = 0;
  localparam int IRQ_REC_DROP = 1;
  localparam int IRQ_LENGTH = 2;
  localparam int IRQ_INTEGRITY = 3;
  localparam int IRQ_COMBINE = 4;
  localparam int IRQ_UNCORRECTABLE = 5;
  localparam int IRQ_EXPIRED = 6;
  localparam int IRQ_APPLIED = 7;
  localparam int IRQ_ADAPT_BOUND = 8;
  localparam int IRQ_W = 9;

  // Reset table: every decoded symbol ranks above every uncorrectable one
  localparam brc_rel_table_t REL_TABLE_RESET = '{
      keep: '{REL_W'(15), REL_W'(14), REL_W'(13), REL_W'(12)},
      fix: '{REL_W'(11), REL_W'(10), REL_W'(9), REL_W'(8)},
      soft_keep: REL_W'(11),
      soft_fix: REL_W'(8),
      unc_cap: REL_W'(7)
  };

  // Reset adaptation: off, with a legal range around any threshold
  localparam brc_adapt_cfg_t ADAPT_RESET = '{
      adapt_en: 1'b0,
      win: WIN_W'(6),
      probe: PROBE_W'(2),
      hyst: HYST_W'(2),
      tau_min: LLR_MAG_W'(0),
      tau_max: LLR_MAG_W'(15)
  };

  // Reset profile 0: (458, 410), eta 10
  localparam brc_profile_t PROFILE_RESET0 = '{
      enable: 1'b1,
      soft_en: 1'b1,
      retain: 1'b0,
      out_parity: 1'b0,
      n: N_W'(458),
      k: N_W'(410),
      eta: ETA_W'(10),
      erase_thresh: LLR_MAG_W'(2),
      deadline: DEADLINE_W'(12000),
      expire_guard: GUARD_W'(600),
      soft_budget: BUDGET_W'(7000),
      rel: REL_TABLE_RESET,
      adapt: ADAPT_RESET
  };

  localparam brc_profile_t PROFILE_RESET_OFF = '{
      enable: 1'b0,
      soft_en: 1'b0,
      retain: 1'b0,
      out_parity: 1'b0,
      n: N_W'(458),
      k: N_W'(410),
      eta: ETA_W'(10),
      erase_thresh: LLR_MAG_W'(2),
      deadline: DEADLINE_W'(12000),
      expire_guard: GUARD_W'(600),
      soft_budget: BUDGET_W'(7000),
      rel: REL_TABLE_RESET,
      adapt: ADAPT_RESET
  };

  // Wrap-safe time order: a comes before b
  function automatic logic earlier(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // Earlier and later of two times, wrap-safe
  function automatic time_t time_min(input time_t a, input time_t b);
    return earlier(b, a) ? b : a;
  endfunction

  function automatic time_t time_max(input time_t a, input time_t b);
    return earlier(a, b) ? b : a;
  endfunction

  // Class of a hard-path word's margin, capped at the last table entry
  function automatic logic [REL_CLASS_W-1:0] rel_class(input logic [MARGIN_W-1:0] margin);
    logic [MARGIN_W-1:0] half;
    half = margin >> 1;
    return (half >= MARGIN_W'(REL_CLASSES - 1)) ? REL_CLASS_W'(REL_CLASSES - 1) : REL_CLASS_W'(half);
  endfunction

  // Channel reliability of a symbol of an uncorrectable word
  function automatic rel_t rel_capped(input logic [LLR_MAG_W-1:0] reliability, input rel_t cap);
    return (rel_t'(reliability) < cap) ? rel_t'(reliability) : cap;
  endfunction

  // Geometry of a profile
  function automatic brc_geom_t geom_of(input brc_profile_t p);
    brc_geom_t g;
    logic [N_W+1:0] padded;
    g.n = p.n;
    g.k = p.k;
    g.parity = PAR_W'(p.n - p.k);
    padded = {2'b00, p.n} + (N_W + 2)'(LANES - 1);
    g.rows = ROWCNT_W'(padded >> 2);
    g.fill = FILL_W'(-p.n);
    return g;
  endfunction

  // Profile limits
  function automatic logic profile_legal(input brc_profile_t p);
    logic [N_W-1:0] par;
    par = p.n - p.k;
    return (p.n <= N_W'(N_MAX)) && (p.k < p.n) && (par >= N_W'(2)) && (par <= N_W'(PAR_MAX))
        && (p.k >= par) && (p.eta >= ETA_W'(1)) && (p.eta <= ETA_W'(ETA_MAX))
        && ({6'd0, p.eta} <= par) && (p.adapt.win <= WIN_W'(WIN_MAX))
        && (p.adapt.tau_min <= p.adapt.tau_max)
        && (!p.adapt.adapt_en
            || ((p.erase_thresh >= p.adapt.tau_min) && (p.erase_thresh <= p.adapt.tau_max)));
  endfunction

endpackage : brc_pkg
