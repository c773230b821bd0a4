// Codeword store banks

`include "brc_assert.svh"

module brc_obuf_store
  import brc_pkg::*;
#(
    parameter int SLOTS    = 64,
    parameter int WR_PORTS = 1,
    parameter int RD_PORTS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Write ports, lowest index first
    input logic           [WR_PORTS-1:0]            wr_en_i,
    input logic           [WR_PORTS-1:0][JOB_W-1:0] wr_slot_i,
    input logic           [WR_PORTS-1:0][ROW_W-1:0] wr_row_i,
    input brc_store_row_t [WR_PORTS-1:0]            wr_data_i,

    // Read ports, data one cycle after the enable
    input  logic           [RD_PORTS-1:0]            rd_en_i,
    input  logic           [RD_PORTS-1:0][JOB_W-1:0] rd_slot_i,
    input  logic           [RD_PORTS-1:0][ROW_W-1:0] rd_row_i,
    output brc_store_row_t [RD_PORTS-1:0]            rd_data_o
);

  localparam int ROWS = 1 << ROW_W;
  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  brc_store_row_t [   SLOTS-1:0]            bank_rd_data;
  logic           [RD_PORTS-1:0][JOB_W-1:0] rd_slot_q;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic                       bank_wr_en;
    logic           [ROW_W-1:0] bank_wr_row;
    brc_store_row_t             bank_wr_data;
    logic                       bank_rd_en;
    logic           [ROW_W-1:0] bank_rd_row;

    // Pick the write port aimed at this slot
    always_comb begin
      bank_wr_en   = 1'b0;
      bank_wr_row  = '0;
      bank_wr_data = '0;
      for (int port = WR_PORTS - 1; port >= 0; port--) begin
        if (wr_en_i[port] && wr_slot_i[port] == JOB_W'(slot)) begin
          bank_wr_en   = 1'b1;
          bank_wr_row  = wr_row_i[port];
          bank_wr_data = wr_data_i[port];
        end
      end
    end

    // Pick the read port aimed at this slot
    always_comb begin
      bank_rd_en  = 1'b0;
      bank_rd_row = '0;
      for (int port = RD_PORTS - 1; port >= 0; port--) begin
        if (rd_en_i[port] && rd_slot_i[port] == JOB_W'(slot)) begin
          bank_rd_en  = 1'b1;
          bank_rd_row = rd_row_i[port];
        end
      end
    end

    brc_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH(STORE_ROW_W)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (bank_wr_en),
        .wr_addr_i(bank_wr_row),
        .wr_data_i(bank_wr_data),
        .rd_en_i  (bank_rd_en),
        .rd_addr_i(bank_rd_row),
        .rd_data_o(bank_rd_data[slot])
    );
  end

  // Route read data by slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_slot_q <= '0;
    end else begin
      for (int port = 0; port < RD_PORTS; port++) begin
        if (rd_en_i[port]) begin
          rd_slot_q[port] <= rd_slot_i[port];
        end
      end
    end
  end

  for (genvar port = 0; port < RD_PORTS; port++) begin : g_rd_port
    assign rd_data_o[port] = bank_rd_data[SLOT_W'(rd_slot_q[port])];
  end

  // Check port slots
  for (genvar port = 0; port < WR_PORTS; port++) begin : g_wr_check
    `BRC_ASSERT(a_wr_slot_range, wr_en_i[port] |-> int'(wr_slot_i[port]) < SLOTS, clk_i, rst_ni)
    for (genvar other = port + 1; other < WR_PORTS; other++) begin : g_other
      `BRC_ASSERT(a_wr_slot_shared,
                  !(wr_en_i[port] && wr_en_i[other] && wr_slot_i[port] == wr_slot_i[other]), clk_i,
                  rst_ni)
    end
  end

  for (genvar port = 0; port < RD_PORTS; port++) begin : g_rd_check
    `BRC_ASSERT(a_rd_slot_range, rd_en_i[port] |-> int'(rd_slot_i[port]) < SLOTS, clk_i, rst_ni)
    for (genvar other = port + 1; other < RD_PORTS; other++) begin : g_other
      `BRC_ASSERT(a_rd_slot_shared,
                  !(rd_en_i[port] && rd_en_i[other] && rd_slot_i[port] == rd_slot_i[other]), clk_i,
                  rst_ni)
    end
  end

endmodule : brc_obuf_store
