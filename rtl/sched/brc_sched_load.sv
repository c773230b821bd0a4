// Soft pipeline load

`include "brc_assert.svh"

module brc_sched_load
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int ENTRIES = 8
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Job table
    input logic      [ENTRIES-1:0] waiting_i,
    input logic      [ENTRIES-1:0] queued_i,
    input logic      [ENTRIES-1:0] reenc_i,
    input logic      [ENTRIES-1:0] ready_i,
    input logic      [ENTRIES-1:0] interp_i,
    input logic      [ENTRIES-1:0] started_i,
    input logic      [ENTRIES-1:0] queue_head_i,
    input job_span_t               charge_i    [ENTRIES],
    input job_span_t               decide_i    [ENTRIES],
    input job_span_t               corr_i      [ENTRIES],
    input time_t                   prep_end_i  [ENTRIES],

    // Handoffs
    input logic                       interp_go_i,
    input logic         [ENTRIES-1:0] interp_pick_i,
    input brc_job_tag_t               interp_job_i,
    input logic                       interp_done_valid_i,
    input brc_job_tag_t               interp_done_job_i,
    input logic                       interp_abort_i,
    input brc_job_tag_t               interp_abort_job_i,
    input logic                       corr_go_i,
    input logic         [ENTRIES-1:0] corr_pick_i,

    // Load seen by the admission test and the dispatch test
    output logic                             interp_busy_o,
    output time_t                            start_base_o,
    output time_t                            start_hold_o,
    output logic      [JOB_SPAN_W+REC_W-1:0] waiting_charge_o,
    output logic      [      JOB_SPAN_W-1:0] decide_max_o,
    output job_span_t                        corr_max_o,
    output job_span_t                        charge_min_o,
    output time_t                            corr_free_o
);

  localparam int SUM_W = JOB_SPAN_W + REC_W;

  // Cycles from the precomputed start values to the handoff that uses them
  localparam int GO_LEAD = 2;
  localparam int CORR_LEAD = 2;

  // Handoffs after an interpolator start before its precomputed values may be used
  localparam int SETTLE = 4;

  // Cycles from the state that start_base describes to the admission decision that reads it
  localparam int DECIDE_LEAD = 2;

  // Re-encoding of the next job after a start in the interpolators, with the selection margin
  localparam int REENC_HOLD = 24 + 1000;

  // Last root count and decision of a job after the next job's start in the interpolators
  localparam int DECIDE_TAIL = (N_MAX + 17) / 18 + 16;

  typedef logic [ENTRIES-1:0] mask_t;

  function automatic job_span_t pick_span(input mask_t pick, input job_span_t span[ENTRIES]);
    job_span_t value;
    value = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick[e]) begin
        value = value | span[e];
      end
    end
    return value;
  endfunction

  function automatic time_t pick_time(input mask_t pick, input time_t stamp[ENTRIES]);
    time_t value;
    value = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick[e]) begin
        value = value | stamp[e];
      end
    end
    return value;
  endfunction

  // Latest of three times, with the three compares side by side
  function automatic time_t time_max3(input time_t a, input time_t b, input time_t c);
    logic a_before_b;
    logic a_before_c;
    logic b_before_c;
    a_before_b = earlier(a, b);
    a_before_c = earlier(a, c);
    b_before_c = earlier(b, c);
    if (!a_before_b && !a_before_c) return a;
    if (!b_before_c) return b;
    return c;
  endfunction

  // -------------------------------------------------------------------------
  // Interpolators and the charges of the waiting jobs

  logic                     interp_busy_q;
  brc_job_tag_t             interp_job_q;
  time_t                    interp_end_q;
  logic         [SUM_W-1:0] waiting_charge_q;
  job_span_t                decide_max_q;
  job_span_t                corr_max_q;
  job_span_t                charge_min_q;

  // Add the waiting jobs' charges as a balanced tree, because a chain over every entry is too
  // slow at the clock
  if (ENTRIES > TREE_TERMS || SUM_W > TREE_W) begin : g_bad_tree
    $error("The charge sum needs at most %0d entries of %0d bits", TREE_TERMS, TREE_W);
  end

  logic [SUM_W-1:0] charge_sum;

  always_comb begin
    tree_term_t term[TREE_TERMS];
    for (int e = 0; e < TREE_TERMS; e++) begin
      term[e] = '0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      term[e] = waiting_i[e] ? tree_term_t'(charge_i[e]) : '0;
    end
    charge_sum = SUM_W'(add_tree(term));
  end

  // Find the largest decision bound among the waiting jobs. The bounds are compared pair by pair
  // ahead of the waiting mask, which arrives late in the cycle, so the mask only picks the winner.
  // Compares behind the mask do not meet the clock. Ties go to the lower entry.
  mask_t     decide_at_least[ENTRIES];
  mask_t     decide_top;
  job_span_t decide_max;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        decide_at_least[e][f] = (decide_i[e] >= decide_i[f]);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      decide_top[e] = waiting_i[e];
      for (int f = 0; f < ENTRIES; f++) begin
        if (f < e) begin
          decide_top[e] = decide_top[e] && (!waiting_i[f] || !decide_at_least[f][e]);
        end else if (f > e) begin
          decide_top[e] = decide_top[e] && (!waiting_i[f] || decide_at_least[e][f]);
        end
      end
    end
    decide_max = pick_span(decide_top, decide_i);
  end

  // Find the largest corrector bound among the live jobs and the smallest charge among the
  // waiting jobs, the same way. A new job's charge covers both (see brc_sched_admit).
  mask_t     live;
  mask_t     corr_at_least [ENTRIES];
  mask_t     charge_at_most[ENTRIES];
  mask_t     corr_top;
  mask_t     charge_bottom;
  job_span_t corr_max;
  job_span_t charge_min;

  assign live = waiting_i | started_i;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        corr_at_least[e][f]  = (corr_i[e] >= corr_i[f]);
        charge_at_most[e][f] = (charge_i[e] <= charge_i[f]);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      corr_top[e]      = live[e];
      charge_bottom[e] = waiting_i[e];
      for (int f = 0; f < ENTRIES; f++) begin
        if (f < e) begin
          corr_top[e]      = corr_top[e] && (!live[f] || !corr_at_least[f][e]);
          charge_bottom[e] = charge_bottom[e] && (!waiting_i[f] || !charge_at_most[f][e]);
        end else if (f > e) begin
          corr_top[e]      = corr_top[e] && (!live[f] || corr_at_least[e][f]);
          charge_bottom[e] = charge_bottom[e] && (!waiting_i[f] || charge_at_most[e][f]);
        end
      end
    end
    corr_max   = pick_span(corr_top, corr_i);
    charge_min = (waiting_i != '0) ? pick_span(charge_bottom, charge_i) : '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_busy_q    <= 1'b0;
      interp_job_q     <= '0;
      interp_end_q     <= '0;
      waiting_charge_q <= '0;
      decide_max_q     <= '0;
      corr_max_q       <= '0;
      charge_min_q     <= '1;
    end else begin
      waiting_charge_q <= charge_sum;
      decide_max_q     <= decide_max;
      corr_max_q       <= corr_max;
      charge_min_q     <= charge_min;

      if (interp_go_i) begin
        interp_busy_q <= 1'b1;
        interp_job_q  <= interp_job_i;
        interp_end_q  <= time_i + time_t'(pick_span(interp_pick_i, charge_i));
      end else if (interp_done_valid_i && (interp_done_job_i == interp_job_q)) begin
        interp_busy_q <= 1'b0;
      end else if (interp_abort_i && (interp_abort_job_i == interp_job_q)) begin
        interp_busy_q <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Start of the first waiting job
  //
  // The oldest waiting job starts no earlier than the end of its own preparation
  // and the charge of the job in the interpolators. A job in READY has its points
  // loaded, so only the other two states count, and their re-encoding begins only
  // once the job ahead has started. While two jobs are in INTERP, brc_psel takes
  // the next start only after the older one enters brc_corr, behind the job there.

  mask_t head_pick;
  time_t start_base_q;
  time_t start_hold_q;
  time_t time_base;
  time_t interp_base;
  time_t queue_base;
  time_t start_base_d;
  time_t start_hold_d;

  // Start of the last job in the interpolators, and the end of the re-encoding behind it
  time_t last_start_q;
  time_t reenc_free_q;
  logic  reenc_held_q;
  time_t psel_free_q;

  // Pick the head from this cycle's states, as the waiting charge does, so that a job admitted
  // three cycles before the next decision is already the head that the decision sees
  always_comb begin
    head_pick = reenc_i;
    if ((reenc_i | ready_i) == '0) begin
      head_pick = queued_i & queue_head_i;
    end
  end

  // Form TIME + DECIDE_LEAD a cycle ahead, to keep the adder off the start estimates' path. TIME
  // steps by one every cycle and restarts at zero with this reset.
  time_t time_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_base_q <= time_t'(DECIDE_LEAD);
    end else begin
      time_base_q <= time_i + time_t'(DECIDE_LEAD + 1);
    end
  end

  assign time_base   = time_base_q;
  assign interp_base = interp_busy_q ? interp_end_q : time_base;

  // The interpolators' charge covers the re-encoding behind their job while they run it
  assign queue_base  = interp_busy_q ? interp_end_q : (reenc_held_q ? reenc_free_q : time_base);

  // Take the later of the bases and each entry's preparation end before the head is known, so
  // that the head's pick is the last step
  time_t head_later[ENTRIES];
  time_t head_held [ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      head_later[e] = time_max(queue_base, prep_end_i[e]);
      head_held[e]  = time_max3(queue_base, prep_end_i[e], psel_free_q);
    end
  end

  assign start_base_d = (head_pick != '0) ? pick_time(
      head_pick, head_later
  ) : time_max(
      interp_base, time_base
  );

  assign start_hold_d = (head_pick != '0) ? pick_time(
      head_pick, head_held
  ) : time_max(
      time_max(interp_base, time_base), psel_free_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_base_q <= '0;
      start_hold_q <= '0;
    end else begin
      start_base_q <= start_base_d;
      start_hold_q <= start_hold_d;
    end
  end

  // -------------------------------------------------------------------------
  // Corrector backlog
  //
  // corr_free_q bounds the cycle in which brc_corr can take the decision of the
  // next job to start, once every started job has been corrected and committed.
  // An interpolator start adds the new job as max(corr_free, start + decide) +
  // corr. Both sides are summed ahead of the start from the job in REENC or
  // READY, which is the next one to start. A corrector start lowers the bound to
  // what the job entering brc_corr and the one job still behind it in brc_interp
  // can take, from the values of the last start, once those have settled.

  time_t           corr_free_q;
  job_span_t       next_corr_q;
  job_span_t       next_total_q;
  time_t           go_hold_q;
  time_t           go_fresh_q;
  time_t           go_free_q;

  mask_t           last_pick_q;
  time_t           last_total_q;
  job_span_t       last_corr_q;
  logic      [2:0] since_go_q;

  job_span_t       lead_corr_q;
  job_span_t       pair_corr_q;
  time_t           alone_free_q;
  time_t           pair_fresh_q;
  time_t           pair_free_q;

  mask_t           next_pick;
  mask_t           lead_pick;
  mask_t           behind;
  logic            two_interp;

  assign next_pick  = reenc_i | ready_i;
  assign two_interp = ((interp_i & ~last_pick_q) != '0) && ((interp_i & last_pick_q) != '0);
  assign lead_pick  = two_interp ? (interp_i & ~last_pick_q) : interp_i;
  assign behind     = interp_i & ~corr_pick_i;

  // Bound the entry of the older of two jobs in INTERP into brc_corr. It comes by its decision, at
  // most DECIDE_TAIL after the last start, or by the end of the job in CORR or COMMIT, which
  // entered brc_corr before the last start. The bound is a cycle late. That is safe, because the
  // interpolators' charge covers it while the last job runs, and a stale bound is only later.
  job_span_t ahead_corr;
  job_span_t psel_span;

  assign ahead_corr = pick_span(started_i & ~interp_i, corr_i);
  assign psel_span  = (ahead_corr > job_span_t'(DECIDE_TAIL)) ? ahead_corr
                                                               : job_span_t'(DECIDE_TAIL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_start_q <= '0;
      reenc_free_q <= '0;
      reenc_held_q <= 1'b0;
      psel_free_q  <= '0;
    end else begin
      if (interp_go_i) begin
        last_start_q <= time_i;
        reenc_free_q <= time_i + time_t'(REENC_HOLD);
        reenc_held_q <= 1'b1;
      end else if (!earlier(time_i + time_t'(DECIDE_LEAD + 1), reenc_free_q)) begin
        reenc_held_q <= 1'b0;
      end
      psel_free_q <= two_interp ? (last_start_q + time_t'(psel_span))
                                : (time_i + time_t'(DECIDE_LEAD + 1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_corr_q  <= '0;
      next_total_q <= '0;
      go_hold_q    <= '0;
      go_fresh_q   <= '0;
      go_free_q    <= '0;
      lead_corr_q  <= '0;
      pair_corr_q  <= '0;
      alone_free_q <= '0;
      pair_fresh_q <= '0;
      pair_free_q  <= '0;
    end else begin
      next_corr_q  <= pick_span(next_pick, corr_i);
      next_total_q <= pick_span(next_pick, decide_i) + pick_span(next_pick, corr_i);
      go_hold_q    <= corr_free_q + time_t'(next_corr_q);
      go_fresh_q   <= time_i + time_t'(GO_LEAD) + time_t'(next_total_q);
      go_free_q    <= time_max(go_hold_q, go_fresh_q);

      lead_corr_q  <= pick_span(lead_pick, corr_i);
      pair_corr_q  <= lead_corr_q + last_corr_q;
      alone_free_q <= time_i + time_t'(1) + time_t'(lead_corr_q);
      pair_fresh_q <= time_i + time_t'(CORR_LEAD) + time_t'(pair_corr_q);
      pair_free_q  <= time_max(last_total_q, pair_fresh_q);
    end
  end

  logic  settled;
  logic  tighten;
  time_t tight_free;

  assign settled = (since_go_q == 3'(SETTLE));

  // Choose the candidate bound by two_interp, which comes from registers, rather than by the
  // corrector start, which arrives late in the cycle. Once the start has taken the lead job the two
  // choices agree: nothing is behind it with one job in INTERP, and the last started one with two.
  logic tight_earlier;
  logic tight_behind;

  assign tight_free    = two_interp ? pair_free_q : alone_free_q;
  assign tight_earlier = earlier(tight_free, corr_free_q);
  assign tight_behind  = two_interp ? (behind == last_pick_q) : (behind == '0);
  assign tighten       = corr_go_i && settled && (corr_pick_i == lead_pick) && tight_behind;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_free_q  <= '0;
      last_pick_q  <= '0;
      last_total_q <= '0;
      last_corr_q  <= '0;
      since_go_q   <= '0;
    end else begin
      if (interp_go_i) begin
        corr_free_q  <= go_free_q;
        last_pick_q  <= interp_pick_i;
        last_total_q <= go_fresh_q - time_t'(GO_LEAD - 1);
        last_corr_q  <= next_corr_q;
        since_go_q   <= '0;
      end else begin
        if (started_i == '0) begin
          corr_free_q <= time_i;
        end else if (tighten && tight_earlier) begin
          corr_free_q <= tight_free;
        end
        if (since_go_q != 3'(SETTLE)) begin
          since_go_q <= since_go_q + 1'b1;
        end
      end
    end
  end

  assign interp_busy_o    = interp_busy_q;
  assign start_base_o     = start_base_q;
  assign start_hold_o     = start_hold_q;
  assign waiting_charge_o = waiting_charge_q;
  assign decide_max_o     = decide_max_q;
  assign corr_max_o       = corr_max_q;
  assign charge_min_o     = charge_min_q;
  assign corr_free_o      = corr_free_q;

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  // The job that starts next is known well ahead of its start
  mask_t       next_last_q;
  logic  [1:0] next_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_last_q <= '0;
      next_age_q  <= '0;
    end else begin
      next_last_q <= next_pick;
      if ((next_pick != next_last_q) || (next_pick == '0)) begin
        next_age_q <= '0;
      end else if (next_age_q != 2'd3) begin
        next_age_q <= next_age_q + 1'b1;
      end
    end
  end

  `BRC_ASSERT(a_next_one, ((next_pick & (next_pick - 1'b1)) == '0), clk_i, rst_ni)
  `BRC_ASSERT(a_go_precomputed,
              !interp_go_i || ((next_pick == next_last_q) && (next_age_q == 2'd3)), clk_i, rst_ni)
  `BRC_ASSERT(a_go_ready, !interp_go_i || ((interp_pick_i & ~ready_i) == '0), clk_i, rst_ni)
  `BRC_ASSERT(a_head_one, ((head_pick & (head_pick - 1'b1)) == '0), clk_i, rst_ni)
  `BRC_ASSERT(
      a_decide_top_one,
      ((decide_top & (decide_top - 1'b1)) == '0) && ((decide_top != '0) == (waiting_i != '0)),
      clk_i, rst_ni)
  `BRC_ASSERT(a_go_apart, !interp_go_i || (since_go_q == 3'(SETTLE)), clk_i, rst_ni)

  // The early TIME base matches the counter from the second cycle after reset. The proofs drive
  // TIME as a free input, so they leave this out.
  logic time_run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_run_q <= 1'b0;
    end else begin
      time_run_q <= 1'b1;
    end
  end

`ifndef FORMAL
  `BRC_ASSERT(a_time_base, !time_run_q || (time_base_q == time_i + time_t'(DECIDE_LEAD)), clk_i,
              rst_ni)
`endif

  `BRC_COVER(c_tighten_alone, tighten && (behind == '0), clk_i, rst_ni)
  `BRC_COVER(c_tighten_pair, tighten && (behind != '0), clk_i, rst_ni)
  `BRC_COVER(c_corr_go_unsettled, corr_go_i && !settled, clk_i, rst_ni)
`endif

endmodule : brc_sched_load
