// Encoder remainder step

module brc_enc_step
  import brc_pkg::*;
  import brc_gf_pkg::*;
(
    input  gf_t  [PAR_MAX-1:0] remainder_i,
    input  gf_t  [PAR_MAX-1:0] generator_i,
    input  gf_t  [        2:0] lookahead_i,
    input  gf_t  [  LANES-1:0] message_i,
    input  logic [        2:0] count_i,
    output gf_t  [PAR_MAX-1:0] remainder_o
);

  gf_t [LANES-1:0]              top;
  gf_t [LANES-1:0]              feed;
  gf_t [LANES-1:0][PAR_MAX-1:0] product;

  // Form the feedback of the four steps at once
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      top[i] = message_i[i] ^ remainder_i[PAR_MAX-1-i];
    end
    feed[0] = top[0];
    feed[1] = top[1] ^ gf_mul(lookahead_i[0], top[0]);
    feed[2] = top[2] ^ gf_mul(lookahead_i[0], top[1]) ^ gf_mul(lookahead_i[1], top[0]);
    feed[3] = top[3] ^ gf_mul(lookahead_i[0], top[2]) ^ gf_mul(lookahead_i[1], top[1]) ^
        gf_mul(lookahead_i[2], top[0]);
  end

  // Multiply every feedback by the generator
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < PAR_MAX; j++) begin
        product[i][j] = gf_mul(feed[i], generator_i[j]);
      end
    end
  end

  // Shift by the symbols taken and add the products
  always_comb begin
    for (int j = 0; j < PAR_MAX; j++) begin
      remainder_o[j] = '0;
      for (int count = 1; count <= LANES; count++) begin
        if (int'(count_i) == count) begin
          if (j >= count) begin
            remainder_o[j] = remainder_i[j-count];
          end
          for (int i = 0; i < count; i++) begin
            if (j >= count - 1 - i) begin
              remainder_o[j] = remainder_o[j] ^ product[i][j-(count-1-i)];
            end
          end
        end
      end
    end
  end

endmodule : brc_enc_step
