// Scheduler free list

`include "brc_assert.svh"

module brc_sched_free
  import brc_pkg::*;
#(
    parameter int OBUF_SLOTS = 64,
    parameter int RESERVE    = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot taken in the last cycle
    input logic pop_i,

    // Slot freed after its last output beat
    input logic                          push_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] push_slot_i,

    // Next free slot
    output logic                          offer_valid_o,
    output logic [$clog2(OBUF_SLOTS)-1:0] offer_slot_o,

    // Store level
    output logic                              reserve_low_o,
    output logic [$clog2(OBUF_SLOTS + 1)-1:0] used_count_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SLOT_CNT_W = $clog2(OBUF_SLOTS + 1);
  localparam logic [SLOT_CNT_W-1:0] SLOTS_ALL = SLOT_CNT_W'(OBUF_SLOTS);

  typedef logic [SLOT_W-1:0] slot_t;

  slot_t                  free_mem_q   [OBUF_SLOTS];
  slot_t                  free_rd_q;
  slot_t                  free_wr_q;
  logic  [SLOT_CNT_W-1:0] free_count_q;
  logic  [SLOT_CNT_W-1:0] used_count_q;

  assign reserve_low_o = (free_count_q <= SLOT_CNT_W'(RESERVE));
  assign used_count_o  = used_count_q;

  // Offer the entry behind a slot taken in the last cycle, which is popped only now
  assign offer_slot_o  = free_mem_q[free_rd_q+slot_t'(pop_i)];
  assign offer_valid_o = (free_count_q > SLOT_CNT_W'(pop_i));

  // Pop on allocation, push on the last output beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        free_mem_q[i] <= slot_t'(i);
      end
      free_rd_q    <= '0;
      free_wr_q    <= '0;
      free_count_q <= SLOTS_ALL;
      used_count_q <= '0;
    end else begin
      if (push_i) begin
        free_mem_q[free_wr_q] <= push_slot_i;
        free_wr_q             <= free_wr_q + 1'b1;
      end
      if (pop_i) begin
        free_rd_q <= free_rd_q + 1'b1;
      end
      if (pop_i && !push_i) begin
        free_count_q <= free_count_q - 1'b1;
        used_count_q <= used_count_q + 1'b1;
      end else if (push_i && !pop_i) begin
        free_count_q <= free_count_q + 1'b1;
        used_count_q <= used_count_q - 1'b1;
      end
    end
  end

  // Checks
  `BRC_ASSERT(a_slot_sum, (free_count_q + used_count_q) == SLOTS_ALL, clk_i, rst_ni)
  `BRC_ASSERT(a_free_push, !push_i || (free_count_q != SLOTS_ALL), clk_i, rst_ni)
  `BRC_ASSERT(a_free_pop, !pop_i || (free_count_q != '0), clk_i, rst_ni)
  `BRC_ASSERT(a_free_pointers, free_wr_q == slot_t'(free_rd_q + free_count_q), clk_i, rst_ni)

endmodule : brc_sched_free
