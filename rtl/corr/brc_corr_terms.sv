// Term feeder of an erasure-decoder core

`include "brc_assert.svh"

module brc_corr_terms
  import brc_pkg::*;
#(
    parameter  bit WITH_RBAR = 1'b0,
    parameter  int CORR_MAX  = PAR_MAX / 2,
    parameter  int BANK      = 16,
    localparam int CORR_W    = $clog2(CORR_MAX + 1),
    localparam int BANK_W    = $clog2(BANK)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic              stop_i,
    input  logic [CORR_W-1:0] corr_count_i,
    input  logic              corr_final_i,
    input  logic [ PAR_W-1:0] rbar_avail_i,
    input  logic [ PAR_W-1:0] parity_i,
    input  logic              ready_i,
    output logic              valid_o,
    output logic              pad_o,
    output logic              rbar_o,
    output logic [ PAR_W-1:0] index_o,
    output logic              done_o
);

  typedef enum logic [1:0] {
    PHASE_CORR = 2'd0,
    PHASE_PAD  = 2'd1,
    PHASE_RBAR = 2'd2
  } phase_e;

  logic                active_q;
  phase_e              phase_q;
  logic   [ PAR_W-1:0] index_q;
  logic   [BANK_W-1:0] pad_count;
  logic                corr_end;
  logic                pad_end;

  // Whole banks of terms fold as soon as they fill, so pad the corrections with zero terms until
  // the last unreliable entry closes a bank
  assign pad_count = BANK_W'(-(BANK_W'(corr_count_i) + BANK_W'(parity_i)));

  assign corr_end  = corr_final_i && (CORR_W'(index_q) == corr_count_i);
  assign pad_end   = index_q == PAR_W'(pad_count);

  // Chase the corrections as they are appended, then the unreliable entries as they are solved
  always_comb begin
    valid_o = 1'b0;
    if (active_q) begin
      unique case (phase_q)
        PHASE_CORR: valid_o = CORR_W'(index_q) < corr_count_i;
        PHASE_PAD:  valid_o = !pad_end;
        default:    valid_o = index_q < rbar_avail_i;
      endcase
    end
  end

  assign done_o = active_q && (WITH_RBAR ? (phase_q == PHASE_RBAR && index_q == parity_i) :
                                           corr_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= PHASE_CORR;
      index_q  <= '0;
    end else if (stop_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      phase_q  <= PHASE_CORR;
      index_q  <= '0;
    end else if (valid_o && ready_i) begin
      index_q <= index_q + 1'b1;
    end else if (WITH_RBAR && active_q && phase_q == PHASE_CORR && corr_end) begin
      phase_q <= PHASE_PAD;
      index_q <= '0;
    end else if (active_q && phase_q == PHASE_PAD && pad_end) begin
      phase_q <= PHASE_RBAR;
      index_q <= '0;
    end
  end

  assign pad_o   = phase_q == PHASE_PAD;
  assign rbar_o  = phase_q == PHASE_RBAR;
  assign index_o = index_q;

  `BRC_ASSERT(a_hold, valid_o && !ready_i && !stop_i |=> valid_o, clk_i, rst_ni)
  `BRC_ASSERT(a_rbar_avail, active_q && rbar_o |-> rbar_avail_i <= parity_i, clk_i, rst_ni)
  `BRC_ASSERT(a_start_idle, start_i |-> !active_q || stop_i, clk_i, rst_ni)
  `BRC_ASSERT(a_phase_kind, active_q && !WITH_RBAR |-> phase_q == PHASE_CORR, clk_i, rst_ni)

endmodule : brc_corr_terms
