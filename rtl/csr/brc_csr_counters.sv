// Outcome counters

`include "brc_assert.svh"

module brc_csr_counters
  import brc_pkg::*;
  import brc_csr_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  brc_final_evt_t                     final_evt_i,
    input  logic                               combine_mismatch_i,
    input  logic                               sample_i,
    input  logic                               clear_i,
    input  logic                               access_i,
    input  logic           [COUNTER_IDX_W-1:0] index_i,
    output logic           [      COUNT_W-1:0] count_o
);

  localparam int CNT_HARD_CLEAN = 0;
  localparam int CNT_HARD_CORRECTED = 1;
  localparam int CNT_SOFT_CORRECTED = 2;
  localparam int CNT_UNC_BASE = 2;
  localparam int CNT_COMBINED = 10;
  localparam int CNT_COMBINE_MISMATCH = 11;

  logic [COUNTERS-1:0] count_inc;
  logic [COUNTERS-1:0] count_clear;
  logic [COUNTERS-1:0] clear_sel_q;
  logic [ COUNT_W-1:0] count_q     [        COUNTERS];
  logic [ COUNT_W-1:0] count_view  [2**COUNTER_IDX_W];

  // Count final outcomes
  always_comb begin
    count_inc = '0;
    if (final_evt_i.valid) begin
      case (final_evt_i.outcome)
        OUTCOME_CLEAN: count_inc[CNT_HARD_CLEAN] = 1'b1;
        OUTCOME_CORRECTED: begin
          if (final_evt_i.path.soft_dec) count_inc[CNT_SOFT_CORRECTED] = 1'b1;
          else count_inc[CNT_HARD_CORRECTED] = 1'b1;
        end
        OUTCOME_UNCORRECTABLE: begin
          if (final_evt_i.reason != REASON_NONE) begin
            count_inc[CNT_UNC_BASE+int'(final_evt_i.reason)] = 1'b1;
          end
        end
        default: ;
      endcase
      count_inc[CNT_COMBINED] = final_evt_i.path.combined;
    end
    count_inc[CNT_COMBINE_MISMATCH] = COMBINE_EN && combine_mismatch_i;
  end

  // Decode the counter to clear in the setup phase. This keeps the input delay of paddr_i off
  // the increment logic of the counters.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_sel_q <= '0;
    end else if (sample_i) begin
      clear_sel_q <= '0;
      if (clear_i) clear_sel_q[index_i] <= 1'b1;
    end
  end

  assign count_clear = access_i ? clear_sel_q : '0;

  // Restart at one when an event meets a clear
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (count_clear[i]) begin
        count_q[i] <= COUNT_W'(count_inc[i]);
      end else if (count_inc[i] && (count_q[i] != '1)) begin
        count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  // Pad counters to a power of two
  always_comb begin
    for (int i = 0; i < 2 ** COUNTER_IDX_W; i++) begin
      count_view[i] = (i < COUNTERS) ? count_q[i] : '0;
    end
  end

  assign count_o = count_view[index_i];

  `BRC_ASSERT(
      a_unc_has_reason,
      final_evt_i.valid && (final_evt_i.outcome == OUTCOME_UNCORRECTABLE) |-> final_evt_i.reason != REASON_NONE,
      clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_final_valid_known, final_evt_i.valid, clk_i, rst_ni)

endmodule : brc_csr_counters
