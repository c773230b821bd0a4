// Completion record FIFO

`include "brc_assert.svh"

module brc_csr_records
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter  int DEPTH   = 16,
    parameter  int DROP_W  = 16,
    parameter  int WORDS   = 3,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PAD_W   = WORDS * APB_DATA_W
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      record_valid_i,
    input  brc_record_t               record_i,
    input  logic                      pop_i,
    output logic                      empty_o,
    output logic                      drop_o,
    output logic        [COUNT_W-1:0] count_o,
    output logic        [ DROP_W-1:0] drop_count_o,
    output logic        [  PAD_W-1:0] words_o
);

  logic                     push;
  logic                     pop;
  logic                     full;
  logic                     empty;
  brc_record_t              head;
  logic        [DROP_W-1:0] drop_count_q;

  // Drop a record that meets a full FIFO, and pop only when one is held
  assign drop_o = record_valid_i && full;
  assign push   = record_valid_i && !full;
  assign pop    = pop_i && !empty;

  brc_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (record_i),
      .full_o (full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(empty),
      .count_o(count_o)
  );

  assign words_o = empty ? '0 : PAD_W'(head);
  assign empty_o = empty;

  // Count drops, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else if (drop_o && (drop_count_q != '1)) begin
      drop_count_q <= drop_count_q + 1'b1;
    end
  end

  assign drop_count_o = drop_count_q;

  if (RECORD_W > PAD_W) begin : g_bad_record
    $error("The completion record does not fit in REC_DATA0 to REC_DATA2");
  end

  `BRC_ASSERT(a_rec_no_push_full, full |-> !push, clk_i, rst_ni)
  `BRC_ASSERT(a_rec_count_range, count_o <= COUNT_W'(DEPTH), clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_record_valid_known, record_valid_i, clk_i, rst_ni)
  `BRC_COVER(c_rec_margin, push && record_i.margin != '0, clk_i, rst_ni)
  `BRC_COVER(c_rec_drop, drop_o, clk_i, rst_ni)
  `BRC_COVER(c_rec_push_pop, push && pop, clk_i, rst_ni)

endmodule : brc_csr_records
