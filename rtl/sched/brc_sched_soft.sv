// Soft job control

`include "brc_assert.svh"

module brc_sched_soft
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS = 64,
    parameter int P          = 8
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Candidate, one cycle after its verdict
    input logic                         cand_valid_i,
    input brc_job_tag_t                 cand_job_i,
    input logic         [ STREAM_W-1:0] cand_stream_i,
    input brc_geom_t                    cand_geom_i,
    input logic         [ERASCNT_W-1:0] cand_rho_i,
    input logic                         cand_soft_en_i,
    input logic         [    ETA_W-1:0] cand_eta_i,
    input logic         [ BUDGET_W-1:0] cand_budget_i,

    // Guarded urgency of every stream
    input time_t ug_i[STREAMS],

    // Store level
    input logic             reserve_low_i,
    input logic             slot_freed_i,
    input logic [JOB_W-1:0] slot_freed_slot_i,

    // Admission decision
    output logic       admit_valid_o,
    output brc_admit_t admit_o,

    // End of a soft job
    output logic                        done_valid_o,
    output brc_job_tag_t                done_job_o,
    output brc_outcome_e                done_outcome_o,
    output brc_reason_e                 done_reason_o,
    output logic         [ERRCNT_W-1:0] done_err_count_o,
    output logic         [    TV_W-1:0] done_tv_index_o,

    // Soft units
    input  logic             rec_done_valid_i,
    input  brc_job_tag_t     rec_done_job_i,
    output logic             reenc_start_valid_o,
    output brc_soft_job_t    reenc_start_o,
    input  logic             reenc_start_ready_i,
    input  logic             reenc_done_valid_i,
    input  brc_job_tag_t     reenc_done_job_i,
    input  logic             interp_load_free_i,
    output logic             interp_start_valid_o,
    output brc_soft_job_t    interp_start_o,
    input  logic             interp_start_ready_i,
    input  logic             interp_done_valid_i,
    input  brc_job_tag_t     interp_done_job_i,
    input  logic             dec_valid_i,
    input  brc_decision_t    dec_i,
    output logic             dec_ready_o,
    output logic             corr_start_valid_o,
    output brc_soft_job_t    corr_start_o,
    input  logic             corr_start_ready_i,
    input  logic             corr_result_valid_i,
    input  brc_corr_result_t corr_result_i,
    output logic             commit_go_o,
    output brc_job_tag_t     commit_job_o,
    input  logic             commit_done_valid_i,
    input  brc_commit_done_t commit_done_i,
    output logic             abort_valid_o,
    output brc_job_tag_t     abort_job_o
);

  localparam int ENTRIES = REC_ENTRIES;
  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SEQ_W = REC_W + 1;
  localparam int SPAN_W = 16;
  localparam int SUM_W = SPAN_W + 3;
  localparam int WAIT_MAX = 4;
  localparam int COUNT_W = REC_W + 1;
  localparam logic [ENGINE_W-1:0] ENGINES_LOG2 = ENGINE_W'($clog2(P));
  localparam int PACE_W = 7;
  localparam int FIRST_W = 12;
  localparam int GROUP_W = TV_W + 1;
  localparam int PRODUCT_W = N_W + 14;

  // Engine handover gap after the last iteration of a job
  localparam int HANDOVER = 25;

  // Selection margin and the re-encoding bound, the fixed part of a new job's preparation
  localparam int PREP_FIXED = 24 + 1000;

  // Expiry tests run a few cycles behind the urgency, so they look this far ahead
  localparam time_t LEAD = time_t'(4);

  // Reciprocal of 18 for the root counter's pace, exact for n up to N_MAX
  localparam int RECIP18 = 3641;
  localparam int RECIP18_SHIFT = 16;

  typedef logic [REC_W-1:0] entry_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SPAN_W-1:0] span_t;
  typedef logic [ENTRIES-1:0] mask_t;

  if (P < 1 || P > P_MAX || (1 << $clog2(P)) != P) begin : g_bad_p
    $error("P must be a power of two from 1 to %0d", P_MAX);
  end

  // Wrap-safe time order
  function automatic logic earlier(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  function automatic logic older(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return diff[SEQ_W-1];
  endfunction

  function automatic logic [COUNT_W-1:0] popcount(input mask_t mask);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      count = count + COUNT_W'(mask[e]);
    end
    return count;
  endfunction

  // -------------------------------------------------------------------------
  // Job entries

  brc_job_state_e                state_q      [ENTRIES];
  brc_job_state_e                state_d      [ENTRIES];
  brc_soft_job_t                 info_q       [ENTRIES];
  logic           [STREAM_W-1:0] stream_q     [ENTRIES];
  logic           [BUDGET_W-1:0] budget_q     [ENTRIES];
  span_t                         span_q       [ENTRIES];
  seq_t                          seq_q        [ENTRIES];
  mask_t                         rec_done_q;
  mask_t                         rec_done_d;
  mask_t                         abort_need_q;
  mask_t                         abort_need_d;
  brc_outcome_e                  outcome_q    [ENTRIES];
  brc_outcome_e                  outcome_d    [ENTRIES];
  brc_reason_e                   reason_q     [ENTRIES];
  brc_reason_e                   reason_d     [ENTRIES];
  logic           [ERRCNT_W-1:0] err_count_q  [ENTRIES];
  logic           [    TV_W-1:0] tv_index_q   [ENTRIES];

  mask_t                         is_free;
  mask_t                         is_queued;
  mask_t                         is_reenc;
  mask_t                         is_ready;
  mask_t                         is_interp;
  mask_t                         is_corr;
  mask_t                         is_commit;
  mask_t                         is_final;
  mask_t                         waiting;
  mask_t                         pending;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      is_free[e]   = (state_q[e] == JOB_FREE);
      is_queued[e] = (state_q[e] == JOB_QUEUED);
      is_reenc[e]  = (state_q[e] == JOB_REENC);
      is_ready[e]  = (state_q[e] == JOB_READY);
      is_interp[e] = (state_q[e] == JOB_INTERP);
      is_corr[e]   = (state_q[e] == JOB_CORR);
      is_commit[e] = (state_q[e] == JOB_COMMIT);
      is_final[e]  = (state_q[e] == JOB_FINAL);
    end
    waiting = is_queued | is_reenc | is_ready;
    pending = waiting | is_interp | is_corr;
  end

  // Engine occupancy, for the start estimate of a new job
  logic                     engine_busy_q;
  brc_job_tag_t             engine_job_q;
  time_t                    engine_end_q;
  logic         [SUM_W-1:0] waiting_span_q;

  // -------------------------------------------------------------------------
  // Admission pipeline

  logic                     a2_valid_q;
  logic                     a3_valid_q;
  logic                     a4_valid_q;
  logic                     a5_valid_q;

  // Job description, filled in over the first stage and carried to the decision
  typedef struct packed {
    brc_soft_job_t       info;
    logic [STREAM_W-1:0] stream;
    logic                allowed;
    logic [BUDGET_W-1:0] budget;
  } cand_t;

  cand_t                 a2_q;
  cand_t                 a3_q;
  cand_t                 a4_q;
  cand_t                 a5_q;
  cand_t                 a1;

  logic  [ ROWCNT_W-1:0] a2_rows_q;
  logic  [   PACE_W-1:0] a2_pace_q;
  logic  [  FIRST_W-1:0] a3_first_q;
  logic  [  GROUP_W-1:0] a3_groups_q;
  logic  [   PACE_W-1:0] a3_step_q;
  logic  [  FIRST_W-1:0] a4_first_q;
  span_t                 a4_rest_q;
  time_t                 a4_finish_prep_q;
  span_t                 a5_span_q;
  time_t                 a5_finish_prep_q;
  time_t                 a5_finish_queue_q;
  time_t                 a5_urgency_q;

  // Points, test-vector exponent and root counter pace
  logic  [  ERASCNT_W:0] a1_rho_limit;
  logic  [    PAR_W-1:0] a1_points;
  logic  [PRODUCT_W-1:0] a1_pace_product;
  logic  [   PACE_W-1:0] a1_pace;

  always_comb begin
    a1_rho_limit = {1'b0, cand_rho_i} + (ERASCNT_W + 1)'(2);
    a1_points = cand_geom_i.parity - cand_rho_i[PAR_W-1:0];
    a1_pace_product = (PRODUCT_W'(cand_geom_i.n) + PRODUCT_W'(17)) * PRODUCT_W'(RECIP18);
    a1_pace = PACE_W'(a1_pace_product >> RECIP18_SHIFT);

    a1 = '0;
    a1.info.job = cand_job_i;
    a1.info.n = cand_geom_i.n;
    a1.info.parity = cand_geom_i.parity;
    a1.info.rho = cand_rho_i[PAR_W-1:0];
    a1.info.points = PTS_W'(a1_points);
    a1.info.eta_job = ({2'b00, cand_eta_i} < a1_points) ? cand_eta_i : ETA_W'(a1_points);
    a1.stream = cand_stream_i;
    a1.budget = cand_budget_i;
    a1.allowed = cand_soft_en_i && (a1_rho_limit <= (ERASCNT_W + 1)'(cand_geom_i.parity));
  end

  // Iteration length and the first interpolation
  logic [  PTS_W-1:0] a2_iter;
  logic [GROUP_W-1:0] a2_group;

  always_comb begin
    a2_iter  = PTS_W'((a2_q.info.points + PTS_W'(3)) >> 1) + PTS_W'(4);
    a2_group = group_size(a2_q.info.eta_job, ENGINES_LOG2);
  end

  // Engine span and both finish estimates
  time_t a4_base;
  time_t a4_urgency;

  assign a4_base    = engine_busy_q ? engine_end_q : time_i;
  assign a4_urgency = ug_i[a4_q.stream];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
      a3_valid_q <= 1'b0;
      a4_valid_q <= 1'b0;
      a5_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= cand_valid_i;
      a3_valid_q <= a2_valid_q;
      a4_valid_q <= a3_valid_q;
      a5_valid_q <= a4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_i) begin
      a2_q      <= a1;
      a2_rows_q <= cand_geom_i.rows;
      a2_pace_q <= a1_pace;
    end
    if (a2_valid_q) begin
      a3_q <= a2_q;
      a3_first_q <= FIRST_W'(a2_q.info.points * a2_iter);
      a3_groups_q <= a2_group - 1'b1;
      a3_step_q <= (PACE_W'(a2_iter) > a2_pace_q) ? PACE_W'(a2_iter) : a2_pace_q;
      a4_finish_prep_q <= time_i + time_t'(a2_rows_q) + time_t'(a2_q.info.parity)
                          + time_t'(PREP_FIXED) + time_t'(a2_q.budget);
    end
    if (a3_valid_q) begin
      a4_q       <= a3_q;
      a4_first_q <= a3_first_q;
      a4_rest_q  <= span_t'(span_t'(a3_groups_q) * span_t'(a3_step_q));
    end
    if (a4_valid_q) begin
      a5_q              <= a4_q;
      a5_span_q         <= span_t'(a4_first_q) + span_t'(a4_rest_q) + span_t'(HANDOVER);
      a5_finish_prep_q  <= a4_finish_prep_q;
      a5_finish_queue_q <= a4_base + time_t'(waiting_span_q) + time_t'(a4_q.budget);
      a5_urgency_q      <= a4_urgency;
    end
  end

  logic  a5_fits;
  logic  a5_room;
  logic  a5_admit;
  mask_t free_pick;

  always_comb begin
    free_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (is_free[e]) begin
        free_pick = mask_t'(1) << e;
      end
    end
  end

  logic a5_late_prep;
  logic a5_late_queue;

  assign a5_late_prep  = earlier(a5_urgency_q, a5_finish_prep_q);
  assign a5_late_queue = earlier(a5_urgency_q, a5_finish_queue_q);
  assign a5_fits       = !a5_late_prep && !a5_late_queue;
  assign a5_room       = (popcount(waiting) < COUNT_W'(WAIT_MAX)) && (is_free != '0);
  assign a5_admit      = a5_valid_q && a5_q.allowed && a5_room && a5_fits;

  // -------------------------------------------------------------------------
  // Expiry tests
  //
  // X1 looks up the guarded urgency of each job's stream, X2 tests it against the
  // clock and subtracts the budget, X3 tests whether the job can still finish. A
  // new entry is tested only once its own values have passed all three stages.

  time_t       ug_job_q   [ENTRIES];
  time_t       ug_budget_q[ENTRIES];
  mask_t       reached_q;
  mask_t       hopeless_q;
  logic  [1:0] settle_q   [ENTRIES];
  mask_t       settled;
  time_t       time_lead;

  assign time_lead = time_i + LEAD;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      ug_job_q[e]    <= ug_i[stream_q[e]];
      ug_budget_q[e] <= ug_job_q[e] - time_t'(budget_q[e]);
      reached_q[e]   <= !earlier(time_lead, ug_job_q[e]);
      hopeless_q[e]  <= earlier(ug_budget_q[e], time_lead);
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      settled[e] = (settle_q[e] == 2'd3);
    end
  end

  // Reserve expiry fires once while the store is at its reserve, and again only after the
  // word it expired has left or the store has recovered
  logic               reserve_low_q;
  logic               reserve_armed_q;
  logic  [SLOT_W-1:0] reserve_slot_q;
  mask_t              oldest_q;
  mask_t              queue_head_q;

  // The engines take a job only while brc_psel can hold one more decision
  logic               interp_room;

  assign interp_room = (popcount(is_interp) < COUNT_W'(2));

  // Expire now
  mask_t expire_reach;
  mask_t expire_hopeless;
  mask_t expire_reserve;
  mask_t expire;
  mask_t dispatch_try;

  always_comb begin
    dispatch_try    = is_ready & {ENTRIES{interp_start_ready_i && interp_room}};
    expire_reach    = pending & settled & reached_q;
    expire_hopeless = waiting & settled & hopeless_q & ({ENTRIES{!engine_busy_q}} | dispatch_try);
    expire_reserve  = pending & oldest_q & {ENTRIES{reserve_low_q && reserve_armed_q}};
    expire          = expire_reach | expire_hopeless | expire_reserve;
  end

  // -------------------------------------------------------------------------
  // Stage handoffs

  function automatic brc_soft_job_t pick_info(input mask_t pick,
                                              input brc_soft_job_t info[ENTRIES]);
    brc_soft_job_t value;
    value = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick[e]) begin
        value = value | info[e];
      end
    end
    return value;
  endfunction

  function automatic span_t pick_span(input mask_t pick, input span_t span[ENTRIES]);
    span_t value;
    value = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick[e]) begin
        value = value | span[e];
      end
    end
    return value;
  endfunction

  mask_t match_rec;
  mask_t match_reenc;
  mask_t match_dec;
  mask_t match_result;
  mask_t match_commit;
  mask_t reenc_pick;
  mask_t interp_pick;
  logic  reenc_go;
  logic  interp_go;
  logic  dec_hit;
  logic  corr_go;
  logic  commit_grant;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match_rec[e]    = rec_done_valid_i && is_queued[e] && !rec_done_q[e]
                        && (info_q[e].job == rec_done_job_i);
      match_reenc[e] = reenc_done_valid_i && is_reenc[e] && (info_q[e].job == reenc_done_job_i);
      match_dec[e] = dec_valid_i && is_interp[e] && (info_q[e].job == dec_i.job);
      match_result[e] = corr_result_valid_i && is_corr[e] && (info_q[e].job == corr_result_i.job);
      match_commit[e] = commit_done_valid_i && is_commit[e] && (info_q[e].job == commit_done_i.job);
    end

    // Oldest queued job whose record is written, one job in REENC or READY at a time
    reenc_pick = queue_head_q & is_queued & rec_done_q & ~expire;
    reenc_go    = (reenc_pick != '0) && ((is_reenc | is_ready) == '0) && interp_load_free_i
                  && reenc_start_ready_i;

    // Ready job that passed the dispatch test, while brc_psel has room for its decision
    interp_pick = is_ready & ~expire;
    interp_go = (interp_pick != '0) && interp_start_ready_i && interp_room;

    // A passing decision moves on together with the corrector start
    dec_hit = (match_dec != '0);
    corr_go     = dec_hit && dec_i.pass && ((match_dec & expire) == '0) && corr_start_ready_i
                  && ((is_corr | is_commit) == '0);

    // Commit only a result that is still in time
    commit_grant = ((match_result & ~expire) != '0) && corr_result_i.ok;
  end

  assign reenc_start_valid_o  = reenc_go;
  assign reenc_start_o        = pick_info(reenc_pick, info_q);
  assign interp_start_valid_o = interp_go;
  assign interp_start_o       = pick_info(interp_pick, info_q);
  assign corr_start_valid_o   = corr_go;
  assign corr_start_o         = pick_info(match_dec, info_q);

  // A failing decision is taken at once. A stale one is left for the abort to clear, so
  // that a passing decision is only ever taken with the corrector start.
  assign dec_ready_o          = dec_hit && (!dec_i.pass || corr_go);

  // -------------------------------------------------------------------------
  // Entry update

  mask_t         retire_pick;
  mask_t         alloc_pick;
  seq_t          alloc_seq_q;
  brc_soft_job_t retire_info;
  brc_soft_job_t reserve_info;
  brc_job_tag_t  retire_job;
  brc_job_tag_t  reserve_job;

  assign retire_info  = pick_info(retire_pick, info_q);
  assign reserve_info = pick_info(expire_reserve, info_q);
  assign retire_job   = retire_info.job;
  assign reserve_job  = reserve_info.job;

  always_comb begin
    retire_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (is_final[e]) begin
        retire_pick = mask_t'(1) << e;
      end
    end
  end

  assign alloc_pick = free_pick & {ENTRIES{a5_admit}};

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      state_d[e]      = state_q[e];
      outcome_d[e]    = outcome_q[e];
      reason_d[e]     = reason_q[e];
      rec_done_d[e]   = rec_done_q[e] || match_rec[e];
      abort_need_d[e] = abort_need_q[e];

      if (is_free[e]) begin
        if (alloc_pick[e]) begin
          state_d[e]    = JOB_QUEUED;
          rec_done_d[e] = 1'b0;
        end
      end else if (is_final[e]) begin
        if (retire_pick[e]) begin
          state_d[e] = JOB_FREE;
        end
      end else if (expire[e]) begin
        state_d[e]      = JOB_FINAL;
        outcome_d[e]    = OUTCOME_UNCORRECTABLE;
        reason_d[e]     = REASON_EXPIRED;
        abort_need_d[e] = !(is_queued[e] && rec_done_q[e]);
      end else begin
        unique case (state_q[e])
          JOB_QUEUED: begin
            if (reenc_go && reenc_pick[e]) begin
              state_d[e] = JOB_REENC;
            end
          end
          JOB_REENC: begin
            if (match_reenc[e]) begin
              state_d[e] = JOB_READY;
            end
          end
          JOB_READY: begin
            if (interp_go) begin
              state_d[e] = JOB_INTERP;
            end
          end
          JOB_INTERP: begin
            if (match_dec[e] && !dec_i.pass) begin
              state_d[e]      = JOB_FINAL;
              outcome_d[e]    = OUTCOME_UNCORRECTABLE;
              reason_d[e]     = REASON_SOFT_FAILED;
              abort_need_d[e] = 1'b0;
            end else if (match_dec[e] && corr_go) begin
              state_d[e] = JOB_CORR;
            end
          end
          JOB_CORR: begin
            if (match_result[e] && !corr_result_i.ok) begin
              state_d[e]      = JOB_FINAL;
              outcome_d[e]    = OUTCOME_UNCORRECTABLE;
              reason_d[e]     = REASON_SOFT_FAILED;
              abort_need_d[e] = 1'b0;
            end else if (match_result[e]) begin
              state_d[e] = JOB_COMMIT;
            end
          end
          JOB_COMMIT: begin
            if (match_commit[e]) begin
              state_d[e] = JOB_FINAL;
              outcome_d[e] = commit_done_i.integrity_ok ? OUTCOME_CORRECTED : OUTCOME_UNCORRECTABLE;
              reason_d[e] = commit_done_i.integrity_ok ? REASON_NONE : REASON_INTEGRITY;
              abort_need_d[e] = 1'b0;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        state_q[e]  <= JOB_FREE;
        settle_q[e] <= '0;
      end
      rec_done_q   <= '0;
      abort_need_q <= '0;
      alloc_seq_q  <= '0;
    end else begin
      state_q      <= state_d;
      rec_done_q   <= rec_done_d;
      abort_need_q <= abort_need_d;
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_pick[e]) begin
          settle_q[e] <= '0;
        end else if (settle_q[e] != 2'd3) begin
          settle_q[e] <= settle_q[e] + 1'b1;
        end
      end
      if (a5_admit) begin
        alloc_seq_q <= alloc_seq_q + 1'b1;
      end
    end
  end

  // Entry data
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      outcome_q[e] <= outcome_d[e];
      reason_q[e]  <= reason_d[e];
      if (alloc_pick[e]) begin
        info_q[e]      <= a5_q.info;
        info_q[e].rec  <= entry_t'(e);
        stream_q[e]    <= a5_q.stream;
        budget_q[e]    <= a5_q.budget;
        span_q[e]      <= a5_span_q;
        seq_q[e]       <= alloc_seq_q;
        err_count_q[e] <= '0;
        tv_index_q[e]  <= '0;
      end
      if (match_result[e] && commit_grant) begin
        err_count_q[e] <= corr_result_i.err_count;
        tv_index_q[e]  <= corr_result_i.tv_index;
      end
    end
  end

  // Oldest queued job and oldest pending job, a cycle behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q <= '0;
      oldest_q     <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        queue_head_q[e] <= is_queued[e];
        oldest_q[e]     <= pending[e];
        for (int f = 0; f < ENTRIES; f++) begin
          if ((f != e) && is_queued[f] && older(seq_q[f], seq_q[e])) begin
            queue_head_q[e] <= 1'b0;
          end
          if ((f != e) && pending[f] && older(seq_q[f], seq_q[e])) begin
            oldest_q[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Engines, and the spans of the waiting jobs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_busy_q  <= 1'b0;
      engine_job_q   <= '0;
      engine_end_q   <= '0;
      waiting_span_q <= '0;
    end else begin
      logic [SUM_W-1:0] sum;
      sum = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (waiting[e]) begin
          sum = sum + SUM_W'(span_q[e]);
        end
      end
      waiting_span_q <= sum;

      if (interp_go) begin
        engine_busy_q <= 1'b1;
        engine_job_q  <= interp_start_o.job;
        engine_end_q  <= time_i + time_t'(pick_span(interp_pick, span_q));
      end else if (interp_done_valid_i && (interp_done_job_i == engine_job_q)) begin
        engine_busy_q <= 1'b0;
      end else if (((retire_pick & abort_need_q) != '0) && (retire_job == engine_job_q)) begin
        engine_busy_q <= 1'b0;
      end
    end
  end

  // Reserve arming
  logic reserve_fire;

  assign reserve_fire = (expire_reserve != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_low_q   <= 1'b0;
      reserve_armed_q <= 1'b1;
      reserve_slot_q  <= '0;
    end else begin
      reserve_low_q <= reserve_low_i;
      if (reserve_fire) begin
        reserve_armed_q <= 1'b0;
        reserve_slot_q  <= reserve_job.id[SLOT_W-1:0];
      end else if (!reserve_low_q
                   || (slot_freed_i && (slot_freed_slot_i[SLOT_W-1:0] == reserve_slot_q))) begin
        reserve_armed_q <= 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Outputs

  logic                        admit_valid_q;
  brc_admit_t                  admit_q;
  logic                        done_valid_q;
  brc_job_tag_t                done_job_q;
  brc_outcome_e                done_outcome_q;
  brc_reason_e                 done_reason_q;
  logic         [ERRCNT_W-1:0] done_err_count_q;
  logic         [    TV_W-1:0] done_tv_index_q;
  logic                        abort_valid_q;
  brc_job_tag_t                abort_job_q;
  logic                        commit_go_q;
  brc_job_tag_t                commit_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_valid_q <= 1'b0;
      done_valid_q  <= 1'b0;
      abort_valid_q <= 1'b0;
      commit_go_q   <= 1'b0;
    end else begin
      admit_valid_q <= a5_valid_q;
      done_valid_q  <= (retire_pick != '0);
      abort_valid_q <= ((retire_pick & abort_need_q) != '0);
      commit_go_q   <= commit_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a5_valid_q) begin
      admit_q.admitted <= a5_admit;
      admit_q.info     <= a5_q.info;
      admit_q.info.rec <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_pick[e]) begin
          admit_q.info.rec <= entry_t'(e);
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (retire_pick[e]) begin
        done_job_q       <= info_q[e].job;
        done_outcome_q   <= outcome_q[e];
        done_reason_q    <= reason_q[e];
        done_err_count_q <= (outcome_q[e] == OUTCOME_CORRECTED) ? err_count_q[e] : '0;
        done_tv_index_q  <= (outcome_q[e] == OUTCOME_CORRECTED) ? tv_index_q[e] : '0;
        abort_job_q      <= info_q[e].job;
      end
    end
    if (commit_grant) begin
      commit_job_q <= corr_result_i.job;
    end
  end

  assign admit_valid_o    = admit_valid_q;
  assign admit_o          = admit_q;
  assign done_valid_o     = done_valid_q;
  assign done_job_o       = done_job_q;
  assign done_outcome_o   = done_outcome_q;
  assign done_reason_o    = done_reason_q;
  assign done_err_count_o = done_err_count_q;
  assign done_tv_index_o  = done_tv_index_q;
  assign abort_valid_o    = abort_valid_q;
  assign abort_job_o      = abort_job_q;
  assign commit_go_o      = commit_go_q;
  assign commit_job_o     = commit_job_q;

  // The decision's polynomials go to the corrector, not here
  logic unused_dec;
  assign unused_dec = ^{dec_i.index, dec_i.q1_deg, dec_i.q0, dec_i.q1, cand_geom_i.k,
                        cand_geom_i.fill, retire_info, reserve_info, reserve_job.gen};

  if (SLOT_W < JOB_W) begin : g_narrow_slots
    logic unused_slot_bits;
    assign unused_slot_bits = ^slot_freed_slot_i[JOB_W-1:SLOT_W];
  end

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  // Tags aborted in this and the last cycle, whose late messages are dropped
  brc_job_tag_t                    abort_last_q;
  logic                            abort_last_valid_q;
  logic         [ADMIT_STAGES-1:0] cand_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_last_valid_q <= 1'b0;
      abort_last_q       <= '0;
      cand_delay_q       <= '0;
    end else begin
      abort_last_valid_q <= abort_valid_o;
      abort_last_q       <= abort_job_o;
      cand_delay_q       <= {cand_delay_q[ADMIT_STAGES-2:0], cand_valid_i};
    end
  end

  function automatic logic known_tag(input brc_job_tag_t tag, input mask_t expected,
                                     input mask_t states, input brc_soft_job_t info[ENTRIES],
                                     input logic aborted, input brc_job_tag_t abort_tag,
                                     input logic last, input brc_job_tag_t last_tag);
    logic found;
    found = (aborted && (abort_tag == tag)) || (last && (last_tag == tag));
    for (int e = 0; e < ENTRIES; e++) begin
      if ((expected[e] || states[e]) && (info[e].job == tag)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic rec_done_known;
  logic reenc_done_known;
  logic dec_known;
  logic result_known;
  logic commit_known;

  assign rec_done_known = known_tag(
      rec_done_job_i,
      is_queued,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign reenc_done_known = known_tag(
      reenc_done_job_i,
      is_reenc,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign dec_known = known_tag(
      dec_i.job,
      is_interp,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign result_known = known_tag(
      corr_result_i.job,
      is_corr,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign commit_known = known_tag(commit_done_i.job, is_commit, '0, info_q, 1'b0, '0, 1'b0, '0);

  // Candidates far enough apart for the queue state to settle, one decision each
  `BRC_ASSERT(a_cand_spacing, !(cand_valid_i && (a2_valid_q || a3_valid_q)), clk_i, rst_ni)
  `BRC_ASSERT(a_admit_timing, admit_valid_o == cand_delay_q[ADMIT_STAGES-1], clk_i, rst_ni)
  `BRC_ASSERT(a_alloc_free, (alloc_pick & ~is_free) == '0, clk_i, rst_ni)

  // Stage occupancy
  `BRC_ASSERT(a_waiting_max, popcount(waiting) <= COUNT_W'(WAIT_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_reenc_one, popcount(is_reenc | is_ready) <= COUNT_W'(1), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_two, popcount(is_interp) <= COUNT_W'(2), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_one, popcount(is_corr | is_commit) <= COUNT_W'(1), clk_i, rst_ni)
  `BRC_ASSERT(a_one_match, popcount(match_dec) <= COUNT_W'(1), clk_i, rst_ni)

  // No handoff of an expiring job, no commit after expiry
  `BRC_ASSERT(a_reenc_live, !reenc_start_valid_o || ((reenc_pick & expire) == '0), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_live, !interp_start_valid_o || ((interp_pick & expire) == '0), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_live, !corr_start_valid_o || ((match_dec & expire) == '0), clk_i, rst_ni)
  `BRC_ASSERT(a_commit_live, !commit_go_o || known_tag(commit_job_o, is_commit, '0, info_q, 1'b0,
                                                       '0, 1'b0, '0), clk_i, rst_ni)
  `BRC_ASSERT(a_commit_kept, (is_commit & expire) == '0, clk_i, rst_ni)

  // An abort names the job that expired with it
  `BRC_ASSERT(
      a_abort_expired,
      !abort_valid_o || (done_valid_o && (done_job_o == abort_job_o) && (done_reason_o == REASON_EXPIRED)),
      clk_i, rst_ni)

  // Messages name a job in the stage that sends them, or one that has just expired
  `BRC_ASSERT(a_rec_done_tag, !rec_done_valid_i || rec_done_known, clk_i, rst_ni)
  `BRC_ASSERT(a_reenc_done_tag, !reenc_done_valid_i || reenc_done_known, clk_i, rst_ni)
  `BRC_ASSERT(a_dec_tag, !dec_valid_i || dec_known, clk_i, rst_ni)
  `BRC_ASSERT(a_result_tag, !corr_result_valid_i || result_known, clk_i, rst_ni)
  `BRC_ASSERT(a_commit_tag, !commit_done_valid_i || commit_known, clk_i, rst_ni)

  // Every live entry holds its own record entry and a distinct job
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      `BRC_ASSERT(a_job_unique, is_free[e] || is_free[f] || (info_q[e].job != info_q[f].job), clk_i,
                  rst_ni)
    end
    `BRC_ASSERT(a_rec_own, is_free[e] || (info_q[e].rec == entry_t'(e)), clk_i, rst_ni)
  end

  `BRC_COVER(c_admit, a5_admit, clk_i, rst_ni)
  `BRC_COVER(c_refuse_full, a5_valid_q && a5_q.allowed && !a5_room, clk_i, rst_ni)
  `BRC_COVER(c_refuse_late, a5_valid_q && a5_q.allowed && a5_room && !a5_fits, clk_i, rst_ni)
  `BRC_COVER(c_expire_reach, expire_reach != '0, clk_i, rst_ni)
  `BRC_COVER(c_expire_hopeless, expire_hopeless != '0, clk_i, rst_ni)
  `BRC_COVER(c_expire_reserve, reserve_fire, clk_i, rst_ni)
  `BRC_COVER(c_expire_interp, (expire & is_interp) != '0, clk_i, rst_ni)
  `BRC_COVER(c_expire_corr, (expire & is_corr) != '0, clk_i, rst_ni)
  `BRC_COVER(c_dispatch_refused, (dispatch_try & expire) != '0, clk_i, rst_ni)
  `BRC_COVER(c_two_retire, popcount(is_final) > COUNT_W'(1), clk_i, rst_ni)
`endif

endmodule : brc_sched_soft
