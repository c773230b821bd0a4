// Soft-path shared definitions

package brc_soft_pkg;

  import brc_pkg::*;

  // Sizes
  localparam int POS_W = 9;
  localparam int PTS_MAX = PAR_MAX;
  localparam int PTS_W = 6;
  localparam int COEF_MAX = PAR_MAX + 2;
  localparam int SNAP_COEF = PAR_MAX / 2 + 1;
  localparam int DEG_W = 6;
  localparam int REC_W = 4;
  localparam int REC_ROWS = PAR_MAX;
  localparam int REC_ROW_W = 6;
  localparam int P_MAX = 8;
  localparam int INTERP_LOG_W = 3;
  localparam int PSEL_LANES = 18;

  // Soft engines, each a re-encoder, P interpolators, a root counter and a corrector
  localparam int SOFT_ENGINES_MAX = 2;
  typedef logic [0:0] soft_engine_t;

  // Job table and record entries: four waiting jobs, and for each engine two jobs in INTERP, one
  // in CORR or COMMIT and one that retires
  localparam int REC_ENTRIES_MAX = 12;

  function automatic int soft_entries(input int engines);
    return 4 + 4 * engines;
  endfunction

  // Output beats still to leave, summed over streams
  localparam int BACKLOG_W = 14;
  typedef logic [BACKLOG_W-1:0] backlog_t;

  // Cycles from the stream order and remaining beats to the backlog sums formed from them
  localparam int BACKLOG_LAG = 2;

  // Beats of slack kept below the shortest deadline by the total backlog test: 13 for the beats
  // that arrive between a word's last input beat and the cycle after the test counts it, 2 each
  // for the lags of the long flags and of the limit, and 3 spare
  localparam int BACKLOG_MARGIN = 20;

  // Cycles from a soft candidate to its admission decision
  localparam int ADMIT_STAGES = 5;

  // Cycles before Ug at which a job expires, which admission and expiry both use
  localparam int REACH_LEAD = 3;

  // Job times that the scheduler keeps for its admission estimate
  localparam int JOB_SPAN_W = 16;
  typedef logic [JOB_SPAN_W-1:0] job_span_t;

  // Balanced adder tree of the scheduler's sums: up to TREE_TERMS terms, padded with zeros, each
  // level adding neighbours. A caller truncates the sum to its own width.
  localparam int TREE_TERMS = 16;
  localparam int TREE_W = JOB_SPAN_W + REC_W;
  typedef logic [TREE_W-1:0] tree_term_t;

  function automatic tree_term_t add_tree(input tree_term_t term[TREE_TERMS]);
    tree_term_t level[TREE_TERMS];
    level = term;
    for (int step = 1; step < TREE_TERMS; step *= 2) begin
      for (int i = 0; i < TREE_TERMS; i += 2 * step) begin
        level[i] = level[i] + level[i+step];
      end
    end
    return level[0];
  endfunction

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [REC_W-1:0] rec_idx_t;

  // Soft job as it passes from stage to stage
  typedef struct packed {
    brc_job_tag_t     job;
    rec_idx_t         rec;
    logic [N_W-1:0]   n;
    logic [PAR_W-1:0] parity;
    logic [PAR_W-1:0] rho;
    logic [PTS_W-1:0] points;
    logic [ETA_W-1:0] eta_job;
    rel_t             rel_keep;
    rel_t             rel_fix;
  } brc_soft_job_t;

  // Admission decision for a word that failed the hard verdict; info.job names the word
  typedef struct packed {
    logic          admitted;
    soft_engine_t  engine;
    brc_soft_job_t info;
  } brc_admit_t;

  // Admitted job as it enters the scheduler's job table
  typedef struct packed {
    brc_soft_job_t       info;
    soft_engine_t        engine;
    logic [STREAM_W-1:0] stream;
    logic [BUDGET_W-1:0] budget;
    job_span_t           decide;
    job_span_t           corr;
    time_t               prep_end;
  } brc_sched_entry_t;

  // One position of the unreliable set, in selection order
  typedef struct packed {
    pos_t pos;
    sym_t hard;
    sym_t second;
    logic erased;
  } brc_unrel_t;

  // Job record row: unreliable entry i and syndrome S_(i+1)
  typedef struct packed {
    brc_unrel_t unrel;
    sym_t       syndrome;
  } brc_rec_row_t;

  localparam int REC_ROW_BITS = $bits(brc_rec_row_t);

  // Record read request
  typedef struct packed {
    rec_idx_t             entry;
    logic [REC_ROW_W-1:0] row;
  } brc_rec_rd_t;

  // Interpolation point; y values already carry the coordinate transform
  typedef struct packed {
    logic [PTS_W-1:0] index;
    pos_t             pos;
    sym_t             y_hard;
    sym_t             y_second;
  } brc_point_t;

  // Minimal polynomial of one test vector, low coefficients only
  typedef struct packed {
    brc_job_tag_t         job;
    logic [TV_W-1:0]      index;
    logic                 last;
    logic [DEG_W-1:0]     q1_deg;
    sym_t [SNAP_COEF-1:0] q0;
    sym_t [SNAP_COEF-1:0] q1;
  } brc_snap_t;

  // Polynomial selection outcome of a job
  typedef struct packed {
    brc_job_tag_t         job;
    logic                 pass;
    logic [TV_W-1:0]      index;
    logic [DEG_W-1:0]     q1_deg;
    sym_t [SNAP_COEF-1:0] q0;
    sym_t [SNAP_COEF-1:0] q1;
  } brc_decision_t;

  // Checked result of the corrector, before the commit
  typedef struct packed {
    brc_job_tag_t        job;
    logic                ok;
    logic [ERRCNT_W-1:0] err_count;
    logic [TV_W-1:0]     tv_index;
  } brc_corr_result_t;

  // End of the commit pass
  typedef struct packed {
    brc_job_tag_t job;
    logic         integrity_ok;
  } brc_commit_done_t;

  // Interpolator range: 2^(eta_job - log2 P) vectors an interpolator, or one when 2^eta_job < P
  function automatic logic [TV_W:0] group_size(input logic [ETA_W-1:0] eta_job,
                                               input logic [INTERP_LOG_W-1:0] interps_log2);
    if (eta_job > ETA_W'(interps_log2)) begin
      return (TV_W + 1)'(1) << (eta_job - ETA_W'(interps_log2));
    end
    return (TV_W + 1)'(1);
  endfunction

  // Corrector bound T_corr of a job, from its start in brc_corr to the end of its commit. It
  // follows the corrector's schedule for the worst data: the last correction at position n - 1,
  // and with more than 33 points a second bank of corrections that fills at the end of the search.
  function automatic job_span_t corr_time(input logic [N_W-1:0] n, input logic [PAR_W-1:0] parity,
                                          input logic [PAR_W-1:0] rho);
    logic      [      1:0] full;
    logic      [      3:0] rest;
    logic      [      1:0] groups;
    job_span_t             m;
    job_span_t             period;
    job_span_t             search;
    job_span_t             loads;
    job_span_t             banks;
    job_span_t             evaluator;
    job_span_t             forney;
    job_span_t             commit;
    logic      [PAR_W-1:0] last;
    logic      [PAR_W-1:0] half;
    logic      [  N_W-1:0] rows;

    m = job_span_t'(parity);
    full = parity[5:4];
    rest = parity[3:0];
    groups = full + 2'(rest != '0);
    last = parity - 1'b1;
    half = last >> 1;
    period = m + job_span_t'(half) + job_span_t'(3);

    // End of the search, or of the folds of the loaded rows when a short word ends first
    search = job_span_t'(n) + m + job_span_t'(10);
    unique case (groups)
      2'd1:    loads = m + job_span_t'(18);
      2'd2:    loads = (m << 1) + job_span_t'(18);
      default: loads = (m << 1) + m + job_span_t'(18);
    endcase

    // Folds of the correction banks, two when up to 24 corrections are possible
    banks = (parity - rho >= PAR_W'(34)) ? m << 1 : m;

    // Evaluator and Forney steps of the solve
    unique case (groups)
      2'd1: begin
        evaluator = m + job_span_t'(1);
        forney    = period;
      end
      2'd2: begin
        evaluator = m + job_span_t'(18);
        forney    = period << 1;
      end
      default: begin
        evaluator = m + job_span_t'(51);
        forney    = (period << 1) + period;
      end
    endcase
    forney = forney + job_span_t'(last[3:0]) + job_span_t'(2);

    // Last check bank, result, grant and commit
    rows   = (n + N_W'(3)) >> 2;
    commit = job_span_t'(rows) + job_span_t'(16);

    return ((search > loads) ? search : loads) + banks + evaluator + forney + m
           + job_span_t'(6) + commit;
  endfunction

  // Test-vector mask of an index
  function automatic logic [TV_W-1:0] gray(input logic [TV_W-1:0] index);
    return index ^ (index >> 1);
  endfunction

endpackage : brc_soft_pkg
