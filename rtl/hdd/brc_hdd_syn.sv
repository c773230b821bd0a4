// Hard decoder syndromes and erasure list

`include "brc_assert.svh"

module brc_hdd_syn
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_hdd_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic                         in_sop_i,
    input  logic                         in_eop_i,
    input  sym_t           [  LANES-1:0] in_hard_i,
    input  logic           [  LANES-1:0] in_erased_i,
    input  brc_geom_t                    in_geom_i,
    input  brc_job_tag_t                 in_job_i,
    output logic                         busy_o,
    output logic                         done_o,
    output hdd_core_word_t               word_o,
    output sym_t           [PAR_MAX-1:0] syn_tilde_o,
    output sym_t           [PAR_MAX-1:0] erasure_o
);

  localparam int IDX_W = ERASCNT_W + 1;
  localparam logic [IDX_W-1:0] COUNT_MAX = IDX_W'({ERASCNT_W{1'b1}});

  // Constant multipliers
  localparam hdd_pow_t POW_1 = hdd_pow_table(1, 0);
  localparam hdd_pow_t POW_2 = hdd_pow_table(2, 0);
  localparam hdd_pow_t POW_3 = hdd_pow_table(3, 0);
  localparam hdd_pow_t POW_4 = hdd_pow_table(4, 0);
  localparam hdd_pow_t POW_DOWN_1 = hdd_pow_table(-1, 0);
  localparam hdd_pow_t POW_DOWN_4 = hdd_pow_table(-4, 0);

  logic                         busy_q;
  logic                         busy_d;
  logic                         done_q;
  brc_job_tag_t                 job_q;
  brc_job_tag_t                 job_d;
  brc_geom_t                    geom_q;
  brc_geom_t                    geom_d;
  sym_t         [  PAR_MAX-1:0] syn_q;
  sym_t         [  PAR_MAX-1:0] syn_d;
  sym_t         [  PAR_MAX-1:0] scale_q;
  sym_t         [  PAR_MAX-1:0] scale_d;
  sym_t         [  PAR_MAX-1:0] erasure_q;
  sym_t         [  PAR_MAX-1:0] erasure_d;
  logic         [ERASCNT_W-1:0] count_q;
  logic         [ERASCNT_W-1:0] count_d;
  sym_t                         locator_q;
  sym_t                         locator_d;

  logic         [    LANES-1:0] fill_lane;
  logic         [    LANES-1:0] erased;
  sym_t         [    LANES-1:0] lane_locator;
  logic         [    IDX_W-1:0] lane_index   [LANES];
  logic         [    IDX_W-1:0] count_sum;
  sym_t                         row_locator;

  // Mark fill lanes of the first row
  always_comb begin
    fill_lane = '0;
    for (int l = 0; l < LANES; l++) begin
      fill_lane[l] = in_sop_i && (l < int'(in_geom_i.fill));
    end
  end

  assign erased = in_erased_i & ~fill_lane;

  // Horner step over one row
  always_comb begin
    syn_d = syn_q;
    for (int j = 1; j <= PAR_MAX; j++) begin
      sym_t base;
      base = in_sop_i ? '0 : syn_q[j-1];
      if (in_valid_i) begin
        syn_d[j-1] = hdd_mul_const(base, POW_4[j]) ^ hdd_mul_const(in_hard_i[0], POW_3[j]) ^
            hdd_mul_const(in_hard_i[1], POW_2[j]) ^ hdd_mul_const(in_hard_i[2], POW_1[j]) ^
            in_hard_i[3];
      end
    end
  end

  // Track alpha^(-j*top) over the rows
  // The core counts locators from the top position of the word (alpha^-(4r+l)), so the Chien
  // search of every code starts at alpha^0. The syndromes move to that domain at the end.
  always_comb begin
    scale_d = scale_q;
    for (int j = 1; j <= PAR_MAX; j++) begin
      sym_t base;
      base = in_sop_i ? POW_1[j] : scale_q[j-1];
      if (in_valid_i) begin
        scale_d[j-1] = hdd_mul_const(base, POW_DOWN_4[j]);
      end
    end
  end

  // Locators of this row, counted from the top position
  assign row_locator = in_sop_i ? sym_t'(1) : locator_q;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_locator[l] = hdd_mul_const(row_locator, POW_DOWN_1[l]);
    end
  end

  assign locator_d = in_valid_i ? hdd_mul_const(row_locator, POW_DOWN_4[1]) : locator_q;

  // Compact erased lanes into the list
  always_comb begin
    logic [IDX_W-1:0] running;
    running = in_sop_i ? '0 : IDX_W'(count_q);
    for (int l = 0; l < LANES; l++) begin
      lane_index[l] = running;
      running = running + IDX_W'(erased[l]);
    end
    count_sum = running;
  end

  always_comb begin
    erasure_d = erasure_q;
    for (int s = 0; s < PAR_MAX; s++) begin
      for (int l = 0; l < LANES; l++) begin
        if (in_valid_i && erased[l] && (lane_index[l] == IDX_W'(s))) begin
          erasure_d[s] = lane_locator[l];
        end
      end
    end
  end

  always_comb begin
    count_d = count_q;
    if (in_valid_i) begin
      count_d = (count_sum > COUNT_MAX) ? ERASCNT_W'(COUNT_MAX) : ERASCNT_W'(count_sum);
    end
  end

  // Capture the word record at sop
  always_comb begin
    busy_d = busy_q;
    job_d  = job_q;
    geom_d = geom_q;
    if (in_valid_i && in_sop_i) begin
      job_d  = in_job_i;
      geom_d = in_geom_i;
      busy_d = 1'b1;
    end
    if (in_valid_i && in_eop_i) begin
      busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      job_q     <= '0;
      geom_q    <= '0;
      syn_q     <= '0;
      scale_q   <= '0;
      erasure_q <= '0;
      count_q   <= '0;
      locator_q <= '0;
    end else begin
      busy_q    <= busy_d;
      done_q    <= in_valid_i && in_eop_i;
      job_q     <= job_d;
      geom_q    <= geom_d;
      syn_q     <= syn_d;
      scale_q   <= scale_d;
      erasure_q <= erasure_d;
      count_q   <= count_d;
      locator_q <= locator_d;
    end
  end

  // Shift the syndromes to the top-position domain
  always_comb begin
    for (int j = 0; j < PAR_MAX; j++) begin
      syn_tilde_o[j] = gf_mul(syn_q[j], scale_q[j]);
    end
  end

  assign busy_o      = busy_q;
  assign done_o      = done_q;
  assign erasure_o   = erasure_q;
  assign word_o.job  = job_q;
  assign word_o.geom = geom_q;
  assign word_o.rho  = count_q;

  // Row framing
  `BRC_ASSERT(a_sop_idle, in_valid_i && in_sop_i |-> !busy_q, clk_i, rst_ni)
  `BRC_ASSERT(a_row_in_word, in_valid_i && !in_sop_i |-> busy_q, clk_i, rst_ni)
  `BRC_ASSERT(a_fill_zero, in_valid_i && in_sop_i |-> (in_erased_i & fill_lane) == '0, clk_i,
              rst_ni)
  `BRC_ASSERT_KNOWN(a_valid_known, in_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)

endmodule : brc_hdd_syn
