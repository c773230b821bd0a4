// Inversionless Berlekamp-Massey for errors and erasures

`include "brc_assert.svh"

module brc_hdd_bm
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_hdd_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  hdd_core_word_t                      word_i,
    input  sym_t           [       PAR_MAX-1:0] syn_tilde_i,
    input  sym_t           [       PAR_MAX-1:0] erasure_i,
    output logic                                busy_o,
    output logic                                done_o,
    output hdd_core_word_t                      word_o,
    output sym_t           [HDD_LAMBDA_LEN-1:0] lambda_o,
    output sym_t           [       PAR_MAX-1:0] omega_o,
    output sym_t           [       PAR_MAX-1:0] syn_tilde_o,
    output logic           [     HDD_DEG_W-1:0] degree_o
);

  localparam int KEY_W = HDD_DEG_W + 2;

  logic                                busy_q;
  logic                                busy_d;
  logic                                done_q;
  logic                                done_d;
  hdd_core_word_t                      word_q;
  hdd_core_word_t                      word_d;
  sym_t           [       PAR_MAX-1:0] syn_q;
  sym_t           [       PAR_MAX-1:0] syn_d;
  sym_t           [       PAR_MAX-1:0] erasure_q;
  sym_t           [       PAR_MAX-1:0] erasure_d;
  sym_t           [HDD_LAMBDA_LEN-1:0] lambda_q;
  sym_t           [HDD_LAMBDA_LEN-1:0] lambda_d;
  sym_t           [HDD_LAMBDA_LEN-1:0] shadow_q;
  sym_t           [HDD_LAMBDA_LEN-1:0] shadow_d;
  sym_t           [       PAR_MAX-1:0] product_q;
  sym_t           [       PAR_MAX-1:0] product_d;
  sym_t           [       PAR_MAX-1:0] partner_q;
  sym_t           [       PAR_MAX-1:0] partner_d;
  logic           [       PAR_MAX-1:0] pick_q;
  logic           [       PAR_MAX-1:0] pick_d;
  sym_t                                gamma_q;
  sym_t                                gamma_d;
  sym_t                                delta_q;
  sym_t                                delta_d;
  logic signed    [         KEY_W-1:0] key_q;
  logic signed    [         KEY_W-1:0] key_d;
  logic           [     HDD_DEG_W-1:0] degree_q;
  logic           [     HDD_DEG_W-1:0] degree_d;
  logic           [     HDD_DEG_W-1:0] erased_q;
  logic           [     HDD_DEG_W-1:0] erased_d;
  logic           [    HDD_ITER_W-1:0] iter_q;
  logic           [    HDD_ITER_W-1:0] iter_d;
  logic                                erase_step_q;
  logic                                erase_step_d;

  // State that this cycle's iteration works on
  hdd_core_word_t                      word_now;
  sym_t           [       PAR_MAX-1:0] erasure_now;
  sym_t           [HDD_LAMBDA_LEN-1:0] lambda_now;
  sym_t           [HDD_LAMBDA_LEN-1:0] shadow_now;
  sym_t           [       PAR_MAX-1:0] product_now;
  sym_t           [       PAR_MAX-1:0] partner_now;
  logic           [       PAR_MAX-1:0] pick_now;
  sym_t                                gamma_now;
  sym_t                                delta_now;
  logic signed    [         KEY_W-1:0] key_now;
  logic           [     HDD_DEG_W-1:0] degree_now;
  logic           [     HDD_DEG_W-1:0] erased_now;
  logic           [    HDD_ITER_W-1:0] iter_now;
  logic                                erase_step_now;
  logic                                run;

  sym_t                                scale;
  sym_t                                step;
  logic                                update;
  logic                                last;
  sym_t                                product_next;
  sym_t                                partner_pick;
  logic           [      HDD_ITER_W:0] iter_next;
  sym_t           [HDD_LAMBDA_LEN-1:0] shadow_shift;
  sym_t           [       PAR_MAX-1:0] partner_shift;

  // Load modified syndromes and the unit locator
  // The first iteration runs in the load cycle on the loaded values, so a word holds the BM for
  // n - k cycles and words with n - k = rows follow each other without a gap. In that cycle the
  // syndrome shift of brc_hdd_syn and the step multipliers are in series.
  always_comb begin
    word_now       = word_q;
    erasure_now    = erasure_q;
    lambda_now     = lambda_q;
    shadow_now     = shadow_q;
    product_now    = product_q;
    partner_now    = partner_q;
    pick_now       = pick_q;
    gamma_now      = gamma_q;
    delta_now      = delta_q;
    key_now        = key_q;
    degree_now     = degree_q;
    erased_now     = erased_q;
    iter_now       = iter_q;
    erase_step_now = erase_step_q;
    if (start_i) begin
      word_now      = word_i;
      erasure_now   = erasure_i;
      lambda_now    = '0;
      shadow_now    = '0;
      lambda_now[0] = sym_t'(1);
      shadow_now[0] = sym_t'(1);
      for (int i = 0; i < PAR_MAX; i++) begin
        product_now[i] = (i < int'(word_i.geom.parity)) ? syn_tilde_i[i] : '0;
      end
      partner_now    = product_now;
      pick_now       = PAR_MAX'(1);
      gamma_now      = sym_t'(1);
      delta_now      = syn_tilde_i[0];
      key_now        = '0;
      degree_now     = '0;
      erased_now     = '0;
      iter_now       = '0;
      erase_step_now = (word_i.rho != '0);
    end
  end

  assign run = start_i || busy_q;

  // Step operands: an erasure step multiplies by (1 + X x)
  // The product array holds Lambda(x)*S(x) mod x^(n-k) and the partner array B(x)*S(x). Both take
  // the same step as the locator, so the next discrepancy is a single coefficient of the product
  // and no multiply-accumulate over the locator is needed. At the end the product is Omega(x).
  // The key counts r + rho - 2L, so a length change needs a nonzero discrepancy and key >= 0.
  assign scale = erase_step_now ? sym_t'(1) : gamma_now;
  assign step = erase_step_now ? erasure_now[0] : delta_now;
  assign update = !erase_step_now && (delta_now != '0) && !key_now[KEY_W-1];
  assign last = (iter_now == HDD_ITER_W'(word_now.geom.parity - 1'b1));

  // Select the terms of the next discrepancy
  always_comb begin
    product_next = '0;
    partner_pick = '0;
    for (int i = 0; i < PAR_MAX; i++) begin
      if (pick_now[i]) begin
        partner_pick = partner_now[i];
        if (i + 1 < PAR_MAX) begin
          product_next = product_now[i+1];
        end
      end
    end
  end

  assign iter_next = {1'b0, iter_now} + 1'b1;

  // Multiply the shadow polynomials by x
  assign shadow_shift = {shadow_now[HDD_LAMBDA_LEN-2:0], sym_t'(0)};
  assign partner_shift = {partner_now[PAR_MAX-2:0], sym_t'(0)};

  always_comb begin
    busy_d       = busy_q;
    done_d       = 1'b0;
    word_d       = word_now;
    syn_d        = syn_q;
    erasure_d    = erasure_now;
    lambda_d     = lambda_now;
    shadow_d     = shadow_now;
    product_d    = product_now;
    partner_d    = partner_now;
    pick_d       = pick_now;
    gamma_d      = gamma_now;
    delta_d      = delta_now;
    key_d        = key_now;
    degree_d     = degree_now;
    erased_d     = erased_now;
    iter_d       = iter_now;
    erase_step_d = erase_step_now;

    if (start_i) begin
      busy_d = 1'b1;
      syn_d  = syn_tilde_i;
    end

    if (run) begin
      // Update locator, its shadow and both syndrome products
      for (int i = 0; i < HDD_LAMBDA_LEN; i++) begin
        lambda_d[i] = gf_mul(scale, lambda_now[i]) ^ gf_mul(step, shadow_shift[i]);
        if (erase_step_now) begin
          shadow_d[i] = lambda_d[i];
        end else if (update) begin
          shadow_d[i] = lambda_now[i];
        end else begin
          shadow_d[i] = shadow_shift[i];
        end
      end
      for (int i = 0; i < PAR_MAX; i++) begin
        product_d[i] = gf_mul(scale, product_now[i]) ^ gf_mul(step, partner_shift[i]);
        if (erase_step_now) begin
          partner_d[i] = product_d[i];
        end else if (update) begin
          partner_d[i] = product_now[i];
        end else begin
          partner_d[i] = partner_shift[i];
        end
      end

      // Next discrepancy, computed beside the array
      delta_d = gf_mul(scale, product_next) ^ gf_mul(step, partner_pick);

      // Length bookkeeping
      if (erase_step_now) begin
        erasure_d = {sym_t'(0), erasure_now[PAR_MAX-1:1]};
        erased_d  = erased_now + 1'b1;
        degree_d  = degree_now + 1'b1;
      end else if (update) begin
        gamma_d  = delta_now;
        key_d    = -key_now - 1'b1;
        degree_d = HDD_DEG_W'(iter_next) + erased_now - degree_now;
      end else begin
        key_d = key_now + 1'b1;
      end

      pick_d       = pick_now << 1;
      iter_d       = HDD_ITER_W'(iter_next);
      erase_step_d = ({{(ERASCNT_W - HDD_ITER_W - 1) {1'b0}}, iter_next} < word_now.rho);
      if (last) begin
        busy_d = 1'b0;
        done_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      done_q       <= 1'b0;
      word_q       <= '0;
      syn_q        <= '0;
      erasure_q    <= '0;
      lambda_q     <= '0;
      shadow_q     <= '0;
      product_q    <= '0;
      partner_q    <= '0;
      pick_q       <= '0;
      gamma_q      <= '0;
      delta_q      <= '0;
      key_q        <= '0;
      degree_q     <= '0;
      erased_q     <= '0;
      iter_q       <= '0;
      erase_step_q <= 1'b0;
    end else begin
      busy_q       <= busy_d;
      done_q       <= done_d;
      word_q       <= word_d;
      syn_q        <= syn_d;
      erasure_q    <= erasure_d;
      lambda_q     <= lambda_d;
      shadow_q     <= shadow_d;
      product_q    <= product_d;
      partner_q    <= partner_d;
      pick_q       <= pick_d;
      gamma_q      <= gamma_d;
      delta_q      <= delta_d;
      key_q        <= key_d;
      degree_q     <= degree_d;
      erased_q     <= erased_d;
      iter_q       <= iter_d;
      erase_step_q <= erase_step_d;
    end
  end

  // Evaluator is the product below x^(n-k)
  always_comb begin
    for (int i = 0; i < PAR_MAX; i++) begin
      omega_o[i] = (i < int'(word_q.geom.parity)) ? product_q[i] : '0;
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign word_o      = word_q;
  assign lambda_o    = lambda_q;
  assign syn_tilde_o = syn_q;
  assign degree_o    = degree_q;

  // One word at a time
  `BRC_ASSERT(a_start_idle, start_i |-> !busy_q, clk_i, rst_ni)
  `BRC_ASSERT(
      a_parity_legal,
      start_i |-> (word_i.geom.parity >= PAR_W'(2)) && (word_i.geom.parity <= PAR_W'(PAR_MAX)),
      clk_i, rst_ni)
  `BRC_ASSERT(a_degree_bound, busy_q |-> degree_q <= HDD_DEG_W'(iter_q), clk_i, rst_ni)
  `BRC_ASSERT(a_gamma_nonzero, busy_q |-> gamma_q != '0, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)

endmodule : brc_hdd_bm
