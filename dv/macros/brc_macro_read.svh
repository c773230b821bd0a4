// Read port of the macro models

`ifndef BRC_MACRO_READ_SVH
`define BRC_MACRO_READ_SVH

// Register word into data at each edge of clock with read set, and noise at every other edge.
// The platform's models leave the read data unknown after an edge without a read, a write
// included, and noise stands in for that. The noise is xorshift64 from one fixed seed, so every
// simulator sees the same sequence. The model must declare WIDTH.
`define BRC_MACRO_READ(clock, read, word, data) \
  logic [63:0] noise; \
  initial noise = 64'h9e37_79b9_7f4a_7c15; \
  always @(posedge clock) begin \
    noise <= next_noise(noise); \
  end \
  function automatic logic [63:0] next_noise(logic [63:0] state); \
    logic [63:0] value; \
    value = state ^ (state << 13); \
    value = value ^ (value >> 7); \
    return value ^ (value << 17); \
  endfunction \
  always_ff @(posedge clock) begin \
    if (read) begin \
      data <= word; \
    end else begin \
      data <= WIDTH'({((WIDTH + 63) / 64) {noise}}); \
    end \
  end

`endif  // BRC_MACRO_READ_SVH
