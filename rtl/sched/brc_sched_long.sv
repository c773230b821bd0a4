// Words longer than the shortest deadline

`include "brc_assert.svh"

module brc_sched_long
  import brc_pkg::*;
#(
    parameter int OBUF_SLOTS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Shortest deadline of the enabled profiles
    input logic [DEADLINE_W-1:0] dl_min_i,

    // Word data written at allocation
    input logic                          take_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] take_slot_i,
    input logic [        DEADLINE_W-1:0] take_window_i,

    // Window of every slot, and the slots that hold a word
    input logic [DEADLINE_W-1:0] window_i[OBUF_SLOTS],
    input logic [OBUF_SLOTS-1:0] busy_i,

    // Some word in the block has a window above dl_min_i
    output logic long_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);

  logic [OBUF_SLOTS-1:0] long_q;

  // Compare every slot in every cycle, so a lower dl_min_i also marks the words already held. A
  // slot being written takes its window from the allocation, before the slot data holds it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= '0;
    end else begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        if (take_valid_i && (take_slot_i == SLOT_W'(i))) begin
          long_q[i] <= (take_window_i > dl_min_i);
        end else begin
          long_q[i] <= busy_i[i] && (window_i[i] > dl_min_i);
        end
      end
    end
  end

  assign long_o = (long_q != '0);

  // A slot is long only while it holds a word, or in the cycle after it is freed
  logic [OBUF_SLOTS-1:0] idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else begin
      idle_q <= ~busy_i;
    end
  end

  `BRC_ASSERT(a_long_busy, (long_q & idle_q & ~busy_i) == '0, clk_i, rst_ni)
  `BRC_COVER(c_long, long_o, clk_i, rst_ni)

endmodule : brc_sched_long
