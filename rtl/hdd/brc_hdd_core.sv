// Hard decoder algebraic core

`include "brc_assert.svh"

module brc_hdd_core
  import brc_pkg::*;
  import brc_hdd_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Only rows and parity of the geometry decide the start
    /* verilator lint_off UNUSEDSIGNAL */
    input  brc_geom_t                          start_geom_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               start_ready_o,
    input  logic                               in_valid_i,
    input  logic                               in_sop_i,
    input  logic                               in_eop_i,
    input  sym_t         [          LANES-1:0] in_hard_i,
    input  logic         [          LANES-1:0] in_erased_i,
    input  brc_geom_t                          in_geom_i,
    input  brc_job_tag_t                       in_job_i,
    output logic                               ep_valid_o,
    output brc_job_tag_t                       ep_job_o,
    output logic         [          ROW_W-1:0] ep_row_o,
    output sym_t         [HDD_CHIEN_LANES-1:0] ep_sym_o,
    output logic                               verdict_valid_o,
    output brc_job_tag_t                       verdict_job_o,
    output logic                               verdict_ok_o,
    output logic                               verdict_erasures_o,
    output logic         [       ERRCNT_W-1:0] verdict_err_count_o,
    output logic         [      ERASCNT_W-1:0] verdict_rho_o,
    output logic         [       MARGIN_W-1:0] verdict_margin_o,
    output logic                               verdict_unchecked_o
);

  localparam int WAIT_SPAN_W = HDD_WAIT_W + 2;
  localparam int LENGTH_SUM_W = N_W + 1;
  localparam int LANE_SHIFT = $clog2(LANES);

  hdd_core_word_t                      syn_word;
  sym_t           [       PAR_MAX-1:0] syn_tilde;
  sym_t           [       PAR_MAX-1:0] syn_erasure;
  logic                                syn_busy;
  logic                                syn_done;
  hdd_core_word_t                      bm_word;
  sym_t           [HDD_LAMBDA_LEN-1:0] bm_lambda;
  sym_t           [       PAR_MAX-1:0] bm_omega;
  sym_t           [       PAR_MAX-1:0] bm_syn_tilde;
  logic           [     HDD_DEG_W-1:0] bm_degree;
  logic                                bm_busy;
  logic                                bm_done;
  logic                                chien_busy;

  logic                                ready_q;
  brc_geom_t                           geom_q;
  brc_geom_t                           eop_geom;
  logic           [    HDD_WAIT_W-1:0] bm_wait_q;
  logic           [    HDD_WAIT_W-1:0] bm_wait_d;
  logic           [    HDD_WAIT_W-1:0] chien_wait_q;
  logic           [    HDD_WAIT_W-1:0] chien_wait_d;
  logic                                in_fits;

  // Syndromes and erasure list
  brc_hdd_syn u_syn (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_sop_i   (in_sop_i),
      .in_eop_i   (in_eop_i),
      .in_hard_i  (in_hard_i),
      .in_erased_i(in_erased_i),
      .in_geom_i  (in_geom_i),
      .in_job_i   (in_job_i),
      .busy_o     (syn_busy),
      .done_o     (syn_done),
      .word_o     (syn_word),
      .syn_tilde_o(syn_tilde),
      .erasure_o  (syn_erasure)
  );

  // Locator and evaluator
  brc_hdd_bm u_bm (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (syn_done),
      .word_i     (syn_word),
      .syn_tilde_i(syn_tilde),
      .erasure_i  (syn_erasure),
      .busy_o     (bm_busy),
      .done_o     (bm_done),
      .word_o     (bm_word),
      .lambda_o   (bm_lambda),
      .omega_o    (bm_omega),
      .syn_tilde_o(bm_syn_tilde),
      .degree_o   (bm_degree)
  );

  // Chien search, Forney and verdict
  brc_hdd_chien u_chien (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (bm_done),
      .word_i             (bm_word),
      .lambda_i           (bm_lambda),
      .omega_i            (bm_omega),
      .syn_tilde_i        (bm_syn_tilde),
      .degree_i           (bm_degree),
      .busy_o             (chien_busy),
      .ep_valid_o         (ep_valid_o),
      .ep_job_o           (ep_job_o),
      .ep_row_o           (ep_row_o),
      .ep_sym_o           (ep_sym_o),
      .verdict_valid_o    (verdict_valid_o),
      .verdict_job_o      (verdict_job_o),
      .verdict_ok_o       (verdict_ok_o),
      .verdict_erasures_o (verdict_erasures_o),
      .verdict_err_count_o(verdict_err_count_o),
      .verdict_rho_o      (verdict_rho_o),
      .verdict_margin_o   (verdict_margin_o),
      .verdict_unchecked_o(verdict_unchecked_o)
  );

  // Start rule: the new word's BM loads in the cycle after its eop, once the BM of the word
  // before it is free, and its Chien search loads no earlier than the last cycle of that word's
  // Chien slot.
  function automatic logic fits(input logic [ROWCNT_W-1:0] rows, input logic [PAR_W-1:0] parity,
                                input logic [HDD_WAIT_W-1:0] bm_wait,
                                input logic [HDD_WAIT_W-1:0] chien_wait);
    logic [WAIT_SPAN_W-1:0] rows_span;
    logic [WAIT_SPAN_W-1:0] chien_span;
    rows_span  = WAIT_SPAN_W'(rows);
    chien_span = rows_span - 1'b1 + WAIT_SPAN_W'(parity);
    return (rows_span >= WAIT_SPAN_W'(bm_wait)) && (chien_span >= WAIT_SPAN_W'(chien_wait));
  endfunction

  assign start_ready_o = ready_q && !syn_busy && fits(
      start_geom_i.rows, start_geom_i.parity, bm_wait_q, chien_wait_q
  );
  assign in_fits = ready_q && !syn_busy && fits(
      in_geom_i.rows, in_geom_i.parity, bm_wait_q, chien_wait_q
  );

  // Count down the stage waits from the eop row
  assign eop_geom = in_sop_i ? in_geom_i : geom_q;

  always_comb begin
    bm_wait_d    = (bm_wait_q != '0) ? bm_wait_q - 1'b1 : '0;
    chien_wait_d = (chien_wait_q != '0) ? chien_wait_q - 1'b1 : '0;
    if (in_valid_i && in_eop_i) begin
      bm_wait_d    = HDD_WAIT_W'(hdd_bm_cycles(eop_geom));
      chien_wait_d = HDD_WAIT_W'(hdd_bm_cycles(eop_geom) + hdd_chien_slot(eop_geom) - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      geom_q       <= '0;
      bm_wait_q    <= '0;
      chien_wait_q <= '0;
    end else begin
      ready_q      <= 1'b1;
      bm_wait_q    <= bm_wait_d;
      chien_wait_q <= chien_wait_d;
      if (in_valid_i && in_sop_i) begin
        geom_q <= in_geom_i;
      end
    end
  end

  // Stage overlap and start rule
  `BRC_ASSERT(a_sop_ready, in_valid_i && in_sop_i |-> in_fits, clk_i, rst_ni)
  `BRC_ASSERT(a_bm_free, syn_done |-> !bm_busy, clk_i, rst_ni)
  `BRC_ASSERT(a_chien_free, bm_done |-> !chien_busy, clk_i, rst_ni)
  `BRC_ASSERT(
      a_geom_rows,
      in_valid_i && in_sop_i |-> in_geom_i.rows == ROWCNT_W'((LENGTH_SUM_W'(in_geom_i.n) + LENGTH_SUM_W'(LANES - 1)) >> LANE_SHIFT),
      clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ready_known, start_ready_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ep_valid_known, ep_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_verdict_valid_known, verdict_valid_o, clk_i, rst_ni)
  `BRC_COVER(c_back_to_back, syn_done && in_valid_i && in_sop_i, clk_i, rst_ni)

endmodule : brc_hdd_core
