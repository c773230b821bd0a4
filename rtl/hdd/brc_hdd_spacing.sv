// Hard decoder start spacing

`include "brc_assert.svh"

module brc_hdd_spacing
  import brc_pkg::*;
  import brc_hdd_word_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Next word
    input  brc_geom_t start_geom_i,
    input  logic      core_ready_i,
    input  logic      word_open_i,
    input  logic      next_bank_i,
    output logic      start_ready_o,

    // Occupancy
    input logic [RING_USED_W-1:0] ring_used_i,
    input logic [  PENDING_W-1:0] pending_i,

    // Last row of a word
    input logic                eop_i,
    input logic                eop_bank_i,
    input logic [   LAT_W-1:0] eop_lat_i,
    input logic [ROWCNT_W-1:0] eop_rows_i
);

  logic [SPAN_W-1:0] p2_wait_q;
  logic [SPAN_W-1:0] p2_wait_d;
  logic [SPAN_W-1:0] ep_wait_q [EP_BANKS];
  logic [SPAN_W-1:0] ep_wait_d [EP_BANKS];
  logic [SPAN_W-1:0] eop_span;

  // Count down to the end of the last pass 2 and of each bank's reads
  assign eop_span = SPAN_W'(eop_lat_i) + SPAN_W'(eop_rows_i);

  always_comb begin
    p2_wait_d = (p2_wait_q != '0) ? p2_wait_q - 1'b1 : '0;
    if (eop_i) begin
      p2_wait_d = eop_span - SPAN_W'(3);
    end
  end

  for (genvar bank = 0; bank < EP_BANKS; bank++) begin : g_bank
    always_comb begin
      ep_wait_d[bank] = (ep_wait_q[bank] != '0) ? ep_wait_q[bank] - 1'b1 : '0;
      if (eop_i && (eop_bank_i == 1'(bank))) begin
        ep_wait_d[bank] = eop_span - SPAN_W'(2);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ep_wait_q[bank] <= '0;
      end else begin
        ep_wait_q[bank] <= ep_wait_d[bank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_wait_q <= '0;
    end else begin
      p2_wait_q <= p2_wait_d;
    end
  end

  // Limits for a word starting now
  logic [    LAT_W-1:0] new_lat;
  logic [   SPAN_W-1:0] new_rows;
  logic [   SPAN_W-1:0] p2_limit;
  logic [   SPAN_W-1:0] ep_limit;
  logic [RING_USED_W:0] ring_need;
  logic                 p2_ok;
  logic                 ep_ok;
  logic                 ring_ok;
  logic                 pending_ok;

  assign new_lat = LAT_W'(brc_hdd_pkg::hdd_verdict_latency(start_geom_i));
  assign new_rows = SPAN_W'(start_geom_i.rows);

  // Pass 2 of the new word reads its first row at eop + latency - 2
  assign p2_limit = new_rows + SPAN_W'(new_lat) - SPAN_W'(3);

  // Its first error values reuse the bank of the word two back
  assign ep_limit = new_rows - SPAN_W'(1) + SPAN_W'(brc_hdd_pkg::hdd_ep_first_latency(
      start_geom_i
  ));

  assign ring_need = (RING_USED_W + 1)'(ring_used_i) + (RING_USED_W + 1)'(start_geom_i.rows);

  assign p2_ok = p2_wait_q <= p2_limit;
  assign ep_ok = ep_wait_q[next_bank_i] <= ep_limit;
  assign ring_ok = ring_need <= (RING_USED_W + 1)'(RING_ROWS);
  assign pending_ok = pending_i < PENDING_W'(WORDS_PENDING);

  assign start_ready_o = core_ready_i && !word_open_i && p2_ok && ep_ok && ring_ok && pending_ok;

  // Latency contract of the core
  `BRC_ASSERT(a_lat_floor, eop_i |-> eop_lat_i >= LAT_W'(3), clk_i, rst_ni)
  `BRC_ASSERT(a_rows_floor, eop_i |-> eop_rows_i != '0, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ready_known, start_ready_o, clk_i, rst_ni)

  `BRC_COVER(c_wait_p2, core_ready_i && !word_open_i && !p2_ok, clk_i, rst_ni)

  // Check that the bank rule is implied. The core and pass-2 rules already hold a word until the
  // error-pattern bank of the word two back has been read, and over all legal geometries of three
  // consecutive words they meet the bank rule at best with equality.
  `BRC_ASSERT(a_ep_implied, core_ready_i && !word_open_i && p2_ok |-> ep_ok, clk_i, rst_ni)

  // Check ring room. Because pass 2 runs one word at a time and reads a row a cycle, the ring
  // holds at most the latency plus the length of the last word between words (243 of 512 rows).
  `BRC_ASSERT(a_ring_room, core_ready_i && !word_open_i |-> ring_ok, clk_i, rst_ni)

endmodule : brc_hdd_spacing
