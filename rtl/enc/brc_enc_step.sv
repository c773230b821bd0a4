// Encoder remainder step

module brc_enc_step
  import brc_pkg::*;
  import brc_gf_pkg::*;
(
    input  gf_t  [PAR_MAX-1:0] rem_i,
    input  gf_t  [PAR_MAX-1:0] gen_i,
    input  gf_t  [        2:0] look_i,
    input  gf_t  [  LANES-1:0] msg_i,
    input  logic [        2:0] count_i,
    output gf_t  [PAR_MAX-1:0] rem_o
);

  gf_t [LANES-1:0]              top;
  gf_t [LANES-1:0]              feed;
  gf_t [LANES-1:0][PAR_MAX-1:0] prod;

  // Form the feedback of the four steps at once
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      top[i] = msg_i[i] ^ rem_i[PAR_MAX-1-i];
    end
    feed[0] = top[0];
    feed[1] = top[1] ^ gf_mul(look_i[0], top[0]);
    feed[2] = top[2] ^ gf_mul(look_i[0], top[1]) ^ gf_mul(look_i[1], top[0]);
    feed[3] = top[3] ^ gf_mul(look_i[0], top[2]) ^ gf_mul(look_i[1], top[1]) ^
        gf_mul(look_i[2], top[0]);
  end

  // Multiply every feedback by the generator
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int j = 0; j < PAR_MAX; j++) begin
        prod[i][j] = gf_mul(feed[i], gen_i[j]);
      end
    end
  end

  // Shift by the symbols taken and add the products
  always_comb begin
    for (int j = 0; j < PAR_MAX; j++) begin
      rem_o[j] = '0;
      for (int count = 1; count <= LANES; count++) begin
        if (int'(count_i) == count) begin
          if (j >= count) begin
            rem_o[j] = rem_i[j-count];
          end
          for (int i = 0; i < count; i++) begin
            if (j >= count - 1 - i) begin
              rem_o[j] = rem_o[j] ^ prod[i][j-(count-1-i)];
            end
          end
        end
      end
    end
  end

endmodule : brc_enc_step
