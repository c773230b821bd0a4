// Interpolator core

`include "brc_assert.svh"

module brc_interp_core
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_soft_pkg::*;
  import brc_interp_pkg::*;
#(
    parameter int INTERP_INDEX = 0,
    parameter int INTERPS_LOG2 = 3
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  brc_job_tag_t               job_i,
    input  logic         [  PTS_W-1:0] points_i,
    input  logic         [  ETA_W-1:0] eta_job_i,
    input  logic                       kill_i,
    input  logic                       stop_i,
    input  sym_t         [PTS_MAX-1:0] point_a_i,
    input  sym_t         [ETA_MAX-1:0] point_a_inv_i,
    input  sym_t         [PTS_MAX-1:0] point_hard_i,
    input  sym_t         [PTS_MAX-1:0] point_second_i,
    output logic                       idle_o,
    output logic                       snap_valid_o,
    input  logic                       snap_ready_i,
    output brc_snap_t                  snap_o
);

  // Range of the job
  logic               [    ETA_W-1:0] group_log2;
  logic               [     TV_W-1:0] first_index;
  logic               [     TV_W-1:0] last_index;
  logic                               core_used;
  pair_idx_t                          span_full;

  // Control
  interp_core_state_e                 state_q;
  interp_core_state_e                 state_d;
  interp_step_t                       next_q;
  interp_step_t                       next_d;
  interp_step_t                       walk_step;
  logic                               walk_start;
  logic                               walk_advance;
  interp_pass_t                       pass_q;
  interp_pass_t                       pass_d;
  pair_idx_t                          span_q;
  pair_idx_t                          span_d;
  pair_idx_t                          span_pass;
  pair_idx_t                          pair_q;
  pair_idx_t                          pair_d;
  wdeg_t              [          1:0] wdeg_q;
  wdeg_t              [          1:0] wdeg_d;
  wdeg_t              [          1:0] wdeg_step;
  logic               [     TV_W-1:0] last_q;
  logic               [     TV_W-1:0] snap_index_q;
  logic               [     TV_W-1:0] snap_index_d;
  logic                               snap_valid_q;
  logic                               snap_valid_d;
  logic                               snap_min_q;
  logic                               snap_min_d;
  logic                               snap_take;
  logic                               leave;

  // Pipeline handshake
  logic                               pipe_init;
  logic                               pipe_flush;
  logic                               pow_load;
  eval_pow_t                          pow;
  sym_t                               pow_step;
  logic                               acc_load;
  sym_t               [          1:0] acc_fwd;
  logic                               issue_valid;
  logic                               pipe_done;
  sym_t               [          1:0] eval_x;
  sym_t               [          1:0] eval_b;
  logic               [    DEG_W-1:0] snap_q1_deg;
  sym_t               [SNAP_COEF-1:0] snap_q0;
  sym_t               [SNAP_COEF-1:0] snap_q1;

  // Decision
  sym_t               [          1:0] disc;
  logic               [          1:0] disc_nonzero;
  logic                               pivot;
  sym_t                               disc_pivot;
  sym_t                               disc_other;
  sym_t                               disc_r;
  wdeg_t                              wdeg_r;
  logic                               r_lower;

  // Find the interpolator's index range. Interpolators at or above 2^eta_job stay idle.
  assign group_log2  = (eta_job_i > ETA_W'(INTERPS_LOG2)) ? eta_job_i - ETA_W'(INTERPS_LOG2) : '0;
  assign first_index = TV_W'(INTERP_INDEX) << group_log2;
  assign last_index  = first_index | ((TV_W'(1) << group_log2) - 1'b1);
  assign core_used   = (TV_W'(INTERP_INDEX) >> eta_job_i) == '0;
  assign span_full   = pair_idx_t'((points_i + 1'b1) >> 1);

  brc_interp_walk u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (walk_start),
      .points_i      (points_i),
      .first_index_i (first_index),
      .last_index_i  (last_index),
      .advance_i     (walk_advance),
      .point_a_i     (point_a_i),
      .point_a_inv_i (point_a_inv_i),
      .point_hard_i  (point_hard_i),
      .point_second_i(point_second_i),
      .step_o        (walk_step)
  );

  // Pick the pivot: the lower polynomial with a nonzero discrepancy, Q_1 on a tie
  assign disc            = (next_q.kind == STEP_BF) ? eval_b : eval_x;
  assign disc_nonzero[0] = disc[0] != '0;
  assign disc_nonzero[1] = disc[1] != '0;
  assign pivot           = !disc_nonzero[0] || (disc_nonzero[1] && (wdeg_q[1] <= wdeg_q[0]));
  assign disc_pivot      = pivot ? disc[1] : disc[0];
  assign disc_other      = pivot ? disc[0] : disc[1];

  // Discrepancy of R = M / (x - a) at the new point, and whether R is lower than Q_p
  assign disc_r          = gf_mul(eval_b[0], eval_x[1]) ^ gf_mul(eval_b[1], eval_x[0]);
  assign wdeg_r          = wdeg_q[!pivot] - wdeg_t'(1);
  assign r_lower         = (wdeg_r < wdeg_q[pivot]) || ((wdeg_r == wdeg_q[pivot]) && !pivot);

  // Form the constants of the pass and the new weighted degrees
  always_comb begin
    pass_d          = '0;
    pass_d.backward = next_q.kind == STEP_BF;
    pass_d.pivot    = pivot;
    pass_d.a        = next_q.a;
    pass_d.a_inv    = next_q.a_inv;
    pass_d.eval_fwd = walk_step.kind == STEP_FWD;
    wdeg_step       = wdeg_q;
    if (next_q.kind == STEP_BF) begin
      pass_d.scale_p = disc_pivot;
      pass_d.scale_o = disc_other;
      pass_d.disc_p  = gf_mul(disc_pivot, next_q.y_old ^ next_q.y_new);
      pass_d.disc_r  = disc_r;
      if ((disc_r != '0) && r_lower) begin
        pass_d.pivot_out = PIVOT_COMB;
        pass_d.other_out = OTHER_MIX;
      end else begin
        pass_d.pivot_out  = PIVOT_SHIFT;
        pass_d.other_out  = OTHER_COMB;
        wdeg_step[pivot]  = wdeg_q[pivot] + wdeg_t'(1);
        wdeg_step[!pivot] = wdeg_r;
      end
      span_pass = span_full;
    end else begin
      pass_d.scale_p   = (disc_other != '0) ? disc_pivot : sym_t'(1);
      pass_d.scale_o   = disc_other;
      pass_d.other_out = OTHER_MIX;
      if (disc_nonzero != '0) begin
        pass_d.pivot_out = PIVOT_SHIFT;
        wdeg_step[pivot] = wdeg_q[pivot] + wdeg_t'(1);
      end else begin
        pass_d.pivot_out = PIVOT_KEEP;
      end
      // Forward passes of the first vector stop above the current degree
      span_pass = pair_idx_t'((next_q.point + PTS_W'(2)) >> 1);
      if (span_pass > span_full) begin
        span_pass = span_full;
      end
    end
  end

  // Start the powers of the next point, a^(2m) and a^(2m+1) and their multiples by y
  always_comb begin
    if (walk_step.kind == STEP_FWD) begin
      pow[0] = sym_t'(1);
      pow[1] = walk_step.a;
      pow[2] = walk_step.y_new;
      pow[3] = gf_mul(walk_step.a, walk_step.y_new);
    end else begin
      pow[0] = walk_step.y_new;
      pow[1] = sym_t'(1);
      pow[2] = sym_t'(1);
      pow[3] = walk_step.a;
    end
    pow_step = gf_square(walk_step.a);
  end

  // Start with the discrepancies of Q_0 = 1 and Q_1 = y at the first point
  assign acc_fwd[0] = sym_t'(1);
  assign acc_fwd[1] = walk_step.y_new;

  assign snap_take  = snap_valid_q && snap_ready_i;
  assign leave      = (state_q != CORE_IDLE) && (kill_i || stop_i);

  // Walk, decide, issue the pairs and hand over each vector
  always_comb begin
    state_d      = state_q;
    next_d       = next_q;
    span_d       = span_q;
    pair_d       = pair_q;
    wdeg_d       = wdeg_q;
    snap_index_d = snap_index_q;
    snap_valid_d = snap_valid_q;
    snap_min_d   = snap_min_q;
    walk_start   = 1'b0;
    walk_advance = 1'b0;
    pipe_init    = 1'b0;
    acc_load     = 1'b0;
    pow_load     = 1'b0;
    issue_valid  = 1'b0;

    if (snap_take) begin
      snap_valid_d = 1'b0;
      snap_index_d = snap_index_q + 1'b1;
    end

    unique case (state_q)
      CORE_IDLE: begin
        if (start_i && !kill_i && core_used) begin
          walk_start   = 1'b1;
          pipe_init    = 1'b1;
          wdeg_d[0]    = wdeg_t'(0);
          wdeg_d[1]    = -wdeg_t'(1);
          snap_index_d = first_index;
          if (points_i == '0) begin
            snap_valid_d = 1'b1;
            snap_min_d   = 1'b1;
            state_d      = CORE_LAST;
          end else begin
            state_d = CORE_INIT;
          end
        end
      end
      CORE_INIT: begin
        next_d       = walk_step;
        walk_advance = 1'b1;
        acc_load     = 1'b1;
        state_d      = CORE_DECIDE;
      end
      CORE_DECIDE: begin
        next_d       = walk_step;
        walk_advance = 1'b1;
        pow_load     = 1'b1;
        wdeg_d       = wdeg_step;
        span_d       = span_pass;
        pair_d       = '0;
        state_d      = CORE_ISSUE;
      end
      CORE_ISSUE: begin
        // Hold the first pair until the previous vector is handed over
        if ((pair_q != '0) || !snap_valid_q || snap_ready_i) begin
          issue_valid = 1'b1;
          pair_d      = pair_q + 1'b1;
          if (pair_q == span_q) begin
            state_d = CORE_DRAIN;
          end
        end
      end
      CORE_DRAIN: begin
        if (pipe_done) begin
          if (next_q.kind != STEP_FWD) begin
            snap_valid_d = 1'b1;
            snap_min_d   = wdeg_q[1] <= wdeg_q[0];
          end
          state_d = (next_q.kind == STEP_END) ? CORE_LAST : CORE_DECIDE;
        end
      end
      CORE_LAST: begin
        if (snap_take) begin
          state_d = CORE_IDLE;
        end
      end
      default: state_d = CORE_IDLE;
    endcase

    // Drop the job at once on abort or stop
    if (leave) begin
      state_d      = CORE_IDLE;
      snap_valid_d = 1'b0;
      issue_valid  = 1'b0;
    end
  end

  assign pipe_flush = leave;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CORE_IDLE;
      next_q       <= '0;
      pass_q       <= '0;
      span_q       <= '0;
      pair_q       <= '0;
      wdeg_q       <= '0;
      last_q       <= '0;
      snap_index_q <= '0;
      snap_valid_q <= 1'b0;
      snap_min_q   <= 1'b0;
    end else begin
      state_q      <= state_d;
      next_q       <= next_d;
      span_q       <= span_d;
      pair_q       <= pair_d;
      wdeg_q       <= wdeg_d;
      snap_index_q <= snap_index_d;
      snap_valid_q <= snap_valid_d;
      snap_min_q   <= snap_min_d;
      if (state_q == CORE_DECIDE) begin
        pass_q <= pass_d;
      end
      if (walk_start) begin
        last_q <= last_index;
      end
    end
  end

  brc_interp_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (pipe_init),
      .flush_i      (pipe_flush),
      .pass_i       (pass_q),
      .pow_load_i   (pow_load),
      .pow_i        (pow),
      .pow_step_i   (pow_step),
      .acc_load_i   (acc_load),
      .acc_fwd_i    (acc_fwd),
      .issue_valid_i(issue_valid),
      .issue_pair_i (pair_q),
      .issue_first_i(pair_q == '0),
      .issue_last_i (pair_q == span_q),
      .done_o       (pipe_done),
      .eval_x_o     (eval_x),
      .eval_b_o     (eval_b),
      .snap_sel_i   (snap_min_q),
      .snap_q1_deg_o(snap_q1_deg),
      .snap_q0_o    (snap_q0),
      .snap_q1_o    (snap_q1)
  );

  // Snapshot of the minimal polynomial
  assign idle_o       = state_q == CORE_IDLE;
  assign snap_valid_o = snap_valid_q;
  always_comb begin
    snap_o        = '0;
    snap_o.job    = job_i;
    snap_o.index  = snap_index_q;
    snap_o.last   = snap_index_q == last_q;
    snap_o.q1_deg = snap_q1_deg;
    snap_o.q0     = snap_q0;
    snap_o.q1     = snap_q1;
  end

`ifndef BRC_NO_ASSERT
  // Points interpolated so far
  logic [PTS_W:0] points_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      points_done_q <= '0;
    end else if (walk_start) begin
      points_done_q <= '0;
    end else if ((state_q == CORE_DECIDE) && (next_q.kind == STEP_FWD)) begin
      points_done_q <= points_done_q + 1'b1;
    end
  end

  `BRC_ASSERT(
      CoreWeightSum,
      state_q != CORE_IDLE && state_q != CORE_INIT |-> wdeg_q[0] + wdeg_q[1] + wdeg_t'(1) == wdeg_t'(points_done_q),
      clk_i, rst_ni)
  `BRC_ASSERT(
      CoreWeightRange,
      state_q != CORE_IDLE |-> wdeg_q[0] >= wdeg_t'(0) && wdeg_q[1] >= -wdeg_t'(1) && wdeg_q[0] <= wdeg_t'(points_i) && wdeg_q[1] <= wdeg_t'(points_i),
      clk_i, rst_ni)
  `BRC_ASSERT(CoreBackwardNonzero,
              state_q == CORE_DECIDE && next_q.kind == STEP_BF |-> eval_b != '0, clk_i, rst_ni)
  `BRC_ASSERT(CoreForwardNonzero,
              state_q == CORE_DECIDE && next_q.kind == STEP_FWD |-> eval_x != '0, clk_i, rst_ni)
  `BRC_ASSERT(CoreDecideKnown, state_q == CORE_DECIDE |-> next_q.kind != STEP_END, clk_i, rst_ni)
  `BRC_ASSERT(CoreSnapHeld,
              snap_valid_o && !snap_ready_i && !kill_i && !stop_i |=> snap_valid_o && $stable
              (snap_o), clk_i, rst_ni)
  `BRC_ASSERT(CoreSnapNotOverwritten,
              state_q == CORE_DRAIN && pipe_done && next_q.kind != STEP_FWD |-> !snap_valid_q,
              clk_i, rst_ni)
  `BRC_ASSERT(CoreSnapOnlyBusy, snap_valid_o |-> state_q != CORE_IDLE, clk_i, rst_ni)
  `BRC_ASSERT(CoreLeaveClean, leave |=> !snap_valid_o && idle_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(CoreSnapValidKnown, snap_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(CoreSnapKnown, snap_valid_o ? snap_o : '0, clk_i, rst_ni)
`endif

endmodule : brc_interp_core
