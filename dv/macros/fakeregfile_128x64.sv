// Register file model fakeregfile_128x64

module fakeregfile_128x64 #(
    localparam int DEPTH  = 128,
    localparam int WIDTH  = 64,
    localparam int ADDR_W = 7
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

  localparam int NOISE_WORDS = (WIDTH + 63) / 64;

  logic [WIDTH-1:0] mem[DEPTH];
  logic [63:0] noise;

  // Start the noise generator from a fixed seed, the same in every simulator
  initial noise = 64'h9e37_79b9_7f4a_7c15;

  // Step the noise generator (xorshift64)
  always @(posedge rclk) begin
    noise <= next_noise(noise);
  end

  function automatic logic [63:0] next_noise(logic [63:0] state);
    logic [63:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 7);
    return value ^ (value << 17);
  endfunction

  // Write masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one word. The platform's models leave rdata_out unknown after any
  // edge without a read, and noise stands in for that here.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= WIDTH'({NOISE_WORDS{noise}});
    end
  end

endmodule : fakeregfile_128x64
