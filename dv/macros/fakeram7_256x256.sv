// Single-port RAM model fakeram7_256x256

module fakeram7_256x256 #(
    localparam int DEPTH  = 256,
    localparam int WIDTH  = 256,
    localparam int ADDR_W = 8
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  localparam int NOISE_WORDS = (WIDTH + 63) / 64;

  logic [WIDTH-1:0] mem[DEPTH];
  logic [63:0] noise;

  // Start the noise generator from a fixed seed, the same in every simulator
  initial noise = 64'h9e37_79b9_7f4a_7c15;

  // Step the noise generator (xorshift64)
  always @(posedge clk) begin
    noise <= next_noise(noise);
  end

  function automatic logic [63:0] next_noise(logic [63:0] state);
    logic [63:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 7);
    return value ^ (value << 17);
  endfunction

  // Write one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // Read one word. The platform's models leave rd_out unknown after any edge
  // without a read, a write included, and noise stands in for that here.
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= WIDTH'({NOISE_WORDS{noise}});
    end
  end

endmodule : fakeram7_256x256
