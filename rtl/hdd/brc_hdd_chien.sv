// Chien search, Forney values and verdict

`include "brc_assert.svh"

module brc_hdd_chien
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_gf_rom_pkg::*;
  import brc_hdd_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  hdd_core_word_t                       word_i,
    input  sym_t           [ HDD_LAMBDA_LEN-1:0] lambda_i,
    input  sym_t           [        PAR_MAX-1:0] omega_i,
    input  sym_t           [        PAR_MAX-1:0] syn_tilde_i,
    input  logic           [      HDD_DEG_W-1:0] degree_i,
    output logic                                 busy_o,
    output logic                                 ep_valid_o,
    output brc_job_tag_t                         ep_job_o,
    output logic           [          ROW_W-1:0] ep_row_o,
    output sym_t           [HDD_CHIEN_LANES-1:0] ep_sym_o,
    output logic                                 verdict_valid_o,
    output brc_job_tag_t                         verdict_job_o,
    output logic                                 verdict_ok_o,
    output logic                                 verdict_erasures_o,
    output logic           [       ERRCNT_W-1:0] verdict_err_count_o,
    output logic           [      ERASCNT_W-1:0] verdict_rho_o,
    output logic           [       MARGIN_W-1:0] verdict_margin_o,
    output logic                                 verdict_unchecked_o
);

  localparam int CHIEN_LANES = HDD_CHIEN_LANES;
  localparam int HALF = CHIEN_LANES / 2;
  localparam int COUNT_W = $clog2(CHIEN_LANES + 1);

  // Constant multipliers
  localparam hdd_pow_t POW_STEP = hdd_pow_table(CHIEN_LANES, 0);
  localparam hdd_pow_t POW_STEP_SHIFT = hdd_pow_table(CHIEN_LANES, CHIEN_LANES);
  localparam hdd_pow_t POW_PRE = hdd_pow_table(CHIEN_LANES - 1, 0);

  typedef hdd_pow_t [CHIEN_LANES-1:0] lane_pow_t;

  // Per-lane tables alpha^(l*i + shift*l), or alpha^((CHIEN_LANES-1-l)*i) when reversed
  function automatic lane_pow_t lane_pow_table(input int shift, input logic reversed);
    lane_pow_t powers;
    for (int l = 0; l < CHIEN_LANES; l++) begin
      powers[l] = reversed ? hdd_pow_table(CHIEN_LANES - 1 - l, 0) : hdd_pow_table(l, shift * l);
    end
    return powers;
  endfunction

  localparam lane_pow_t LANE_POW = lane_pow_table(0, 1'b0);
  localparam lane_pow_t LANE_POW_SHIFT = lane_pow_table(1, 1'b0);
  localparam lane_pow_t LANE_POW_CHECK = lane_pow_table(0, 1'b1);

  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic                   last;
    brc_job_tag_t           job;
    logic [ROW_W-1:0]       row;
    logic [CHIEN_LANES-1:0] live;
    logic [CHIEN_LANES-1:0] fill;
  } lane_ctl_t;

  // Front stage: running coefficients and the word record
  logic                                busy_q;
  logic                                busy_d;
  hdd_core_word_t                      word_q;
  sym_t           [HDD_LAMBDA_LEN-1:0] lambda_q;
  sym_t           [HDD_LAMBDA_LEN-1:0] lambda_d;
  sym_t           [       PAR_MAX-1:0] omega_q;
  sym_t           [       PAR_MAX-1:0] omega_d;
  sym_t           [       PAR_MAX-1:0] syn_q;
  logic           [     HDD_DEG_W-1:0] degree_q;
  logic           [    HDD_STEP_W-1:0] step_q;
  logic           [    HDD_STEP_W-1:0] step_d;
  logic           [    HDD_STEP_W-1:0] step_last_q;
  logic           [     HDD_LAT_W-1:0] hold_q;
  logic           [     HDD_LAT_W-1:0] hold_d;
  logic                                active;

  // Pipeline stages
  lane_ctl_t                           ctl_e;
  lane_ctl_t                           ctl1_q;
  lane_ctl_t                           ctl2_q;
  lane_ctl_t                           ctl3_q;
  sym_t           [   CHIEN_LANES-1:0] even_d;
  sym_t           [   CHIEN_LANES-1:0] odd_d;
  sym_t           [   CHIEN_LANES-1:0] value_d;
  sym_t           [   CHIEN_LANES-1:0] even_q;
  sym_t           [   CHIEN_LANES-1:0] odd_q;
  sym_t           [   CHIEN_LANES-1:0] value1_q;
  logic           [   CHIEN_LANES-1:0] root2_q;
  sym_t           [   CHIEN_LANES-1:0] inverse2_q;
  sym_t           [   CHIEN_LANES-1:0] value2_q;
  logic           [   CHIEN_LANES-1:0] root3_q;
  sym_t           [   CHIEN_LANES-1:0] error3_q;

  // Accumulators
  sym_t           [       PAR_MAX-1:0] check_q;
  sym_t           [       PAR_MAX-1:0] check_d;
  logic           [      ERRCNT_W-1:0] roots_q;
  logic           [      ERRCNT_W-1:0] roots_d;
  logic           [      ERRCNT_W-1:0] errors_q;
  logic           [      ERRCNT_W-1:0] errors_d;
  logic                                fill_root_q;
  logic                                fill_root_d;
  hdd_core_word_t                      acc_word_q;
  logic           [     HDD_DEG_W-1:0] acc_degree_q;
  logic                                acc_done_q;

  // Verdict
  logic                                too_many;
  logic                                pattern_ok;
  logic                                verdict_ok;
  logic           [       ERASCNT_W:0] budget_left;
  logic           [      MARGIN_W-1:0] margin;
  logic                                unchecked;
  logic                                verdict_valid_q;
  brc_job_tag_t                        verdict_job_q;
  logic                                verdict_ok_q;
  logic                                verdict_erasures_q;
  logic           [      ERRCNT_W-1:0] verdict_err_count_q;
  logic           [     ERASCNT_W-1:0] verdict_rho_q;
  logic           [      MARGIN_W-1:0] verdict_margin_q;
  logic                                verdict_unchecked_q;

  assign active = busy_q && (step_q <= step_last_q);

  // Load a word and advance one row pair a cycle
  always_comb begin
    busy_d   = busy_q;
    lambda_d = lambda_q;
    omega_d  = omega_q;
    step_d   = step_q;
    hold_d   = hold_q;
    if (start_i) begin
      busy_d   = 1'b1;
      lambda_d = lambda_i;
      omega_d  = omega_i;
      step_d   = '0;
      hold_d   = hdd_chien_slot(word_i.geom) - 1'b1;
    end else if (busy_q) begin
      for (int i = 0; i < HDD_LAMBDA_LEN; i++) begin
        lambda_d[i] = hdd_mul_const(lambda_q[i], POW_STEP[i]);
      end
      for (int i = 0; i < PAR_MAX; i++) begin
        omega_d[i] = hdd_mul_const(omega_q[i], POW_STEP_SHIFT[i]);
      end
      step_d = step_q + 1'b1;
      hold_d = hold_q - 1'b1;
      if (hold_q == '0) begin
        busy_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      word_q      <= '0;
      lambda_q    <= '0;
      omega_q     <= '0;
      syn_q       <= '0;
      degree_q    <= '0;
      step_q      <= '0;
      step_last_q <= '0;
      hold_q      <= '0;
    end else begin
      busy_q   <= busy_d;
      lambda_q <= lambda_d;
      omega_q  <= omega_d;
      step_q   <= step_d;
      hold_q   <= hold_d;
      if (start_i) begin
        word_q      <= word_i;
        syn_q       <= syn_tilde_i;
        degree_q    <= degree_i;
        step_last_q <= HDD_STEP_W'(hdd_chien_cycles(word_i.geom) - 1'b1);
      end
    end
  end

  // Mark fill lanes and lanes past the last row
  always_comb begin
    ctl_e       = '0;
    ctl_e.valid = active;
    ctl_e.first = (step_q == '0);
    ctl_e.last  = (step_q == step_last_q);
    ctl_e.job   = word_q.job;
    ctl_e.row   = {step_q, 1'b0};
    for (int l = 0; l < CHIEN_LANES; l++) begin
      ctl_e.fill[l] = (step_q == '0) && (l < int'(word_q.geom.fill));
      ctl_e.live[l] = !ctl_e.fill[l] && !(ctl_e.last && word_q.geom.rows[0] && (l >= HALF));
    end
  end

  // Evaluate locator halves and x * evaluator at alpha^(8c + l)
  always_comb begin
    for (int l = 0; l < CHIEN_LANES; l++) begin
      even_d[l]  = '0;
      odd_d[l]   = '0;
      value_d[l] = '0;
      for (int i = 0; i < HDD_LAMBDA_LEN; i += 2) begin
        even_d[l] ^= hdd_mul_const(lambda_q[i], LANE_POW[l][i]);
      end
      for (int i = 1; i < HDD_LAMBDA_LEN; i += 2) begin
        odd_d[l] ^= hdd_mul_const(lambda_q[i], LANE_POW[l][i]);
      end
      for (int i = 0; i < PAR_MAX; i++) begin
        value_d[l] ^= hdd_mul_const(omega_q[i], LANE_POW_SHIFT[l][i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl1_q     <= '0;
      even_q     <= '0;
      odd_q      <= '0;
      value1_q   <= '0;
      ctl2_q     <= '0;
      root2_q    <= '0;
      inverse2_q <= '0;
      value2_q   <= '0;
      ctl3_q     <= '0;
      root3_q    <= '0;
      error3_q   <= '0;
    end else begin
      // Stage 1: sums
      ctl1_q   <= ctl_e;
      even_q   <= even_d;
      odd_q    <= odd_d;
      value1_q <= value_d;

      // Stage 2: roots and inverse of the odd half
      ctl2_q   <= ctl1_q;
      value2_q <= value1_q;
      for (int l = 0; l < CHIEN_LANES; l++) begin
        root2_q[l] <= ctl1_q.valid && (ctl1_q.live[l] || ctl1_q.fill[l]) && (even_q[l] == odd_q[l]);
        inverse2_q[l] <= gf_inv(odd_q[l]);
      end

      // Stage 3: Forney value
      ctl3_q <= ctl2_q;
      for (int l = 0; l < CHIEN_LANES; l++) begin
        root3_q[l]  <= root2_q[l];
        error3_q[l] <= (root2_q[l] && ctl2_q.live[l]) ? gf_mul(value2_q[l], inverse2_q[l]) : '0;
      end
    end
  end

  // Accumulate the error-pattern syndromes, roots and errors
  always_comb begin
    logic [COUNT_W-1:0] root_count;
    logic [COUNT_W-1:0] error_count;
    sym_t               term;
    term        = '0;
    check_d     = check_q;
    roots_d     = roots_q;
    errors_d    = errors_q;
    fill_root_d = fill_root_q;
    root_count  = '0;
    error_count = '0;
    for (int l = 0; l < CHIEN_LANES; l++) begin
      root_count  = root_count + COUNT_W'(root3_q[l] && ctl3_q.live[l]);
      error_count = error_count + COUNT_W'(error3_q[l] != '0);
    end
    if (ctl3_q.valid) begin
      for (int j = 1; j <= PAR_MAX; j++) begin
        term = ctl3_q.first ? hdd_mul_const(syn_q[j-1], POW_PRE[j]) :
            hdd_mul_const(check_q[j-1], POW_STEP[j]);
        for (int l = 0; l < CHIEN_LANES; l++) begin
          term ^= hdd_mul_const(error3_q[l], LANE_POW_CHECK[l][j]);
        end
        check_d[j-1] = term;
      end
      roots_d     = (ctl3_q.first ? '0 : roots_q) + ERRCNT_W'(root_count);
      errors_d    = (ctl3_q.first ? '0 : errors_q) + ERRCNT_W'(error_count);
      fill_root_d = (!ctl3_q.first && fill_root_q) || |(root3_q & ctl3_q.fill);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q      <= '0;
      roots_q      <= '0;
      errors_q     <= '0;
      fill_root_q  <= 1'b0;
      acc_word_q   <= '0;
      acc_degree_q <= '0;
      acc_done_q   <= 1'b0;
    end else begin
      check_q     <= check_d;
      roots_q     <= roots_d;
      errors_q    <= errors_d;
      fill_root_q <= fill_root_d;
      acc_done_q  <= ctl3_q.valid && ctl3_q.last;
      if (ctl3_q.valid && ctl3_q.first) begin
        acc_word_q   <= word_q;
        acc_degree_q <= degree_q;
      end
    end
  end

  // Decide the verdict
  always_comb begin
    logic [HDD_DEG_W:0] budget_used;
    logic [ERASCNT_W:0] budget;
    too_many   = acc_word_q.rho > ERASCNT_W'(acc_word_q.geom.parity);
    pattern_ok = 1'b1;
    for (int j = 0; j < PAR_MAX; j++) begin
      if ((j < int'(acc_word_q.geom.parity)) && (check_q[j] != '0)) begin
        pattern_ok = 1'b0;
      end
    end
    budget_used = {acc_degree_q, 1'b0};
    budget = {1'b0, acc_word_q.rho} + (ERASCNT_W + 1)'(acc_word_q.geom.parity);
    verdict_ok  = !too_many && pattern_ok && !fill_root_q
               && (roots_q == ERRCNT_W'(acc_degree_q))
               && ((ERASCNT_W + 1)'(budget_used) <= budget);

    // Keep what is left of the budget, zero for a failed word
    budget_left = budget - (ERASCNT_W + 1)'(budget_used);
    margin = verdict_ok ? MARGIN_W'(budget_left) : '0;
    unchecked = verdict_ok && (acc_word_q.rho == ERASCNT_W'(acc_word_q.geom.parity))
             && (ERASCNT_W'(acc_degree_q) == acc_word_q.rho);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_q     <= 1'b0;
      verdict_job_q       <= '0;
      verdict_ok_q        <= 1'b0;
      verdict_erasures_q  <= 1'b0;
      verdict_err_count_q <= '0;
      verdict_rho_q       <= '0;
      verdict_margin_q    <= '0;
      verdict_unchecked_q <= 1'b0;
    end else begin
      verdict_valid_q <= acc_done_q;
      if (acc_done_q) begin
        verdict_job_q       <= acc_word_q.job;
        verdict_ok_q        <= verdict_ok;
        verdict_erasures_q  <= too_many;
        verdict_err_count_q <= errors_q;
        verdict_rho_q       <= acc_word_q.rho;
        verdict_margin_q    <= margin;
        verdict_unchecked_q <= unchecked;
      end
    end
  end

  // The next word may load in the last cycle of the slot
  assign busy_o              = busy_q && (hold_q != '0);
  assign ep_valid_o          = ctl3_q.valid;
  assign ep_job_o            = ctl3_q.job;
  assign ep_row_o            = ctl3_q.row;
  assign ep_sym_o            = error3_q;
  assign verdict_valid_o     = verdict_valid_q;
  assign verdict_job_o       = verdict_job_q;
  assign verdict_ok_o        = verdict_ok_q;
  assign verdict_erasures_o  = verdict_erasures_q;
  assign verdict_err_count_o = verdict_err_count_q;
  assign verdict_rho_o       = verdict_rho_q;
  assign verdict_margin_o    = verdict_margin_q;
  assign verdict_unchecked_o = verdict_unchecked_q;

  // One word in the front stage
  `BRC_ASSERT(a_start_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `BRC_ASSERT(a_roots_bound, acc_done_q |-> roots_q <= ERRCNT_W'(PAR_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_ep_order, ep_valid_o && !ctl3_q.first |-> $past(ep_valid_o) && ep_row_o == $past
                          (ep_row_o) + ROW_W'(2), clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ep_valid_known, ep_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_verdict_valid_known, verdict_valid_o, clk_i, rst_ni)

  // Margin of the verdict
  `BRC_ASSERT(a_margin_fail_zero, verdict_valid_o && !verdict_ok_o |-> verdict_margin_o == '0,
              clk_i, rst_ni)
  `BRC_ASSERT(a_margin_parity,
              acc_done_q && verdict_ok |-> budget_left <= (ERASCNT_W + 1)'(acc_word_q.geom.parity),
              clk_i, rst_ni)
  `BRC_ASSERT(a_unchecked_margin,
              verdict_valid_o && verdict_unchecked_o |-> verdict_ok_o && (verdict_margin_o == '0),
              clk_i, rst_ni)
  `BRC_COVER(c_unchecked, verdict_valid_o && verdict_unchecked_o, clk_i, rst_ni)
  `BRC_COVER(c_margin_full,
             verdict_valid_o && verdict_ok_o && (verdict_margin_o == MARGIN_W'(PAR_MAX)), clk_i,
             rst_ni)

endmodule : brc_hdd_chien
