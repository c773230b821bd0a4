// Selector syndromes of the hard word

`include "brc_assert.svh"

module brc_sel_syn
  import brc_pkg::*;
  import brc_hdd_pkg::*;
#(
    parameter int SYNDROMES = PAR_MAX
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 in_valid_i,
    input  logic                 in_sop_i,
    input  sym_t [    LANES-1:0] in_hard_i,
    output sym_t [SYNDROMES-1:0] syn_o
);

  // Constant multipliers
  localparam hdd_pow_t POW_1 = hdd_pow_table(1, 0);
  localparam hdd_pow_t POW_2 = hdd_pow_table(2, 0);
  localparam hdd_pow_t POW_3 = hdd_pow_table(3, 0);
  localparam hdd_pow_t POW_4 = hdd_pow_table(4, 0);

  sym_t [SYNDROMES-1:0] syn_q;
  sym_t [SYNDROMES-1:0] syn_d;

  // Fold one row into S_j, lane 0 being the highest power
  always_comb begin
    syn_d = syn_q;
    for (int j = 1; j <= SYNDROMES; j++) begin
      sym_t base;
      base = in_sop_i ? '0 : syn_q[j-1];
      if (in_valid_i) begin
        syn_d[j-1] = hdd_mul_const(base, POW_4[j]) ^ hdd_mul_const(in_hard_i[0], POW_3[j]) ^
            hdd_mul_const(in_hard_i[1], POW_2[j]) ^ hdd_mul_const(in_hard_i[2], POW_1[j]) ^
            in_hard_i[3];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_q <= '0;
    end else begin
      syn_q <= syn_d;
    end
  end

  assign syn_o = syn_q;

`ifndef FORMAL
  `BRC_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)
  `BRC_ASSERT(a_hard_known, !in_valid_i || !$isunknown(in_hard_i), clk_i, rst_ni)
`endif

endmodule : brc_sel_syn
