// Single-port RAM model fakeram7_2048x39

`include "brc_macro_read.svh"

module fakeram7_2048x39 #(
    localparam int DEPTH  = 2048,
    localparam int WIDTH  = 39,
    localparam int ADDR_W = 11
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read one word, or noise
  `BRC_MACRO_READ(clk, ce_in && !we_in, mem[addr_in], rd_out)

endmodule : fakeram7_2048x39
