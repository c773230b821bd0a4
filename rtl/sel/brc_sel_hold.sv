// Selector record writer

`include "brc_assert.svh"

module brc_sel_hold
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_sel_pkg::*;
#(
    parameter int PHYS_W = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         load_i,
    input  brc_unrel_t   [  PAR_MAX-1:0] load_unrel_i,
    input  sym_t         [  PAR_MAX-1:0] load_syn_i,
    input  logic         [   PHYS_W-1:0] load_phys_i,
    input  logic         [    PAR_W-1:0] load_limit_i,
    input  logic                         decided_i,
    input  logic                         drop_i,
    input  logic         [    PAR_W-1:0] parity_i,
    output logic                         busy_o,
    output logic                         free_o,
    output logic                         done_o,
    output logic         [SEL_BANKS-1:0] wr_valid_o,
    output logic         [   PHYS_W-1:0] wr_phys_o,
    output logic         [REC_ROW_W-1:0] wr_row_o,
    output brc_rec_row_t [SEL_BANKS-1:0] wr_data_o
);

  localparam int COUNT_W = REC_ROW_W + 1;

  brc_unrel_t [  PAR_MAX-1:0] unrel_q;
  brc_unrel_t [  PAR_MAX-1:0] unrel_d;
  sym_t       [  PAR_MAX-1:0] syn_q;
  sym_t       [  PAR_MAX-1:0] syn_d;
  logic                       busy_q;
  logic                       busy_d;
  logic       [   PHYS_W-1:0] phys_q;
  logic       [   PHYS_W-1:0] phys_d;
  logic       [    PAR_W-1:0] limit_q;
  logic       [    PAR_W-1:0] limit_d;
  logic       [REC_ROW_W-1:0] row_q;
  logic       [REC_ROW_W-1:0] row_d;
  logic       [  COUNT_W-1:0] limit;
  logic       [  COUNT_W-1:0] next_row;
  logic       [SEL_BANKS-1:0] write;
  logic                       finish;

  // Rows to write: the job's n - k once decided, else the bound that the word length gives
  assign limit    = COUNT_W'(decided_i ? parity_i : limit_q);
  assign next_row = COUNT_W'(row_q) + COUNT_W'(SEL_BANKS);
  assign finish   = busy_q && (drop_i || (next_row >= limit));

  always_comb begin
    for (int b = 0; b < SEL_BANKS; b++) begin
      write[b] = busy_q && !drop_i && (COUNT_W'(row_q) + COUNT_W'(b) < limit);
    end
  end

  // Shift four rows out a cycle, or load the next record
  always_comb begin
    unrel_d = unrel_q;
    syn_d   = syn_q;
    busy_d  = busy_q && !finish;
    phys_d  = phys_q;
    limit_d = limit_q;
    row_d   = row_q;
    if (busy_q) begin
      for (int i = 0; i + SEL_BANKS < PAR_MAX; i++) begin
        unrel_d[i] = unrel_q[i+SEL_BANKS];
        syn_d[i]   = syn_q[i+SEL_BANKS];
      end
      row_d = REC_ROW_W'(next_row);
    end
    if (load_i) begin
      unrel_d = load_unrel_i;
      syn_d   = load_syn_i;
      busy_d  = 1'b1;
      phys_d  = load_phys_i;
      limit_d = load_limit_i;
      row_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      phys_q  <= '0;
      limit_q <= '0;
      row_q   <= '0;
    end else begin
      busy_q  <= busy_d;
      phys_q  <= phys_d;
      limit_q <= limit_d;
      row_q   <= row_d;
    end
  end

  always_ff @(posedge clk_i) begin
    unrel_q <= unrel_d;
    syn_q   <= syn_d;
  end

  assign busy_o    = busy_q;
  assign free_o    = !busy_q || finish;
  assign done_o    = finish;
  assign wr_valid_o = write;
  assign wr_phys_o = phys_q;
  assign wr_row_o  = row_q;

  always_comb begin
    for (int b = 0; b < SEL_BANKS; b++) begin
      wr_data_o[b].unrel    = unrel_q[b];
      wr_data_o[b].syndrome = syn_q[b];
    end
  end

  `BRC_ASSERT(a_load_free, !load_i || !busy_q || finish, clk_i, rst_ni)
  `BRC_ASSERT(a_load_limit, !load_i || ((load_limit_i != '0) && (int'(load_limit_i) <= PAR_MAX)),
              clk_i, rst_ni)
  `BRC_ASSERT(a_parity_range, !(busy_q && decided_i) || (int'(parity_i) <= PAR_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_row_aligned, row_q[SEL_BANK_W-1:0] == '0, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_write_known, write, clk_i, rst_ni)

endmodule : brc_sel_hold
