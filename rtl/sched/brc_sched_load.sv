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
    output logic                         interp_busy_o,
    output time_t                        start_base_o,
    output logic  [JOB_SPAN_W+REC_W-1:0] waiting_charge_o,
    output logic  [      JOB_SPAN_W-1:0] decide_max_o,
    output time_t                        corr_free_o
);

  localparam int SUM_W = JOB_SPAN_W + REC_W;

  // Cycles from the precomputed start values to the handoff that uses them
  localparam int GO_LEAD = 2;
  localparam int CORR_LEAD = 2;

  // Handoffs after an interpolator start before its precomputed values may be used
  localparam int SETTLE = 4;

  // Cycles from the state that start_base describes to the admission decision that reads it
  localparam int DECIDE_LEAD = 2;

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

  // -------------------------------------------------------------------------
  // Interpolators and the charges of the waiting jobs

  logic                     interp_busy_q;
  brc_job_tag_t             interp_job_q;
  time_t                    interp_end_q;
  logic         [SUM_W-1:0] waiting_charge_q;
  job_span_t                decide_max_q;

  // Add the waiting jobs' charges as a balanced tree, because a chain over every entry is too
  // slow at the clock
  localparam int TREE = 1 << $clog2(ENTRIES);

  logic [SUM_W-1:0] charge_sum;

  always_comb begin
    logic [SUM_W-1:0] level[TREE];
    for (int e = 0; e < TREE; e++) begin
      level[e] = '0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      level[e] = waiting_i[e] ? SUM_W'(charge_i[e]) : '0;
    end
    for (int step = 1; step < TREE; step *= 2) begin
      for (int e = 0; e < TREE; e += 2 * step) begin
        level[e] = level[e] + level[e+step];
      end
    end
    charge_sum = level[0];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      interp_busy_q    <= 1'b0;
      interp_job_q     <= '0;
      interp_end_q     <= '0;
      waiting_charge_q <= '0;
      decide_max_q     <= '0;
    end else begin
      waiting_charge_q <= charge_sum;
      decide_max_q     <= decide_max;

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
  // loaded, so only the other two states count.

  mask_t head_pick;
  time_t start_base_q;
  time_t time_base;
  time_t interp_base;
  time_t start_base_d;

  // Pick the head from this cycle's states, as the waiting charge does, so that a job admitted
  // three cycles before the next decision is already the head that the decision sees
  always_comb begin
    head_pick = reenc_i;
    if ((reenc_i | ready_i) == '0) begin
      head_pick = queued_i & queue_head_i;
    end
  end

  assign time_base   = time_i + time_t'(DECIDE_LEAD);
  assign interp_base = interp_busy_q ? interp_end_q : time_base;

  // Take the later of the interpolators' base and each entry's preparation end before the head is
  // known, so that the head's pick is the last step
  time_t head_later[ENTRIES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      head_later[e] = time_max(interp_base, prep_end_i[e]);
    end
  end

  assign start_base_d = (head_pick != '0) ? pick_time(
      head_pick, head_later
  ) : time_max(
      interp_base, time_base
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_base_q <= '0;
    end else begin
      start_base_q <= start_base_d;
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

  // Compare both candidate bounds with the present one ahead of the corrector start, which
  // arrives late in the cycle
  logic alone_earlier;
  logic pair_earlier;

  assign alone_earlier = earlier(alone_free_q, corr_free_q);
  assign pair_earlier  = earlier(pair_free_q, corr_free_q);

  logic tight_earlier;

  always_comb begin
    tighten       = 1'b0;
    tight_free    = corr_free_q;
    tight_earlier = 1'b0;
    if (corr_go_i && settled && (corr_pick_i == lead_pick)) begin
      if (behind == '0) begin
        tighten       = 1'b1;
        tight_free    = alone_free_q;
        tight_earlier = alone_earlier;
      end else if (two_interp && (behind == last_pick_q)) begin
        tighten       = 1'b1;
        tight_free    = pair_free_q;
        tight_earlier = pair_earlier;
      end
    end
  end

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
  assign waiting_charge_o = waiting_charge_q;
  assign decide_max_o     = decide_max_q;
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

  `BRC_COVER(c_tighten_alone, tighten && (behind == '0), clk_i, rst_ni)
  `BRC_COVER(c_tighten_pair, tighten && (behind != '0), clk_i, rst_ni)
  `BRC_COVER(c_corr_go_unsettled, corr_go_i && !settled, clk_i, rst_ni)
`endif

endmodule : brc_sched_load
