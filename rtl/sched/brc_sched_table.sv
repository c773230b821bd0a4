// Scheduler job table and stream lists

`include "brc_assert.svh"

module brc_sched_table
  import brc_pkg::*;
#(
    parameter int OBUF_SLOTS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input logic                          take_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] take_slot_i,
    input logic [          STREAM_W-1:0] take_stream_i,

    // Word end and its key in the stream order
    input logic                          end_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] end_slot_i,
    input logic                          keyed_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] keyed_slot_i,

    // Hard verdict
    input logic                                    verdict_valid_i,
    input logic           [$clog2(OBUF_SLOTS)-1:0] verdict_slot_i,
    input brc_job_state_e                          verdict_state_i,
    input logic                                    verdict_failed_i,

    // Finish of a word that needs no admission decision
    input logic                          final_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] final_slot_i,

    // Admission decision
    input logic                          admit_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] admit_slot_i,
    input logic                          admit_admitted_i,

    // End of a soft job
    input logic                          soft_done_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] soft_done_slot_i,

    // Release and the last output beat
    input logic                          rel_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] rel_slot_i,
    input logic [          STREAM_W-1:0] rel_stream_i,
    input logic                          done_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] done_slot_i,

    // State of every slot
    output brc_job_state_e                  state_o   [OBUF_SLOTS],
    output logic           [     GEN_W-1:0] gen_o     [OBUF_SLOTS],
    output logic           [OBUF_SLOTS-1:0] keyed_o,
    output logic           [OBUF_SLOTS-1:0] released_o,
    output logic           [OBUF_SLOTS-1:0] failed_o,
    output logic           [OBUF_SLOTS-1:0] soft_o,

    // Stream lists
    output logic [    $clog2(OBUF_SLOTS)-1:0] head_o [STREAMS],
    output logic [$clog2(OBUF_SLOTS + 1)-1:0] count_o[STREAMS]
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SLOT_CNT_W = $clog2(OBUF_SLOTS + 1);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [STREAM_W-1:0] stream_t;

  brc_job_state_e                  state_q     [OBUF_SLOTS];
  brc_job_state_e                  state_d     [OBUF_SLOTS];
  logic           [     GEN_W-1:0] gen_q       [OBUF_SLOTS];
  logic           [     GEN_W-1:0] gen_d       [OBUF_SLOTS];
  slot_t                           next_q      [OBUF_SLOTS];
  slot_t                           next_d      [OBUF_SLOTS];
  logic           [OBUF_SLOTS-1:0] ended_q;
  logic           [OBUF_SLOTS-1:0] ended_d;
  logic           [OBUF_SLOTS-1:0] keyed_q;
  logic           [OBUF_SLOTS-1:0] keyed_d;
  logic           [OBUF_SLOTS-1:0] released_q;
  logic           [OBUF_SLOTS-1:0] released_d;
  logic           [OBUF_SLOTS-1:0] failed_q;
  logic           [OBUF_SLOTS-1:0] failed_d;

  // Admitted to the soft path
  logic           [OBUF_SLOTS-1:0] soft_q;
  logic           [OBUF_SLOTS-1:0] soft_d;

  // Stream lists
  slot_t                           head_q      [   STREAMS];
  slot_t                           head_d      [   STREAMS];
  slot_t                           tail_q      [   STREAMS];
  slot_t                           tail_d      [   STREAMS];
  logic           [SLOT_CNT_W-1:0] count_q     [   STREAMS];
  logic           [SLOT_CNT_W-1:0] count_d     [   STREAMS];
  logic                            list_append;

  // Append a taken slot and drop a released head
  always_comb begin
    list_append = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      logic remove;
      logic add;
      logic [SLOT_CNT_W-1:0] kept;
      remove     = rel_valid_i && (rel_stream_i == stream_t'(s));
      add        = take_valid_i && (take_stream_i == stream_t'(s));
      kept       = count_q[s] - SLOT_CNT_W'(remove);
      head_d[s]  = head_q[s];
      tail_d[s]  = tail_q[s];
      count_d[s] = kept + SLOT_CNT_W'(add);
      if (remove) begin
        head_d[s] = next_q[rel_slot_i];
      end
      if (add) begin
        tail_d[s] = take_slot_i;
        if (kept == '0) begin
          head_d[s] = take_slot_i;
        end else begin
          list_append = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STREAMS; s++) begin
        head_q[s]  <= '0;
        tail_q[s]  <= '0;
        count_q[s] <= '0;
      end
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  assign head_o  = head_q;
  assign count_o = count_q;

  // Update the slots
  always_comb begin
    state_d    = state_q;
    gen_d      = gen_q;
    next_d     = next_q;
    ended_d    = ended_q;
    keyed_d    = keyed_q;
    released_d = released_q;
    failed_d   = failed_q;
    soft_d     = soft_q;

    // Allocate
    if (take_valid_i) begin
      state_d[take_slot_i] = JOB_HARD;
      soft_d[take_slot_i]  = 1'b0;
      if (list_append) begin
        next_d[tail_q[take_stream_i]] = take_slot_i;
      end
    end

    // Mark the end and the key
    if (end_valid_i) begin
      ended_d[end_slot_i] = 1'b1;
    end
    if (keyed_valid_i) begin
      keyed_d[keyed_slot_i] = 1'b1;
    end

    // Apply the verdict
    if (verdict_valid_i) begin
      state_d[verdict_slot_i]  = verdict_state_i;
      failed_d[verdict_slot_i] = verdict_failed_i;
    end

    // Finish a word whose verdict needs no admission decision
    if (final_valid_i) begin
      state_d[final_slot_i] = JOB_FINAL;
    end

    // Queue an admitted word or finish a refused one
    if (admit_valid_i) begin
      state_d[admit_slot_i] = admit_admitted_i ? JOB_QUEUED : JOB_FINAL;
      soft_d[admit_slot_i]  = admit_admitted_i;
    end

    // Finish a soft job
    if (soft_done_valid_i) begin
      state_d[soft_done_slot_i] = JOB_FINAL;
    end

    // Hand over to the output
    if (rel_valid_i) begin
      released_d[rel_slot_i] = 1'b1;
    end

    // Free after the last beat
    if (done_valid_i) begin
      state_d[done_slot_i]    = JOB_FREE;
      gen_d[done_slot_i]      = gen_q[done_slot_i] + 1'b1;
      ended_d[done_slot_i]    = 1'b0;
      keyed_d[done_slot_i]    = 1'b0;
      released_d[done_slot_i] = 1'b0;
      failed_d[done_slot_i]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        state_q[i] <= JOB_FREE;
        gen_q[i]   <= '0;
        next_q[i]  <= '0;
      end
      ended_q    <= '0;
      keyed_q    <= '0;
      released_q <= '0;
      failed_q   <= '0;
      soft_q     <= '0;
    end else begin
      state_q    <= state_d;
      gen_q      <= gen_d;
      next_q     <= next_d;
      ended_q    <= ended_d;
      keyed_q    <= keyed_d;
      released_q <= released_d;
      failed_q   <= failed_d;
      soft_q     <= soft_d;
    end
  end

  assign state_o    = state_q;
  assign gen_o      = gen_q;
  assign keyed_o    = keyed_q;
  assign released_o = released_q;
  assign failed_o   = failed_q;
  assign soft_o     = soft_q;

  // Checks
  `BRC_ASSERT(a_no_self_link, !list_append || (tail_q[take_stream_i] != take_slot_i), clk_i, rst_ni)
  `BRC_ASSERT(a_rel_head, !rel_valid_i || (head_q[rel_stream_i] == rel_slot_i), clk_i, rst_ni)
  `BRC_ASSERT(a_rel_listed, !rel_valid_i || (count_q[rel_stream_i] != '0), clk_i, rst_ni)
  `BRC_ASSERT(a_take_free, !take_valid_i || (state_q[take_slot_i] == JOB_FREE), clk_i, rst_ni)
  `BRC_ASSERT(a_end_hard,
              !end_valid_i || ((state_q[end_slot_i] == JOB_HARD) && !ended_q[end_slot_i]), clk_i,
              rst_ni)
  `BRC_ASSERT(a_verdict_hard, !verdict_valid_i || (state_q[verdict_slot_i] == JOB_HARD), clk_i,
              rst_ni)
  `BRC_ASSERT(a_verdict_ended, !verdict_valid_i || ended_q[verdict_slot_i], clk_i, rst_ni)
  `BRC_ASSERT(a_rel_once,
              !rel_valid_i || ((state_q[rel_slot_i] == JOB_FINAL) && !released_q[rel_slot_i]),
              clk_i, rst_ni)
  `BRC_ASSERT(a_done_released,
              !done_valid_i || ((state_q[done_slot_i] != JOB_FREE) && released_q[done_slot_i]),
              clk_i, rst_ni)

endmodule : brc_sched_table
