// Corrector unreliable set

`include "brc_assert.svh"

module brc_corr_unreliable
  import brc_pkg::*;
  import brc_soft_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job start and its chosen test vector
    input logic             load_i,
    input logic [ETA_W-1:0] eta_i,
    input logic [ TV_W-1:0] mask_i,

    // Record row read in the last cycle
    input logic                   row_valid_i,
    input logic       [PAR_W-1:0] row_index_i,
    input brc_unrel_t             row_i,

    // Positions of the set
    output pos_t [PAR_MAX-1:0] pos_o,

    // Final value of one entry from the solve core
    input logic             value_valid_i,
    input logic [PAR_W-1:0] value_index_i,
    input sym_t             value_i,

    // The value a cycle later, as a change to the hard symbol, and whether a reliable
    // position differs from the test vector
    output logic             out_valid_o,
    output logic [PAR_W-1:0] out_index_o,
    output sym_t             out_change_o,
    output logic             out_off_tv_o
);

  pos_t [   PAR_MAX-1:0] rbar_pos_q;
  sym_t [   PAR_MAX-1:0] rbar_hard_q;
  sym_t [   PAR_MAX-1:0] rbar_tv_q;
  logic [   PAR_MAX-1:0] rbar_erased_q;
  logic [     PAR_W-1:0] rank_q;
  logic [(1<<ETA_W)-1:0] mask_ext;
  logic                  flip;

  logic                  out_valid_q;
  logic [     PAR_W-1:0] out_index_q;
  sym_t                  out_value_q;
  logic                  out_erased_q;
  sym_t                  out_hard_q;
  sym_t                  out_tv_q;

  // Rank the non-erased entries and form the chosen test vector
  assign mask_ext = (1 << ETA_W)'(mask_i);
  assign flip = !row_i.erased && (rank_q < PAR_W'(eta_i)) && mask_ext[rank_q[ETA_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q <= '0;
    end else if (load_i) begin
      rank_q <= '0;
    end else if (row_valid_i && !row_i.erased) begin
      rank_q <= rank_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < PAR_MAX; m++) begin
      if (row_valid_i && row_index_i == PAR_W'(m)) begin
        rbar_pos_q[m]    <= row_i.pos;
        rbar_hard_q[m]   <= row_i.hard;
        rbar_tv_q[m]     <= flip ? row_i.second : row_i.hard;
        rbar_erased_q[m] <= row_i.erased;
      end
    end
  end

  assign pos_o = rbar_pos_q;

  // Register the final value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_index_q <= '0;
      out_value_q <= '0;
    end else begin
      out_valid_q <= value_valid_i;
      out_index_q <= value_index_i;
      out_value_q <= value_i;
    end
  end

  // Read the position's symbols with its value, because the distance count that follows is on
  // the way to the finish decision. The rows are all loaded before the first value.
  always_ff @(posedge clk_i) begin
    if (value_index_i < PAR_W'(PAR_MAX)) begin
      out_erased_q <= rbar_erased_q[value_index_i];
      out_hard_q   <= rbar_hard_q[value_index_i];
      out_tv_q     <= rbar_tv_q[value_index_i];
    end else begin
      out_erased_q <= 1'b1;
      out_hard_q   <= '0;
      out_tv_q     <= '0;
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_index_o  = out_index_q;
  assign out_change_o = out_value_q ^ out_hard_q;
  assign out_off_tv_o = !out_erased_q && (out_value_q != out_tv_q);

  // Checks
  `BRC_ASSERT(a_row_index, row_valid_i |-> row_index_i < PAR_W'(PAR_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_rows_before_values, !(row_valid_i && value_valid_i), clk_i, rst_ni)
  `BRC_ASSERT(a_out_index, out_valid_q |-> out_index_q < PAR_W'(PAR_MAX), clk_i, rst_ni)

endmodule : brc_corr_unreliable
