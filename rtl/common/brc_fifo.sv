// Flop FIFO

`include "brc_assert.svh"

module brc_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    output logic               full_o,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] mem_q    [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_d;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;

  // Advance pointers and count
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (push_i) begin
      wr_ptr_d = (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop_i) begin
      rd_ptr_d = (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + 1'b1;
    end
    if (push_i && !pop_i) begin
      count_d = count_q + 1'b1;
    end else if (pop_i && !push_i) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Store pushed word
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign full_o  = (count_q == COUNT_FULL);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // Handshake rules
  `BRC_ASSERT(a_no_push_full, full_o |-> !push_i, clk_i, rst_ni)
  `BRC_ASSERT(a_no_pop_empty, empty_o |-> !pop_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_push_known, push_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_pop_known, pop_i, clk_i, rst_ni)

  // Occupancy invariants
  `BRC_ASSERT(a_count_range, count_q <= COUNT_FULL, clk_i, rst_ni)
  `BRC_ASSERT(
      a_count_ptrs,
      (count_q == COUNT_FULL) || (int'(count_q) == ((wr_ptr_q >= rd_ptr_q) ? int'(wr_ptr_q) - int'(rd_ptr_q) : int'(wr_ptr_q) + DEPTH - int'(rd_ptr_q))),
      clk_i, rst_ni)
  `BRC_ASSERT(a_head_stable, !empty_o && !pop_i |=> $stable(data_o), clk_i, rst_ni)

  `BRC_COVER(c_full, full_o, clk_i, rst_ni)
  `BRC_COVER(c_push_pop_full, full_o && pop_i, clk_i, rst_ni)

endmodule : brc_fifo
