// Hard decoder error-pattern buffer

`include "brc_assert.svh"

module brc_hdd_epbuf
  import brc_pkg::*;
  import brc_hdd_word_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Error values from the core, two rows a beat
    input logic                       ep_valid_i,
    input brc_job_tag_t               ep_job_i,
    input logic         [  ROW_W-1:0] ep_row_i,
    input sym_t         [2*LANES-1:0] ep_sym_i,

    // Pass-2 reads, data one cycle later
    input  logic                     rd_valid_i,
    input  logic                     rd_bank_i,
    input  logic         [ROW_W-1:0] rd_row_i,
    input  logic                     rd_last_i,
    input  brc_job_tag_t             rd_job_i,
    output logic         [ EP_W-1:0] rd_data_o
);

  logic                 wr_bank;
  logic                 bank_q;
  logic [EP_ADDR_W-1:0] wr_addr;
  logic [EP_ADDR_W-1:0] rd_addr;

  // Start a new bank at each word's first pair
  assign wr_bank = (ep_row_i == '0) ? !bank_q : bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b1;
    end else if (ep_valid_i) begin
      bank_q <= wr_bank;
    end
  end

  assign wr_addr = {wr_bank, ep_row_i[ROW_W-1:1]};
  assign rd_addr = {rd_bank_i, rd_row_i[ROW_W-1:1]};

  brc_ram_1r1w #(
      .DEPTH(EP_BANKS * EP_PAIRS),
      .WIDTH(EP_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ep_valid_i),
      .wr_addr_i(wr_addr),
      .wr_data_i(ep_sym_i),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data_o)
  );

  // Port checks
  `BRC_ASSERT(a_ep_row_even, ep_valid_i |-> !ep_row_i[0], clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ep_valid_known, ep_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rd_valid_known, rd_valid_i, clk_i, rst_ni)

  `BRC_COVER(c_write_and_read, ep_valid_i && rd_valid_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Track pair ownership for the checks
  logic         [EP_BANKS*EP_PAIRS-1:0] live_q;
  brc_job_tag_t                         bank_job_q [EP_BANKS];
  logic         [            ROW_W-1:0] last_row_q;
  logic                                 rd_frees;

  assign rd_frees = rd_valid_i && (rd_row_i[0] || rd_last_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q     <= '0;
      last_row_q <= '0;
    end else begin
      if (rd_frees) begin
        live_q[rd_addr] <= 1'b0;
      end
      if (ep_valid_i) begin
        live_q[wr_addr] <= 1'b1;
        last_row_q      <= ep_row_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ep_valid_i && (ep_row_i == '0)) begin
      bank_job_q[wr_bank] <= ep_job_i;
    end
  end

  `BRC_ASSERT(a_ep_row_order,
              ep_valid_i && (ep_row_i != '0) |-> ep_row_i == last_row_q + ROW_W'(2), clk_i, rst_ni)
  `BRC_ASSERT(a_ep_same_job, ep_valid_i && (ep_row_i != '0) |-> ep_job_i == bank_job_q[wr_bank],
              clk_i, rst_ni)
  `BRC_ASSERT(a_no_overwrite_live, ep_valid_i |-> !live_q[wr_addr], clk_i, rst_ni)
  `BRC_ASSERT(a_read_live, rd_valid_i |-> live_q[rd_addr], clk_i, rst_ni)
  `BRC_ASSERT(a_read_owner, rd_valid_i |-> bank_job_q[rd_bank_i] == rd_job_i, clk_i, rst_ni)
  `BRC_COVER(c_bank_switch, ep_valid_i && (ep_row_i == '0) && (live_q != '0), clk_i, rst_ni)
`endif

endmodule : brc_hdd_epbuf
