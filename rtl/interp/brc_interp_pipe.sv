// Interpolator coefficient pipeline

`include "brc_assert.svh"

module brc_interp_pipe
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_soft_pkg::*;
  import brc_interp_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         init_i,
    input  logic                         flush_i,
    input  interp_pass_t                 pass_i,
    input  logic                         pow_load_i,
    input  eval_pow_t                    pow_i,
    input  sym_t                         pow_step_i,
    input  logic                         acc_load_i,
    input  sym_t         [          1:0] acc_fwd_i,
    input  logic                         issue_valid_i,
    input  pair_idx_t                    issue_pair_i,
    input  logic                         issue_first_i,
    input  logic                         issue_last_i,
    output logic                         done_o,
    output sym_t         [          1:0] eval_x_o,
    output sym_t         [          1:0] eval_b_o,
    input  logic                         snap_sel_i,
    output logic         [    DEG_W-1:0] snap_q1_deg_o,
    output sym_t         [SNAP_COEF-1:0] snap_q0_o,
    output sym_t         [SNAP_COEF-1:0] snap_q1_o
);

  typedef struct packed {
    logic      valid;
    logic      first;
    logic      last;
    pair_idx_t pair;
  } stage_ctl_t;

  // Coefficients, polynomial j then pair
  poly_pair_t [      1:0][PAIRS-1:0] coef_q;

  // Stage registers
  stage_ctl_t                        ctl2_q;
  stage_ctl_t                        ctl3_q;
  stage_ctl_t                        ctl4_q;
  poly_pair_t                        pivot2_q;
  poly_pair_t                        other2_q;
  poly_pair_t                        pivot3_q;
  poly_pair_t                        mix3_q;
  poly_pair_t                        pivot4_q;
  poly_pair_t                        mix4_q;
  poly_pair_t                        quot4_q;
  poly_pair_t                        shift4_q;
  sym_t       [      1:0]            quot_carry_q;
  sym_t       [      1:0]            shift_carry_q;

  // Evaluation at the next point
  eval_pow_t                         pow_q;
  sym_t                              pow_step_q;
  sym_t       [      1:0]            acc_x_q;
  sym_t       [      1:0]            acc_x_d;
  sym_t       [      1:0]            acc_b_q;
  sym_t       [      1:0]            acc_b_d;
  logic       [DEG_W-1:0]            deg_q         [2];
  logic       [DEG_W-1:0]            deg_d         [2];

  // Stage results
  poly_pair_t                        mix;
  poly_pair_t                        quot;
  poly_pair_t                        shift;
  poly_pair_t                        comb;
  poly_pair_t                        pivot_new;
  poly_pair_t                        other_new;
  poly_pair_t [      1:0]            poly_new;

  // Stage 1: read the pair of both polynomials in pivot order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl2_q <= '0;
    end else begin
      ctl2_q.valid <= issue_valid_i && !flush_i;
      ctl2_q.first <= issue_first_i;
      ctl2_q.last  <= issue_last_i;
      ctl2_q.pair  <= issue_pair_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      pivot2_q <= (issue_pair_i < pair_idx_t'(PAIRS)) ? coef_q[pass_i.pivot][issue_pair_i] : '0;
      other2_q <= (issue_pair_i < pair_idx_t'(PAIRS)) ? coef_q[!pass_i.pivot][issue_pair_i] : '0;
    end
  end

  // Stage 2: mix the other polynomial with the pivot
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 2; i++) begin
        mix[h][i] = gf_mul(pass_i.scale_p, other2_q[h][i]) ^ gf_mul(pass_i.scale_o, pivot2_q[h][i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl3_q <= '0;
    end else begin
      ctl3_q       <= ctl2_q;
      ctl3_q.valid <= ctl2_q.valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl2_q.valid) begin
      pivot3_q <= pivot2_q;
      mix3_q   <= mix;
    end
  end

  // Stage 3: divide the mix by (x - a) and multiply the pivot by (x - a), lowest pair first
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      quot[h][0]  = gf_mul(pass_i.a_inv, (ctl3_q.first ? '0 : quot_carry_q[h]) ^ mix3_q[h][0]);
      quot[h][1]  = gf_mul(pass_i.a_inv, quot[h][0] ^ mix3_q[h][1]);
      shift[h][0] = (ctl3_q.first ? '0 : shift_carry_q[h]) ^ gf_mul(pass_i.a, pivot3_q[h][0]);
      shift[h][1] = pivot3_q[h][0] ^ gf_mul(pass_i.a, pivot3_q[h][1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl4_q <= '0;
    end else begin
      ctl4_q       <= ctl3_q;
      ctl4_q.valid <= ctl3_q.valid && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctl3_q.valid) begin
      pivot4_q <= pivot3_q;
      mix4_q   <= mix3_q;
      quot4_q  <= quot;
      shift4_q <= shift;
      for (int h = 0; h < 2; h++) begin
        quot_carry_q[h]  <= quot[h][1];
        shift_carry_q[h] <= pivot3_q[h][1];
      end
    end
  end

  // Stage 4: final combination, back into polynomial order
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 2; i++) begin
        comb[h][i] = gf_mul(pass_i.disc_p, quot4_q[h][i]) ^ gf_mul(pass_i.disc_r, pivot4_q[h][i]);
      end
    end
    unique case (pass_i.pivot_out)
      PIVOT_COMB: pivot_new = comb;
      PIVOT_KEEP: pivot_new = pivot4_q;
      default:    pivot_new = shift4_q;
    endcase
    other_new   = (pass_i.other_out == OTHER_COMB) ? comb : mix4_q;
    poly_new[0] = pass_i.pivot ? other_new : pivot_new;
    poly_new[1] = pass_i.pivot ? pivot_new : other_new;
  end

  // Write back, or load Q_0 = 1 and Q_1 = y
  always_ff @(posedge clk_i) begin
    if (init_i) begin
      coef_q             <= '0;
      coef_q[0][0][0][0] <= sym_t'(1);
      coef_q[1][0][1][0] <= sym_t'(1);
    end else if (ctl4_q.valid) begin
      for (int j = 0; j < 2; j++) begin
        coef_q[j][ctl4_q.pair] <= poly_new[j];
      end
    end
  end

  // Accumulate the next point's values and track the degree of q1
  always_comb begin
    for (int j = 0; j < 2; j++) begin
      sym_t term1;
      sym_t term2;
      sym_t term3;
      sym_t term4;
      sym_t base_x;
      sym_t base_b;
      term1  = gf_mul(pass_i.eval_fwd ? poly_new[j][0][0] : poly_new[j][1][1], pow_q[0]);
      term2  = gf_mul(poly_new[j][0][1], pow_q[1]);
      term3  = gf_mul(poly_new[j][1][0], pow_q[2]);
      term4  = gf_mul(poly_new[j][1][1], pow_q[3]);
      base_x = ctl4_q.first ? '0 : acc_x_q[j];
      base_b = ctl4_q.first ? '0 : acc_b_q[j];
      if (pass_i.eval_fwd) begin
        acc_x_d[j] = base_x ^ term1 ^ term2 ^ term3 ^ term4;
        acc_b_d[j] = base_b;
      end else begin
        acc_x_d[j] = base_x ^ term1 ^ term2;
        acc_b_d[j] = base_b ^ term3 ^ term4;
      end
      if (poly_new[j][1][1] != '0) begin
        deg_d[j] = {ctl4_q.pair, 1'b1};
      end else if (poly_new[j][1][0] != '0) begin
        deg_d[j] = {ctl4_q.pair, 1'b0};
      end else begin
        deg_d[j] = ctl4_q.first ? DEG_NONE : deg_q[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pow_q      <= '0;
      pow_step_q <= '0;
      acc_x_q    <= '0;
      acc_b_q    <= '0;
      deg_q      <= '{default: DEG_NONE};
    end else begin
      if (pow_load_i) begin
        pow_q      <= pow_i;
        pow_step_q <= pow_step_i;
      end else if (ctl4_q.valid) begin
        for (int k = 0; k < 4; k++) begin
          pow_q[k] <= gf_mul(pow_q[k], pow_step_q);
        end
      end
      if (acc_load_i) begin
        acc_x_q <= acc_fwd_i;
      end else if (ctl4_q.valid) begin
        acc_x_q <= acc_x_d;
        acc_b_q <= acc_b_d;
      end
      if (init_i) begin
        deg_q[0] <= DEG_NONE;
        deg_q[1] <= '0;
      end else if (ctl4_q.valid) begin
        deg_q <= deg_d;
      end
    end
  end

  assign done_o = ctl4_q.valid && ctl4_q.last;
  assign eval_x_o = acc_x_q;
  assign eval_b_o = acc_b_q;

  // Snapshot taps
  assign snap_q1_deg_o = deg_q[snap_sel_i];
  always_comb begin
    for (int i = 0; i < SNAP_COEF; i++) begin
      snap_q0_o[i] = coef_q[snap_sel_i][i/2][0][i%2];
      snap_q1_o[i] = coef_q[snap_sel_i][i/2][1][i%2];
    end
  end

`ifndef BRC_NO_ASSERT
  // Coefficients that would leave the span at the last pair
  logic [1:0] nonzero_top;

  assign nonzero_top[0] = (pass_i.pivot_out == PIVOT_SHIFT) &&
      ((pivot4_q[0][1] != '0) || (pivot4_q[1][1] != '0));
  assign nonzero_top[1] = pass_i.backward && ((quot4_q[0][1] != '0) || (quot4_q[1][1] != '0));

  `BRC_ASSERT(PipeShiftInSpan, done_o |-> !nonzero_top[0], clk_i, rst_ni)
  `BRC_ASSERT(PipeDivisionExact, done_o |-> !nonzero_top[1], clk_i, rst_ni)
  `BRC_ASSERT(PipeNoInitInPass, init_i |-> !(ctl2_q.valid || ctl3_q.valid || ctl4_q.valid), clk_i,
              rst_ni)
  `BRC_ASSERT(PipeNoLoadInPass, (pow_load_i || acc_load_i) |-> !ctl4_q.valid, clk_i, rst_ni)
  `BRC_ASSERT(PipeIssueIndex, issue_valid_i |-> issue_pair_i < pair_idx_t'(PAIRS), clk_i, rst_ni)

`endif

endmodule : brc_interp_pipe
