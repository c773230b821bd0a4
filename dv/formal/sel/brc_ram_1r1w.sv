// Two-port RAM for the proofs

// The flop body of the RAM wrapper, with its checks in the form that the proof front end reads
module brc_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [WIDTH-1:0]            rd_data_q;

  // Write word
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // Read word
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_q <= mem_q[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data_q;

  // Port checks
  always @(posedge clk_i) begin
    if (rst_ni) begin
      a_wr_addr_range : assert (!wr_en_i || (int'(wr_addr_i) < DEPTH));
      a_rd_addr_range : assert (!rd_en_i || (int'(rd_addr_i) < DEPTH));
      a_no_rd_wr_collision : assert (!(wr_en_i && rd_en_i && (wr_addr_i == rd_addr_i)));
    end
  end

endmodule : brc_ram_1r1w
