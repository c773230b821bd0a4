// Serial Chien search and error values of the corrector

`include "brc_assert.svh"

module brc_corr_chien
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_gf_pkg::*;
  import brc_gf_rom_pkg::*;
  import brc_hdd_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 load_i,
    input  logic                 start_i,
    input  logic                 abort_i,
    input  logic [      N_W-1:0] n_i,
    input  sym_t [SNAP_COEF-1:0] q0_i,
    input  sym_t [SNAP_COEF-1:0] q1_i,
    input  sym_t [    PAR_MAX:0] v_i,
    input  pos_t [  PAR_MAX-1:0] rbar_pos_i,
    input  logic [    PAR_W-1:0] rbar_count_i,
    output logic                 busy_o,
    output logic                 corr_valid_o,
    output pos_t                 corr_pos_o,
    output sym_t                 corr_value_o,
    output logic                 done_o
);

  // One step of every register is a multiplication by alpha^i
  localparam hdd_pow_t POW_STEP = hdd_pow_table(1, 0);

  // Control carried down the pipeline
  typedef struct packed {
    logic valid;
    logic last;
    pos_t pos;
  } stage_ctl_t;

  // Search registers
  logic                       run_q;
  logic                       run_d;
  pos_t                       pos_q;
  pos_t                       pos_d;
  pos_t                       last_pos_q;
  sym_t       [SNAP_COEF-1:0] q0_q;
  sym_t       [SNAP_COEF-1:0] q0_d;
  sym_t       [SNAP_COEF-1:0] q1_q;
  sym_t       [SNAP_COEF-1:0] q1_d;
  sym_t       [    PAR_MAX:0] v_q;
  sym_t       [    PAR_MAX:0] v_d;
  stage_ctl_t                 ctl0;

  // Sums
  stage_ctl_t                 ctl1_q;
  sym_t                       q0_sum_q;
  sym_t                       q1_sum_q;
  sym_t                       odd_sum_q;
  sym_t                       v_sum_q;
  logic       [  PAR_MAX-1:0] hit_q;

  // Denominator and root flag
  stage_ctl_t                 ctl2_q;
  sym_t                       q0_2_q;
  sym_t                       den_q;
  logic                       keep2_q;

  // Inverse
  stage_ctl_t                 ctl3_q;
  sym_t                       q0_3_q;
  sym_t                       inv_q;
  logic                       keep3_q;

  // Error value
  stage_ctl_t                 ctl4_q;
  sym_t                       value_q;
  logic                       keep4_q;

  // Load the coefficients and step one position a cycle
  always_comb begin
    run_d = run_q;
    pos_d = pos_q;
    q0_d  = q0_q;
    q1_d  = q1_q;
    v_d   = v_q;
    if (load_i) begin
      q0_d = q0_i;
      q1_d = q1_i;
    end
    if (start_i) begin
      run_d = 1'b1;
      pos_d = '0;
      v_d   = v_i;
    end else if (abort_i) begin
      run_d = 1'b0;
    end else if (run_q) begin
      for (int i = 0; i < SNAP_COEF; i++) begin
        q0_d[i] = hdd_mul_const(q0_q[i], POW_STEP[i]);
        q1_d[i] = hdd_mul_const(q1_q[i], POW_STEP[i]);
      end
      for (int i = 0; i <= PAR_MAX; i++) begin
        v_d[i] = hdd_mul_const(v_q[i], POW_STEP[i]);
      end
      pos_d = pos_q + 1'b1;
      if (pos_q == last_pos_q) begin
        run_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q      <= 1'b0;
      pos_q      <= '0;
      last_pos_q <= '0;
      q0_q       <= '0;
      q1_q       <= '0;
      v_q        <= '0;
    end else begin
      run_q <= run_d;
      pos_q <= pos_d;
      q0_q  <= q0_d;
      q1_q  <= q1_d;
      v_q   <= v_d;
      if (load_i) begin
        last_pos_q <= pos_t'(n_i - 1'b1);
      end
    end
  end

  assign ctl0.valid = run_q && !abort_i;
  assign ctl0.last  = pos_q == last_pos_q;
  assign ctl0.pos   = pos_q;

  // Sum the registers and compare the position with the unreliable set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl1_q <= '0;
    end else begin
      ctl1_q <= ctl0;
    end
  end

  always_ff @(posedge clk_i) begin
    sym_t q0_sum;
    sym_t q1_sum;
    sym_t odd_sum;
    sym_t v_sum;
    q0_sum  = '0;
    q1_sum  = '0;
    odd_sum = '0;
    v_sum   = '0;
    for (int i = 0; i < SNAP_COEF; i++) begin
      q0_sum ^= q0_q[i];
      q1_sum ^= q1_q[i];
      if (i % 2 == 1) begin
        odd_sum ^= q1_q[i];
      end
    end
    for (int i = 0; i <= PAR_MAX; i++) begin
      v_sum ^= v_q[i];
    end
    q0_sum_q  <= q0_sum;
    q1_sum_q  <= q1_sum;
    odd_sum_q <= odd_sum;
    v_sum_q   <= v_sum;
    for (int m = 0; m < PAR_MAX; m++) begin
      hit_q[m] <= (rbar_pos_i[m] == pos_q) && (PAR_W'(m) < rbar_count_i);
    end
  end

  // Form x*q1'(x)*V(x); its alpha^j factor cancels the one in front of q0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl2_q <= '0;
    end else begin
      ctl2_q <= abort_i ? '0 : ctl1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    q0_2_q  <= q0_sum_q;
    den_q   <= gf_mul(odd_sum_q, v_sum_q);
    keep2_q <= (q1_sum_q == '0) && (hit_q == '0);
  end

  // Invert the denominator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl3_q <= '0;
    end else begin
      ctl3_q <= abort_i ? '0 : ctl2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    q0_3_q  <= q0_2_q;
    inv_q   <= gf_inv(den_q);
    keep3_q <= keep2_q;
  end

  // Error value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl4_q <= '0;
    end else begin
      ctl4_q <= abort_i ? '0 : ctl3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    value_q <= gf_mul(q0_3_q, inv_q);
    keep4_q <= keep3_q;
  end

  // A root whose value is zero changes nothing
  assign corr_valid_o = ctl4_q.valid && keep4_q && (value_q != '0);
  assign corr_pos_o   = ctl4_q.pos;
  assign corr_value_o = value_q;
  assign done_o       = ctl4_q.valid && ctl4_q.last;
  assign busy_o       = run_q || ctl1_q.valid || ctl2_q.valid || ctl3_q.valid || ctl4_q.valid;

  `BRC_ASSERT(a_start_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `BRC_ASSERT(a_load_idle, load_i |-> !busy_o && !start_i, clk_i, rst_ni)
  `BRC_ASSERT(a_length, load_i |-> n_i != '0 && n_i <= N_W'(N_MAX), clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_corr_known, corr_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `BRC_COVER(c_root_in_rbar, ctl1_q.valid && q1_sum_q == '0 && hit_q != '0, clk_i, rst_ni)
  `BRC_COVER(c_correction, corr_valid_o, clk_i, rst_ni)

endmodule : brc_corr_chien
