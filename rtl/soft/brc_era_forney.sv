// Erasure decoder Forney schedule

`include "brc_assert.svh"

module brc_era_forney
  import brc_pkg::*;
  import brc_era_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start after the evaluator, run in the Forney step, clear on a new job or an abort
    input logic begin_i,
    input logic run_i,
    input logic clear_i,

    // Job size and the arrays the schedule reads
    input logic [  PAR_W-1:0] parity_i,
    input logic [  CHUNK_W:0] groups_i,
    input sym_t [PAR_MAX-1:0] point_i,
    input sym_t [PAR_MAX-1:0] omega_i,
    input sym_t [  PAR_MAX:0] vpoly_i,

    // Token for lane 0, the point of the lane that starts next, and the top odd coefficient
    output era_token_t             token_o,
    output sym_t                   x_start_o,
    output logic       [PAR_W-1:0] top_o
);

  logic       [  PAR_W-1:0] fs_top;
  logic       [ STEP_W-1:0] fs_half;
  logic       [ STEP_W-1:0] fs_period;
  logic       [ STEP_W-1:0] fs_vp_end;
  logic                     fs_run_q;
  logic                     fs_run_d;
  logic       [CHUNK_W-1:0] fs_round_q;
  logic       [CHUNK_W-1:0] fs_round_d;
  logic       [ STEP_W-1:0] fs_step_q;
  logic       [ STEP_W-1:0] fs_step_d;
  logic       [  PAR_W-1:0] fs_vindex_q;
  logic       [  PAR_W-1:0] fs_vindex_d;
  sym_t                     x_start_q;
  sym_t                     x_start_d;
  era_token_t               token_emit;

  // A lane evaluates X^(n-k-1) Omega(1/X) and V'(X) by Horner's rule, V' in steps of X^2 over the
  // odd coefficients of V. The value is the first divided by X V'(X), which equals
  // X^(n-k-1) Lambda'(1/X) at a root.
  assign fs_top    = parity_i[0] ? parity_i : parity_i - 1'b1;
  assign fs_half   = STEP_W'(fs_top >> 1);
  assign fs_vp_end = STEP_W'(parity_i) + fs_half;
  assign fs_period = fs_vp_end + STEP_W'(3);

  always_comb begin
    token_emit = '{kind: TOKEN_NONE, round: fs_round_q, coef: '0};
    if (fs_run_q) begin
      if (fs_step_q == '0) begin
        token_emit.kind = TOKEN_START;
        token_emit.coef = omega_i[0];
      end else if (fs_step_q < STEP_W'(parity_i)) begin
        token_emit.kind = TOKEN_OMEGA;
        token_emit.coef = read_entry(omega_i, fs_step_q[PAR_W-1:0]);
      end else if (fs_step_q < fs_vp_end) begin
        token_emit.kind = TOKEN_VPRIME;
        token_emit.coef = read_coef(vpoly_i, fs_vindex_q);
      end else if (fs_step_q == fs_vp_end) begin
        token_emit.kind = TOKEN_DENOM;
      end else if (fs_step_q == fs_vp_end + STEP_W'(1)) begin
        token_emit.kind = TOKEN_WAIT;
      end else begin
        token_emit.kind = TOKEN_FINAL;
      end
    end
  end

  // Step through the rounds, one per group of sixteen points
  always_comb begin
    fs_run_d    = fs_run_q;
    fs_round_d  = fs_round_q;
    fs_step_d   = fs_step_q;
    fs_vindex_d = fs_vindex_q;
    x_start_d   = x_start_q;

    if (begin_i) begin
      fs_run_d    = 1'b1;
      fs_round_d  = '0;
      fs_step_d   = '0;
      fs_vindex_d = fs_top - PAR_W'(2);
    end

    if (run_i && fs_run_q) begin
      if (fs_step_q < STEP_W'(ERA_LANES)) begin
        x_start_d = read_entry(point_i, lane_entry(fs_round_q, int'(fs_step_q)));
      end
      if (fs_step_q >= STEP_W'(parity_i) && fs_step_q < fs_vp_end) begin
        fs_vindex_d = fs_vindex_q - PAR_W'(2);
      end
      fs_step_d = fs_step_q + 1'b1;
      if (fs_step_q == fs_period - 1'b1) begin
        fs_step_d   = '0;
        fs_round_d  = fs_round_q + 1'b1;
        fs_vindex_d = fs_top - PAR_W'(2);
        if ((CHUNK_W + 1)'(fs_round_q) == groups_i - 1'b1) begin
          fs_run_d = 1'b0;
        end
      end
    end

    if (clear_i) begin
      fs_run_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fs_run_q    <= 1'b0;
      fs_round_q  <= '0;
      fs_step_q   <= '0;
      fs_vindex_q <= '0;
    end else begin
      fs_run_q    <= fs_run_d;
      fs_round_q  <= fs_round_d;
      fs_step_q   <= fs_step_d;
      fs_vindex_q <= fs_vindex_d;
    end
  end

  // The start point is data, written before the lane that reads it
  always_ff @(posedge clk_i) begin
    x_start_q <= x_start_d;
  end

  assign token_o   = token_emit;
  assign x_start_o = x_start_q;
  assign top_o     = fs_top;

  // Index ranges of the array reads
  `BRC_ASSERT(a_begin_alone, begin_i |-> !run_i, clk_i, rst_ni)
  `BRC_ASSERT(a_omega_index, token_emit.kind == TOKEN_OMEGA |-> fs_step_q < STEP_W'(PAR_MAX),
              clk_i, rst_ni)
  `BRC_ASSERT(a_vprime_index, token_emit.kind == TOKEN_VPRIME |-> fs_vindex_q <= PAR_W'(PAR_MAX),
              clk_i, rst_ni)
  `BRC_ASSERT(a_forney_top, run_i |-> fs_top <= PAR_W'(PAR_MAX), clk_i, rst_ni)

endmodule : brc_era_forney
