// Soft admission pipeline

`include "brc_assert.svh"

module brc_sched_admit
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int P            = 8,
    parameter int SOFT_ENGINES = 2,
    parameter int ENTRIES      = soft_entries(SOFT_ENGINES)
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
    input rel_t                         cand_rel_keep_i,
    input rel_t                         cand_rel_fix_i,

    // Verdict that needs no admission decision
    input logic         pass_valid_i,
    input brc_job_tag_t pass_job_i,

    // Guarded urgency of every stream, and the output beats ahead of the candidate's stream
    input  time_t                   ug_i          [STREAMS],
    output logic     [STREAM_W-1:0] query_stream_o,
    input  backlog_t                backlog_i,

    // Load of the jobs ahead on each engine
    input time_t                            start_base_i    [SOFT_ENGINES],
    input time_t                            start_hold_i    [SOFT_ENGINES],
    input logic      [JOB_SPAN_W+REC_W-1:0] waiting_charge_i[SOFT_ENGINES],
    input logic      [      JOB_SPAN_W-1:0] decide_max_i    [SOFT_ENGINES],
    input job_span_t                        corr_max_i      [SOFT_ENGINES],
    input job_span_t                        charge_min_i    [SOFT_ENGINES],
    input time_t                            corr_free_i     [SOFT_ENGINES],
    input logic                             room_i,
    input logic      [         ENTRIES-1:0] free_i,
    input logic                             ahead_i,

    // New job table entry
    output logic             [ENTRIES-1:0] alloc_o,
    output brc_sched_entry_t               entry_o,
    output job_span_t                      charge_o  [SOFT_ENGINES],
    output time_t                          estimate_o,

    // Decision, and the verdict passed through beside it
    output logic         admit_valid_o,
    output brc_admit_t   admit_o,
    output logic         pass_valid_o,
    output brc_job_tag_t pass_job_o
);

  localparam logic [INTERP_LOG_W-1:0] INTERPS_LOG2 = INTERP_LOG_W'($clog2(P));
  localparam int PACE_W = 7;
  localparam int FIRST_W = 12;
  localparam int GROUP_W = TV_W + 1;
  localparam int PRODUCT_W = N_W + 14;

  // Fixed part of the first vector's forward pass, the start of the job in the interpolators
  localparam int FORWARD_FIXED = 31;

  // Interpolator handover gap after the last iteration of a job
  localparam int HANDOVER = 25;

  // Last root count and decision after the last iteration
  localparam int DECIDE_FIXED = 16;

  // Selection margin and the re-encoding bound, the fixed part of a new job's preparation
  localparam int PREP_FIXED = 24 + 1000;

  // Cycles from one commit's end to the next corrector start
  localparam int CORR_GAP = 4;

  // The second stage reads TIME three cycles before the decision, whose TIME the estimates use
  localparam int DECIDE_AHEAD = 3;

  // Reciprocal of 18 for the root counter's pace, exact for n up to N_MAX
  localparam int RECIP18 = 3641;
  localparam int RECIP18_SHIFT = 16;

  typedef logic [ENTRIES-1:0] mask_t;

  if (P < 1 || P > P_MAX || (1 << $clog2(P)) != P) begin : g_bad_p
    $error("P must be a power of two from 1 to %0d", P_MAX);
  end

  if (SOFT_ENGINES < 1 || SOFT_ENGINES > SOFT_ENGINES_MAX) begin : g_bad_engines
    $error("SOFT_ENGINES must be from 1 to %0d", SOFT_ENGINES_MAX);
  end

  logic a1_valid;
  logic a2_valid_q;
  logic a3_valid_q;
  logic a4_valid_q;
  logic a5_valid_q;
  logic a2_pass_q;
  logic a3_pass_q;
  logic a4_pass_q;
  logic a5_pass_q;

  // Job description, filled in over the first stage and carried to the decision
  typedef struct packed {
    brc_soft_job_t       info;
    logic [STREAM_W-1:0] stream;
    logic                allowed;
    logic [BUDGET_W-1:0] budget;
  } cand_t;

  cand_t                     a1;
  cand_t                     a2_q;
  cand_t                     a3_q;
  cand_t                     a4_q;
  cand_t                     a5_q;

  logic      [ ROWCNT_W-1:0] a2_rows_q;
  logic      [   PACE_W-1:0] a2_pace_q;
  logic      [  FIRST_W-1:0] a2_forward_q;
  logic      [  FIRST_W-1:0] a3_first_q;
  logic      [  GROUP_W-1:0] a3_groups_q;
  logic      [   PACE_W-1:0] a3_step_q;
  logic      [   PACE_W-1:0] a3_pace_q;
  job_span_t                 a3_corr_q;
  job_span_t                 a3_prep_len_q;
  time_t                     a3_prep_end_q;
  logic      [  FIRST_W-1:0] a4_first_q;
  job_span_t                 a4_rest_q;
  logic      [   PACE_W-1:0] a4_pace_q;
  job_span_t                 a4_corr_q;
  job_span_t                 a4_own_base_q;
  job_span_t                 a4_floor_q;
  job_span_t                 a4_prep_len_q;
  time_t                     a4_prep_end_q;
  time_t                     a4_finish_prep_q;
  job_span_t                 a5_span_q;
  job_span_t                 a5_decide_q;
  job_span_t                 a5_corr_q;
  job_span_t                 a5_floor_q           [SOFT_ENGINES];
  job_span_t                 a5_extra_q           [SOFT_ENGINES];
  job_span_t                 a5_own_q;
  time_t                     a5_prep_end_q;
  time_t                     a5_finish_prep_q;
  time_t                     a5_finish_prep_own_q;
  time_t                     a5_finish_queue_q    [SOFT_ENGINES];
  time_t                     a5_finish_queue_own_q[SOFT_ENGINES];
  time_t                     a5_finish_corr_q     [SOFT_ENGINES];
  time_t                     a5_finish_chain_q    [SOFT_ENGINES];
  time_t                     a5_limit_q;

  // Points, test-vector exponent and root counter pace
  logic      [  ERASCNT_W:0] a1_rho_limit;
  logic      [    PAR_W-1:0] a1_points;
  logic      [PRODUCT_W-1:0] a1_pace_product;
  logic      [   PACE_W-1:0] a1_pace;
  logic      [      PAR_W:0] a1_span;
  logic      [  FIRST_W-1:0] a1_forward;

  assign a1_valid = cand_valid_i || pass_valid_i;

  always_comb begin
    a1_rho_limit = {1'b0, cand_rho_i} + (ERASCNT_W + 1)'(2);
    a1_points = cand_geom_i.parity - cand_rho_i[PAR_W-1:0];
    a1_pace_product = (PRODUCT_W'(cand_geom_i.n) + PRODUCT_W'(17)) * PRODUCT_W'(RECIP18);
    a1_pace = PACE_W'(a1_pace_product >> RECIP18_SHIFT);

    // First vector at its current degree, the term F of the interpolation bound
    a1_span = {1'b0, a1_points} + (PAR_W + 1)'(2);
    a1_forward = FIRST_W'((FIRST_W'(a1_span) * FIRST_W'(a1_span)) >> 2) + (FIRST_W'(a1_points) << 2)
                 + FIRST_W'(FORWARD_FIXED);

    a1 = '0;
    a1.info.job = pass_valid_i ? pass_job_i : cand_job_i;
    a1.info.n = cand_geom_i.n;
    a1.info.parity = cand_geom_i.parity;
    a1.info.rho = cand_rho_i[PAR_W-1:0];
    a1.info.points = PTS_W'(a1_points);
    a1.info.eta_job = ({2'b00, cand_eta_i} < a1_points) ? cand_eta_i : ETA_W'(a1_points);
    a1.info.rel_keep = cand_rel_keep_i;
    a1.info.rel_fix = cand_rel_fix_i;
    a1.stream = cand_stream_i;
    a1.budget = cand_budget_i;
    a1.allowed = cand_soft_en_i && (a1_rho_limit <= (ERASCNT_W + 1)'(cand_geom_i.parity));
  end

  // Iteration length, the root counter's pace limit on it, and the interpolator groups
  logic [  PTS_W-1:0] a2_iter;
  logic [ PACE_W-1:0] a2_step;
  logic [FIRST_W-1:0] a2_first;
  logic [GROUP_W-1:0] a2_group;

  always_comb begin
    a2_iter  = PTS_W'((a2_q.info.points + PTS_W'(3)) >> 1) + PTS_W'(4);
    a2_step  = (PACE_W'(a2_iter) > a2_pace_q) ? PACE_W'(a2_iter) : a2_pace_q;
    a2_first = FIRST_W'(a2_q.info.points * a2_step);
    a2_group = group_size(a2_q.info.eta_job, INTERPS_LOG2);
  end

  assign query_stream_o = a2_q.stream;

  // Verdicts of both kinds share the valid pipeline, so a pass leaves in the decision's cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
      a3_valid_q <= 1'b0;
      a4_valid_q <= 1'b0;
      a5_valid_q <= 1'b0;
      a2_pass_q  <= 1'b0;
      a3_pass_q  <= 1'b0;
      a4_pass_q  <= 1'b0;
      a5_pass_q  <= 1'b0;
    end else begin
      a2_valid_q <= a1_valid;
      a3_valid_q <= a2_valid_q;
      a4_valid_q <= a3_valid_q;
      a5_valid_q <= a4_valid_q;
      a2_pass_q  <= pass_valid_i;
      a3_pass_q  <= a2_pass_q;
      a4_pass_q  <= a3_pass_q;
      a5_pass_q  <= a4_pass_q;
    end
  end

  // Corrector time with the gaps before and after it
  job_span_t a3_corr_room;

  assign a3_corr_room = a3_corr_q + job_span_t'(2 * CORR_GAP);

  // Decision and correction bound D + C of the job, which its run time takes when SOFT_BUDGET is
  // smaller
  job_span_t a4_own;

  assign a4_own = a4_own_base_q + a4_rest_q;

  // Interpolator span, the job's charges and the finish estimates
  always_ff @(posedge clk_i) begin
    if (a1_valid) begin
      a2_q         <= a1;
      a2_rows_q    <= cand_geom_i.rows;
      a2_pace_q    <= a1_pace;
      a2_forward_q <= a1_forward;
    end
    if (a2_valid_q) begin
      a3_q <= a2_q;
      a3_first_q <= (a2_first > a2_forward_q) ? a2_first : a2_forward_q;
      a3_groups_q <= a2_group - 1'b1;
      a3_step_q <= a2_step;
      a3_pace_q <= a2_pace_q;
      a3_corr_q <= corr_time(a2_q.info.n, a2_q.info.parity, a2_q.info.rho);
      a3_prep_len_q <= job_span_t'(a2_rows_q) + job_span_t'(a2_q.info.parity)
                       + job_span_t'(PREP_FIXED);
      a3_prep_end_q <= time_i + time_t'(a2_rows_q) + time_t'(a2_q.info.parity)
                       + time_t'(PREP_FIXED + DECIDE_AHEAD);
      a4_finish_prep_q <= time_i + time_t'(a2_rows_q) + time_t'(a2_q.info.parity)
                          + time_t'(PREP_FIXED + DECIDE_AHEAD) + time_t'(a2_q.budget);
    end
    if (a3_valid_q) begin
      a4_q <= a3_q;
      a4_first_q <= a3_first_q;
      a4_rest_q <= job_span_t'(job_span_t'(a3_groups_q) * job_span_t'(a3_step_q));
      a4_pace_q <= a3_pace_q;
      a4_corr_q <= a3_corr_q + job_span_t'(CORR_GAP);
      a4_own_base_q <= job_span_t'(a3_first_q) + job_span_t'(a3_pace_q) + a3_corr_q
                       + job_span_t'(DECIDE_FIXED + CORR_GAP);
      a4_floor_q <= (a3_corr_room > a3_prep_len_q) ? a3_corr_room : a3_prep_len_q;
      a4_prep_len_q <= a3_prep_len_q;
      a4_prep_end_q <= a3_prep_end_q;
    end
    if (a4_valid_q) begin
      a5_q <= a4_q;
      a5_span_q <= job_span_t'(a4_first_q) + a4_rest_q + job_span_t'(HANDOVER);
      a5_decide_q       <= job_span_t'(a4_first_q) + a4_rest_q + job_span_t'(a4_pace_q)
                           + job_span_t'(DECIDE_FIXED);
      a5_corr_q <= a4_corr_q;
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        a5_floor_q[k] <= (corr_max_i[k] > a4_floor_q) ? corr_max_i[k] : a4_floor_q;
        a5_extra_q[k] <= (a4_prep_len_q > charge_min_i[k]) ? (a4_prep_len_q - charge_min_i[k]) : '0;
      end
      a5_own_q <= a4_own;
      a5_prep_end_q <= a4_prep_end_q;
      a5_finish_prep_q <= a4_finish_prep_q;
      a5_finish_prep_own_q <= a4_prep_end_q + time_t'(a4_own);
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        a5_finish_queue_q[k] <= start_base_i[k] + time_t'(waiting_charge_i[k])
                                + time_t'(a4_q.budget);
        a5_finish_queue_own_q[k] <= start_hold_i[k] + time_t'(waiting_charge_i[k]) + time_t'(a4_own);
        a5_finish_corr_q[k] <= corr_free_i[k] + time_t'(waiting_charge_i[k]) + time_t'(a4_corr_q);
        a5_finish_chain_q[k] <= start_hold_i[k] + time_t'(waiting_charge_i[k])
                                + time_t'(decide_max_i[k]) + time_t'(a4_corr_q);
      end
      a5_limit_q <= ug_i[a4_q.stream] - time_t'(REACH_LEAD) - time_t'(backlog_i);
    end
  end

  // Decision
  logic                            a5_late_prep;
  logic         [SOFT_ENGINES-1:0] a5_late_queue;
  logic         [SOFT_ENGINES-1:0] a5_late_corr;
  logic         [SOFT_ENGINES-1:0] a5_late_chain;
  time_t                           a5_prep;
  time_t                           a5_engine      [SOFT_ENGINES];
  soft_engine_t                    a5_bind;
  logic         [SOFT_ENGINES-1:0] a5_fits_engine;
  time_t                           a5_bound;
  logic                            a5_fits;
  logic                            a5_admit;
  mask_t                           free_pick;

  always_comb begin
    free_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (free_i[e]) begin
        free_pick = mask_t'(1) << e;
      end
    end
  end

  // Test the budget and own-bound finishes apart rather than the finish of their larger one,
  // because taking the larger before the sums would put a compare in front of the adders
  always_comb begin
    a5_late_prep = earlier(a5_limit_q, a5_finish_prep_q) ||
        earlier(a5_limit_q, a5_finish_prep_own_q);
    a5_prep = time_max(a5_finish_prep_q, a5_finish_prep_own_q);
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      a5_late_queue[k] = earlier(a5_limit_q, a5_finish_queue_q[k]) ||
          earlier(a5_limit_q, a5_finish_queue_own_q[k]);
      a5_late_corr[k] = earlier(a5_limit_q, a5_finish_corr_q[k]);
      a5_late_chain[k] = earlier(a5_limit_q, a5_finish_chain_q[k]);
      a5_engine[k] = time_max(a5_finish_queue_q[k], a5_finish_queue_own_q[k]);
      a5_engine[k] = time_max(a5_engine[k], time_max(a5_finish_corr_q[k], a5_finish_chain_q[k]));
    end
  end

  // Bind to the engine with the earlier finish, engine 0 on a tie. The preparation bound is the
  // same on both engines, so engine 1 wins only when its queue and corrector bound is earlier than
  // engine 0's and engine 0's is later than the preparation bound. Each side is a maximum of
  // terms, so the tests are made term against term side by side, and a maximum is earlier than
  // another when all of its terms are earlier than one term of the other.
  if (SOFT_ENGINES > 1) begin : g_bind
    time_t terms_zero[4];
    time_t terms_one[4];
    logic one_before_zero;
    logic prep_before_zero;

    assign terms_zero = '{
            a5_finish_queue_q[0],
            a5_finish_queue_own_q[0],
            a5_finish_corr_q[0],
            a5_finish_chain_q[0]
        };
    assign terms_one = '{
            a5_finish_queue_q[1],
            a5_finish_queue_own_q[1],
            a5_finish_corr_q[1],
            a5_finish_chain_q[1]
        };

    always_comb begin
      one_before_zero  = 1'b0;
      prep_before_zero = 1'b0;
      for (int x = 0; x < 4; x++) begin
        one_before_zero = one_before_zero ||
            (earlier(terms_one[0], terms_zero[x]) && earlier(terms_one[1], terms_zero[x]) &&
             earlier(terms_one[2], terms_zero[x]) && earlier(terms_one[3], terms_zero[x]));
        prep_before_zero = prep_before_zero || (earlier(a5_finish_prep_q, terms_zero[x]) &&
                                                earlier(a5_finish_prep_own_q, terms_zero[x]));
      end
    end

    assign a5_bind = soft_engine_t'(one_before_zero && prep_before_zero);
  end else begin : g_bind_one
    assign a5_bind = '0;
  end

  // Select the bound engine's finish, kept for the checks
  always_comb begin
    a5_bound = a5_engine[0];
    for (int k = 1; k < SOFT_ENGINES; k++) begin
      if (a5_bind == soft_engine_t'(k)) begin
        a5_bound = a5_engine[k];
      end
    end
  end

  // The bound engine has the earlier finish, so the job fits there when it fits on any engine,
  // which keeps the binding out of the admission's path
  always_comb begin
    a5_fits_engine = '0;
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      a5_fits_engine[k] = !a5_late_queue[k] && !a5_late_corr[k] && !a5_late_chain[k];
    end
  end

  assign a5_fits  = !a5_late_prep && (a5_fits_engine != '0);
  assign a5_admit = a5_valid_q && !a5_pass_q && a5_q.allowed && room_i && a5_fits;
  assign alloc_o  = free_pick & {ENTRIES{a5_admit}};

  // Charge of the new job on each engine. The floor also covers the corrector bound of every
  // live job of the engine, which can hold brc_psel ahead of a later start, and the extra covers
  // a preparation longer than the smallest charge of a waiting job ahead. The job table keeps the
  // charge on every engine, so that no select by the binding follows the engine choice.
  job_span_t a5_charge[SOFT_ENGINES];

  always_comb begin
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      a5_charge[k] = ((a5_span_q > a5_floor_q[k]) ? a5_span_q : a5_floor_q[k]) + a5_extra_q[k];
    end
  end

  assign charge_o = a5_charge;

  // New entry
  always_comb begin
    entry_o.info     = a5_q.info;
    entry_o.engine   = a5_bind;
    entry_o.stream   = a5_q.stream;
    entry_o.budget   = (a5_own_q > job_span_t'(a5_q.budget)) ? BUDGET_W'(a5_own_q) : a5_q.budget;
    entry_o.decide   = a5_decide_q;
    entry_o.corr     = a5_corr_q;
    entry_o.prep_end = a5_prep_end_q;
  end

  // Finish estimate on the bound engine, kept only for the checks
  assign estimate_o = time_max(a5_prep, a5_bound);

  // -------------------------------------------------------------------------
  // Outputs

  logic         admit_valid_q;
  brc_admit_t   admit_q;
  logic         pass_valid_q;
  brc_job_tag_t pass_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_valid_q <= 1'b0;
      pass_valid_q  <= 1'b0;
    end else begin
      admit_valid_q <= a5_valid_q && !a5_pass_q;
      pass_valid_q  <= a5_valid_q && a5_pass_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a5_valid_q) begin
      admit_q.admitted <= a5_admit;
      admit_q.engine   <= a5_admit ? a5_bind : '0;
      admit_q.info     <= a5_q.info;
      admit_q.info.rec <= '0;
      pass_job_q       <= a5_q.info.job;
      for (int e = 0; e < ENTRIES; e++) begin
        if (free_pick[e] && a5_admit) begin
          admit_q.info.rec <= rec_idx_t'(e);
        end
      end
    end
  end

  assign admit_valid_o = admit_valid_q;
  assign admit_o       = admit_q;
  assign pass_valid_o  = pass_valid_q;
  assign pass_job_o    = pass_job_q;

  logic unused_geom;
  assign unused_geom = ^{cand_geom_i.k, cand_geom_i.fill};

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  logic [ADMIT_STAGES-1:0] cand_delay_q;
  logic [ADMIT_STAGES-1:0] pass_delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_delay_q <= '0;
      pass_delay_q <= '0;
    end else begin
      cand_delay_q <= {cand_delay_q[ADMIT_STAGES-2:0], cand_valid_i};
      pass_delay_q <= {pass_delay_q[ADMIT_STAGES-2:0], pass_valid_i};
    end
  end

  // Verdicts far enough apart for the queue state to settle, one decision or pass each
  `BRC_ASSERT(a_cand_spacing, !(a1_valid && (a2_valid_q || a3_valid_q)), clk_i, rst_ni)
  `BRC_ASSERT(a_cand_or_pass, !(cand_valid_i && pass_valid_i), clk_i, rst_ni)
  `BRC_ASSERT(a_admit_timing, admit_valid_o == cand_delay_q[ADMIT_STAGES-1], clk_i, rst_ni)
  `BRC_ASSERT(a_pass_timing, pass_valid_o == pass_delay_q[ADMIT_STAGES-1], clk_i, rst_ni)

  `BRC_COVER(c_admit, a5_admit, clk_i, rst_ni)
  `BRC_COVER(c_pass, pass_valid_o, clk_i, rst_ni)
  `BRC_COVER(c_refuse_full, a5_valid_q && !a5_pass_q && a5_q.allowed && !room_i, clk_i, rst_ni)
  `BRC_COVER(c_refuse_late, a5_valid_q && !a5_pass_q && a5_q.allowed && room_i && !a5_fits, clk_i,
             rst_ni)

  // Tests of the bound engine
  logic late_queue_bound;
  logic late_corr_bound;
  logic late_chain_bound;

  always_comb begin
    late_queue_bound = a5_late_queue[0];
    late_corr_bound  = a5_late_corr[0];
    late_chain_bound = a5_late_chain[0];
    for (int k = 1; k < SOFT_ENGINES; k++) begin
      if (a5_bind == soft_engine_t'(k)) begin
        late_queue_bound = a5_late_queue[k];
        late_corr_bound  = a5_late_corr[k];
        late_chain_bound = a5_late_chain[k];
      end
    end
  end

  // The decision without the binding equals the bound engine's own test. Both this check and
  // the direct form of the binding below hold while the compared times lie within half the TIME
  // range of each other, as every estimate does, so the proofs, which start from any register
  // values, leave them out.
`ifndef FORMAL
  `BRC_ASSERT(
      a_fits_bound,
      !a5_valid_q || (a5_fits == (!a5_late_prep && !late_queue_bound && !late_corr_bound && !late_chain_bound)),
      clk_i, rst_ni)
`endif

  // brc_corr the slower stage for a job admitted behind others, and its bound deciding
  `BRC_COVER(c_admit_corr_slower, a5_admit && ahead_i && (a5_corr_q > a5_span_q), clk_i, rst_ni)
  `BRC_COVER(
      c_refuse_corr,
      a5_valid_q && !a5_pass_q && a5_q.allowed && room_i && !a5_late_prep && !late_queue_bound && late_corr_bound,
      clk_i, rst_ni)

  // A waiting job's decision bound, longer than the new job's run time allows for, deciding
  `BRC_COVER(
      c_refuse_chain,
      a5_valid_q && !a5_pass_q && a5_q.allowed && room_i && !a5_late_prep && !late_queue_bound && !late_corr_bound && late_chain_bound,
      clk_i, rst_ni)

  // Binding to the second engine, and a tie that the preparation bound makes
  if (SOFT_ENGINES > 1) begin : g_bind_cover
`ifndef FORMAL
    `BRC_ASSERT(a_bind_direct, !a5_valid_q || ((a5_bind == soft_engine_t'(1)) == (earlier(
                a5_engine[1], a5_engine[0]) && earlier(a5_prep, a5_engine[0]))), clk_i, rst_ni)
`endif
    `BRC_COVER(c_bind_second, a5_admit && (a5_bind == soft_engine_t'(1)), clk_i, rst_ni)
    `BRC_COVER(c_bind_prep_tie, a5_admit && earlier(a5_engine[1], a5_engine[0]) && !earlier(
               a5_prep, a5_engine[0]), clk_i, rst_ni)
  end
`endif

endmodule : brc_sched_admit
