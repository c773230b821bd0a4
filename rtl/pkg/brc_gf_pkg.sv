// GF(2^10) arithmetic

package brc_gf_pkg;

  localparam int SYM_W = 10;
  localparam int GF_ORDER = 1023;
  localparam logic [SYM_W:0] GF_POLY = 11'b100_0000_1001;

  typedef logic [SYM_W-1:0] gf_t;

  // Multiply two field elements
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    logic [2*SYM_W-2:0] prod;
    prod = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) begin
        prod ^= (2 * SYM_W - 1)'(a) << i;
      end
    end
    for (int i = 2 * SYM_W - 2; i >= SYM_W; i--) begin
      if (prod[i]) begin
        prod ^= (2 * SYM_W - 1)'(GF_POLY) << (i - SYM_W);
      end
    end
    return prod[SYM_W-1:0];
  endfunction

  // Multiply by alpha
  function automatic gf_t gf_mul_alpha(input gf_t a);
    return {a[SYM_W-2:0], 1'b0} ^ (a[SYM_W-1] ? GF_POLY[SYM_W-1:0] : '0);
  endfunction

  // Square an element
  function automatic gf_t gf_square(input gf_t a);
    return gf_mul(a, a);
  endfunction

  // Reduce an exponent modulo 1023
  function automatic logic [SYM_W-1:0] gf_exp_mod(input logic [SYM_W:0] e);
    logic [SYM_W:0] folded;
    folded = {1'b0, e[SYM_W-1:0]} + {{(SYM_W) {1'b0}}, e[SYM_W]};
    if (folded >= (SYM_W + 1)'(GF_ORDER)) begin
      folded -= (SYM_W + 1)'(GF_ORDER);
    end
    return folded[SYM_W-1:0];
  endfunction

endpackage : brc_gf_pkg
