// Hard decoder word-buffer ring

`include "brc_assert.svh"

module brc_hdd_ring
  import brc_pkg::*;
  import brc_hdd_word_pkg::*;
#(
    parameter int WIDTH = RING_LLR_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Input rows
    input logic             wr_valid_i,
    input logic [WIDTH-1:0] wr_data_i,
    input logic [SEQ_W-1:0] wr_seq_i,

    // Pass-2 reads, data one cycle later
    input  logic             rd_valid_i,
    input  logic [SEQ_W-1:0] rd_seq_i,
    output logic [WIDTH-1:0] rd_data_o,

    output logic [RING_USED_W-1:0] used_o
);

  localparam logic [RING_USED_W-1:0] USED_FULL = RING_USED_W'(RING_ROWS);

  logic [RING_ADDR_W-1:0] wr_ptr_q;
  logic [RING_ADDR_W-1:0] rd_ptr_q;
  logic [RING_USED_W-1:0] used_q;
  logic [RING_USED_W-1:0] used_d;

  // Advance pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (wr_valid_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (rd_valid_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // Count live rows
  always_comb begin
    used_d = used_q;
    if (wr_valid_i && !rd_valid_i) begin
      used_d = used_q + 1'b1;
    end else if (rd_valid_i && !wr_valid_i) begin
      used_d = used_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_d;
    end
  end

  assign used_o = used_q;

  brc_ram_1r1w #(
      .DEPTH(RING_ROWS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_valid_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(wr_data_i),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_data_o)
  );

  // Occupancy checks
  `BRC_ASSERT(a_write_room, wr_valid_i |-> used_q < USED_FULL, clk_i, rst_ni)
  `BRC_ASSERT(a_read_data, rd_valid_i |-> used_q != '0, clk_i, rst_ni)
  `BRC_ASSERT(a_used_range, used_q <= USED_FULL, clk_i, rst_ni)
  `BRC_ASSERT(a_used_ptrs, (used_q == USED_FULL) || (RING_ADDR_W'(used_q) == wr_ptr_q - rd_ptr_q),
              clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_wr_valid_known, wr_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rd_valid_known, rd_valid_i, clk_i, rst_ni)

  `BRC_COVER(c_write_and_read, wr_valid_i && rd_valid_i, clk_i, rst_ni)
  `BRC_COVER(c_wrap, wr_valid_i && (wr_ptr_q == '1), clk_i, rst_ni)

`ifndef SYNTHESIS
  // Track row ownership for the checks
  logic [RING_ROWS-1:0] live_q;
  logic [    SEQ_W-1:0] owner_q[RING_ROWS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (rd_valid_i) begin
        live_q[rd_ptr_q] <= 1'b0;
      end
      if (wr_valid_i) begin
        live_q[wr_ptr_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      owner_q[wr_ptr_q] <= wr_seq_i;
    end
  end

  `BRC_ASSERT(a_no_overwrite_live, wr_valid_i |-> !live_q[wr_ptr_q], clk_i, rst_ni)
  `BRC_ASSERT(a_read_live, rd_valid_i |-> live_q[rd_ptr_q], clk_i, rst_ni)
  `BRC_ASSERT(a_read_owner, rd_valid_i |-> owner_q[rd_ptr_q] == rd_seq_i, clk_i, rst_ni)
`endif

endmodule : brc_hdd_ring
