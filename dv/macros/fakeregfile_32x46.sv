// Register file model fakeregfile_32x46

`include "brc_macro_read.svh"

module fakeregfile_32x46 #(
    localparam int DEPTH  = 32,
    localparam int WIDTH  = 46,
    localparam int ADDR_W = 5
) (
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one word, or noise
  `BRC_MACRO_READ(rclk, ren_in, mem[raddr_in], rdata_out)

endmodule : fakeregfile_32x46
