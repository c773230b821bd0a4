// Change list of the corrector and its row lookup

`include "brc_assert.svh"

module brc_corr_change
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int CORR_MAX = PAR_MAX / 2,
    parameter int TERM_PORTS = 2,
    localparam int CORR_W = $clog2(CORR_MAX + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Corrections in the reliable set, appended in position order
    input  logic              corr_wr_i,
    input  pos_t              corr_pos_i,
    input  sym_t              corr_value_i,
    output logic [CORR_W-1:0] corr_count_o,
    output logic              corr_overflow_o,

    // Changes at the unreliable positions, by entry
    input logic               rbar_wr_i,
    input logic [  PAR_W-1:0] rbar_index_i,
    input sym_t               rbar_value_i,
    input pos_t [PAR_MAX-1:0] rbar_pos_i,
    input logic [  PAR_W-1:0] rbar_count_i,

    // Term reads, a correction or an unreliable entry by index
    input  logic [TERM_PORTS-1:0]            term_rbar_i,
    input  logic [TERM_PORTS-1:0][PAR_W-1:0] term_index_i,
    output pos_t [TERM_PORTS-1:0]            term_pos_o,
    output sym_t [TERM_PORTS-1:0]            term_value_o,

    // Row lookup, values one cycle after the address
    input  logic             lookup_valid_i,
    input  logic [ROW_W-1:0] lookup_addr_i,
    output sym_t [LANES-1:0] lookup_o
);

  localparam int LANE_W = $clog2(LANES);

  logic [  CORR_W-1:0] count_q;
  logic                overflow_q;
  pos_t [CORR_MAX-1:0] corr_pos_q;
  sym_t [CORR_MAX-1:0] corr_value_q;
  sym_t [ PAR_MAX-1:0] rbar_value_q;
  sym_t [   LANES-1:0] lookup_d;
  sym_t [   LANES-1:0] lookup_q;

  // Append corrections and count the ones that do not fit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      count_q    <= '0;
      overflow_q <= 1'b0;
    end else if (corr_wr_i) begin
      if (count_q == CORR_W'(CORR_MAX)) begin
        overflow_q <= 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CORR_MAX; c++) begin
      if (corr_wr_i && !clear_i && count_q == CORR_W'(c)) begin
        corr_pos_q[c]   <= corr_pos_i;
        corr_value_q[c] <= corr_value_i;
      end
    end
    for (int m = 0; m < PAR_MAX; m++) begin
      if (rbar_wr_i && rbar_index_i == PAR_W'(m)) begin
        rbar_value_q[m] <= rbar_value_i;
      end
    end
  end

  assign corr_count_o    = count_q;
  assign corr_overflow_o = overflow_q;

  // Read one term a port
  always_comb begin
    for (int port = 0; port < TERM_PORTS; port++) begin
      term_pos_o[port]   = '0;
      term_value_o[port] = '0;
      if (term_rbar_i[port]) begin
        for (int m = 0; m < PAR_MAX; m++) begin
          if (term_index_i[port] == PAR_W'(m)) begin
            term_pos_o[port]   = rbar_pos_i[m];
            term_value_o[port] = rbar_value_q[m];
          end
        end
      end else begin
        for (int c = 0; c < CORR_MAX; c++) begin
          if (term_index_i[port] == PAR_W'(c)) begin
            term_pos_o[port]   = corr_pos_q[c];
            term_value_o[port] = corr_value_q[c];
          end
        end
      end
    end
  end

  // Match every live entry against the row. Positions are distinct, so a lane has at most one
  // hit. Decode the lane of each entry and OR the hits of a lane, because a write at a variable
  // lane index builds all entries into one long chain.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lookup_d[l] = '0;
      for (int c = 0; c < CORR_MAX; c++) begin
        if (CORR_W'(c) < count_q && corr_pos_q[c][POS_W-1:LANE_W] == lookup_addr_i
            && corr_pos_q[c][LANE_W-1:0] == LANE_W'(LANES - 1 - l)) begin
          lookup_d[l] = lookup_d[l] | corr_value_q[c];
        end
      end
      for (int m = 0; m < PAR_MAX; m++) begin
        if (PAR_W'(m) < rbar_count_i && rbar_pos_i[m][POS_W-1:LANE_W] == lookup_addr_i
            && rbar_pos_i[m][LANE_W-1:0] == LANE_W'(LANES - 1 - l)) begin
          lookup_d[l] = lookup_d[l] | rbar_value_q[m];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) begin
      lookup_q <= lookup_d;
    end
  end

  assign lookup_o = lookup_q;

  `BRC_ASSERT(a_rbar_range, rbar_wr_i |-> rbar_index_i < rbar_count_i, clk_i, rst_ni)
  `BRC_ASSERT(
      a_corr_order,
      corr_wr_i && count_q != '0 && !clear_i && !overflow_q |-> corr_pos_i > corr_pos_q[count_q-1'b1],
      clk_i, rst_ni)

  // A q1 of the decision has at most CORR_MAX + 1 coefficients, so it has at most CORR_MAX roots,
  // and a zero q1 yields only zero values, which are not appended. The list never overflows.
  `BRC_ASSERT(a_no_overflow, corr_wr_i |-> count_q != CORR_W'(CORR_MAX), clk_i, rst_ni)

endmodule : brc_corr_change
