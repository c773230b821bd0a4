// Unreliable-set polynomial builder

`include "brc_assert.svh"

module brc_corr_vpoly
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_gf_pkg::*;
  import brc_gf_rom_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             factor_valid_i,
    input  pos_t             factor_pos_i,
    output logic             busy_o,
    output sym_t [PAR_MAX:0] coef_o
);

  logic             root_valid_q;
  sym_t             root_q;
  sym_t [PAR_MAX:0] coef_q;
  sym_t [PAR_MAX:0] coef_d;

  // Look up alpha^pos a cycle ahead of the product
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q <= 1'b0;
      root_q       <= '0;
    end else begin
      root_valid_q <= factor_valid_i && !clear_i;
      if (factor_valid_i) begin
        root_q <= gf_antilog(sym_t'(factor_pos_i));
      end
    end
  end

  // Multiply by (x + alpha^pos)
  always_comb begin
    coef_d = coef_q;
    if (clear_i) begin
      coef_d    = '0;
      coef_d[0] = sym_t'(1);
    end else if (root_valid_q) begin
      coef_d[0] = gf_mul(coef_q[0], root_q);
      for (int i = 1; i < PAR_MAX; i++) begin
        coef_d[i] = coef_q[i-1] ^ gf_mul(coef_q[i], root_q);
      end
      // The top coefficient stays zero until the last of at most PAR_MAX factors
      coef_d[PAR_MAX] = coef_q[PAR_MAX-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coef_q <= '0;
    end else begin
      coef_q <= coef_d;
    end
  end

  assign busy_o = root_valid_q;
  assign coef_o = coef_q;

  `BRC_ASSERT(a_top_free, root_valid_q |-> coef_q[PAR_MAX] == '0, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_factor_known, factor_valid_i, clk_i, rst_ni)

endmodule : brc_corr_vpoly
