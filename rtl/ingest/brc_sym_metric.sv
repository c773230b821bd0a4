// Symbol metrics

`include "brc_assert.svh"

module brc_sym_metric
  import brc_pkg::*;
(
    input  sym_llr_t                        llr_i,
    input  logic            [LLR_MAG_W-1:0] thresh_i,
    input  logic                            force_erase_i,
    output brc_sym_metric_t                 metric_o
);

  localparam logic [LLR_MAG_W-1:0] MAG_MAX = '1;

  logic [    SYM_W-1:0]                hard;
  logic [    SYM_W-1:0][LLR_MAG_W-1:0] mag;
  logic [    SYM_W-1:0]                is_weakest;
  logic [    SYM_W-1:0]                below;
  logic [LLR_MAG_W-1:0]                reliability;
  logic [BIT_IDX_W-1:0]                weak_bit;
  logic                                seen_one;
  logic                                seen_two;

  // Take sign and magnitude per bit
  always_comb begin
    for (int b = 0; b < SYM_W; b++) begin
      hard[b] = llr_i[b][LLR_W-1];
      if (!llr_i[b][LLR_W-1]) begin
        mag[b] = llr_i[b][LLR_MAG_W-1:0];
      end else if (llr_i[b][LLR_MAG_W-1:0] == '0) begin
        // -16 has no positive twin in five bits, so it saturates to 15
        mag[b] = MAG_MAX;
      end else begin
        mag[b] = ~llr_i[b][LLR_MAG_W-1:0] + 1'b1;
      end
    end
  end

  // Mark the lowest bit of least magnitude
  always_comb begin
    for (int b = 0; b < SYM_W; b++) begin
      is_weakest[b] = 1'b1;
      for (int j = 0; j < SYM_W; j++) begin
        if (j < b && mag[b] >= mag[j]) begin
          is_weakest[b] = 1'b0;
        end
        if (j > b && mag[b] > mag[j]) begin
          is_weakest[b] = 1'b0;
        end
      end
    end
  end

  // Encode the one-hot choice
  always_comb begin
    reliability = '0;
    weak_bit    = '0;
    for (int b = 0; b < SYM_W; b++) begin
      if (is_weakest[b]) begin
        reliability = reliability | mag[b];
        weak_bit    = weak_bit | BIT_IDX_W'(b);
      end
    end
  end

  // Count weak bits up to two
  always_comb begin
    seen_one = 1'b0;
    seen_two = 1'b0;
    for (int b = 0; b < SYM_W; b++) begin
      below[b] = mag[b] < thresh_i;
      seen_two = seen_two | (seen_one & below[b]);
      seen_one = seen_one | below[b];
    end
  end

  assign metric_o.hard        = hard;
  assign metric_o.reliability = reliability;
  assign metric_o.weak_bit    = weak_bit;
  assign metric_o.erased      = force_erase_i || seen_two;

`ifndef SYNTHESIS
  // Check the least-magnitude choice is one-hot
  always_comb begin
    if (!$isunknown(llr_i)) begin
      a_weakest_onehot : assert ($onehot(is_weakest));
    end
  end
`endif

endmodule : brc_sym_metric
