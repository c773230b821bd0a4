// Chien root counter

`include "brc_assert.svh"

module brc_psel_roots
  import brc_pkg::*;
  import brc_gf_pkg::gf_mul;
  import brc_soft_pkg::*;
  import brc_hdd_pkg::hdd_alpha_pow;
  import brc_hdd_pkg::hdd_mul_const;
  import brc_psel_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            load_i,
    input  psel_buf_idx_t                   load_buf_i,
    input  logic          [        N_W-1:0] load_n_i,
    input  sym_t          [  SNAP_COEF-1:0] load_coef_i,
    input  logic          [  PSEL_BUFS-1:0] kill_i,
    output logic                            load_ready_o,
    output logic                            near_free_o,
    output logic                            result_valid_o,
    output psel_buf_idx_t                   result_buf_o,
    output logic          [PSEL_ROOT_W-1:0] result_roots_o
);

  localparam int LANES_N = PSEL_LANES;
  localparam int COUNT_W = $clog2(PSEL_LANES + 1);

  typedef sym_t [SNAP_COEF-1:0] coef_pow_t;
  typedef coef_pow_t [LANES_N-1:0] lane_pow_t;

  // Powers alpha^(step*j) for j = 0 .. SNAP_COEF-1
  function automatic coef_pow_t coef_pow_table(input int step);
    coef_pow_t powers;
    sym_t      ratio;
    ratio     = hdd_alpha_pow(step);
    powers[0] = sym_t'(1);
    for (int j = 1; j < SNAP_COEF; j++) begin
      powers[j] = gf_mul(powers[j-1], ratio);
    end
    return powers;
  endfunction

  function automatic lane_pow_t lane_pow_table();
    lane_pow_t powers;
    for (int l = 0; l < LANES_N; l++) begin
      powers[l] = coef_pow_table(l);
    end
    return powers;
  endfunction

  // Constant multipliers
  localparam coef_pow_t STEP_POW = coef_pow_table(LANES_N);
  localparam lane_pow_t LANE_POW = lane_pow_table();

  // Front end
  logic                             busy_q;
  logic                             busy_d;
  logic                             first_q;
  logic                             first_d;
  psel_buf_idx_t                    buffer_q;
  psel_buf_idx_t                    buffer_d;
  logic           [        N_W-1:0] remain_q;
  logic           [        N_W-1:0] remain_d;
  sym_t           [  SNAP_COEF-1:0] chien_q;
  sym_t           [  SNAP_COEF-1:0] chien_d;
  logic                             last_step;
  logic                             killed;

  // Pipeline
  psel_lane_ctl_t                   ctl_e;
  logic           [    LANES_N-1:0] live_e;
  sym_t           [    LANES_N-1:0] value_d;
  psel_lane_ctl_t                   ctl1_q;
  logic           [    LANES_N-1:0] live1_q;
  sym_t           [    LANES_N-1:0] value1_q;
  logic           [    COUNT_W-1:0] count_d;
  psel_lane_ctl_t                   ctl2_d;
  psel_lane_ctl_t                   ctl2_q;
  logic           [    COUNT_W-1:0] count2_q;
  logic                             take2;
  logic           [PSEL_ROOT_W-1:0] total_d;
  logic           [PSEL_ROOT_W-1:0] total_q;
  logic                             result_valid_q;
  psel_buf_idx_t                    result_buf_q;

  assign last_step = remain_q <= N_W'(LANES_N);
  assign killed    = kill_i[buffer_q];

  // Load a snapshot or step the Chien registers by alpha^(18 j)
  always_comb begin
    busy_d   = busy_q;
    first_d  = first_q;
    buffer_d = buffer_q;
    remain_d = remain_q;
    chien_d  = chien_q;
    if (load_i) begin
      busy_d   = 1'b1;
      first_d  = 1'b1;
      buffer_d = load_buf_i;
      remain_d = load_n_i;
      chien_d  = load_coef_i;
    end else if (busy_q) begin
      for (int j = 0; j < SNAP_COEF; j++) begin
        chien_d[j] = hdd_mul_const(chien_q[j], STEP_POW[j]);
      end
      first_d  = 1'b0;
      remain_d = remain_q - N_W'(LANES_N);
      if (last_step || killed) begin
        busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      first_q  <= 1'b0;
      buffer_q <= '0;
      remain_q <= '0;
    end else begin
      busy_q   <= busy_d;
      first_q  <= first_d;
      buffer_q <= buffer_d;
      remain_q <= remain_d;
    end
  end

  always_ff @(posedge clk_i) begin
    chien_q <= chien_d;
  end

  // Mark lanes past position n - 1
  always_comb begin
    ctl_e.valid  = busy_q && !killed;
    ctl_e.first  = first_q;
    ctl_e.last   = last_step;
    ctl_e.buffer = buffer_q;
    for (int l = 0; l < LANES_N; l++) begin
      live_e[l] = remain_q > N_W'(l);
    end
  end

  // Evaluate q1 at alpha^(i0 + l)
  always_comb begin
    for (int l = 0; l < LANES_N; l++) begin
      value_d[l] = '0;
      for (int j = 0; j < SNAP_COEF; j++) begin
        value_d[l] ^= hdd_mul_const(chien_q[j], LANE_POW[l][j]);
      end
    end
  end

  // Count the zero lanes
  always_comb begin
    count_d = '0;
    for (int l = 0; l < LANES_N; l++) begin
      count_d = count_d + COUNT_W'(live1_q[l] && (value1_q[l] == '0));
    end
  end

  // Drop the entries of a freed buffer
  always_comb begin
    ctl2_d       = ctl1_q;
    ctl2_d.valid = ctl1_q.valid && !kill_i[ctl1_q.buffer];
  end

  // Accumulate over the steps of one snapshot
  assign take2   = ctl2_q.valid && !kill_i[ctl2_q.buffer];
  assign total_d = (ctl2_q.first ? '0 : total_q) + PSEL_ROOT_W'(count2_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl1_q         <= '0;
      ctl2_q         <= '0;
      total_q        <= '0;
      result_valid_q <= 1'b0;
      result_buf_q   <= '0;
    end else begin
      // Stage 1: lane values
      ctl1_q         <= ctl_e;

      // Stage 2: zero lanes
      ctl2_q         <= ctl2_d;

      // Stage 3: root total
      result_valid_q <= take2 && ctl2_q.last;
      result_buf_q   <= ctl2_q.buffer;
      if (take2) begin
        total_q <= total_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    live1_q  <= live_e;
    value1_q <= value_d;
    count2_q <= count_d;
  end

  // The front end takes the next snapshot in its last step, so counting runs without a gap
  assign load_ready_o   = !busy_q || last_step || killed;
  assign near_free_o    = !busy_q || (remain_q <= N_W'(2 * LANES_N));
  assign result_valid_o = result_valid_q;
  assign result_buf_o   = result_buf_q;
  assign result_roots_o = total_q;

  `BRC_ASSERT(a_load_ready, load_i |-> load_ready_o, clk_i, rst_ni)
  `BRC_ASSERT(a_load_not_killed, load_i |-> !kill_i[load_buf_i], clk_i, rst_ni)
  `BRC_ASSERT(a_load_n, load_i |-> load_n_i != '0, clk_i, rst_ni)
  `BRC_ASSERT(a_roots_bound, result_valid_o |-> result_roots_o <= PSEL_ROOT_W'(N_MAX), clk_i,
              rst_ni)
  `BRC_ASSERT_KNOWN(a_result_valid_known, result_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ready_known, load_ready_o, clk_i, rst_ni)

endmodule : brc_psel_roots
