// Combine slot state

`include "brc_assert.svh"

module brc_combine_slot
  import brc_pkg::*;
  import brc_combine_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Retention
    input logic           alloc_i,
    input brc_comb_word_t alloc_word_i,
    input logic           alloc_soft_i,
    input logic           fill_end_i,

    // Soft path
    input logic         admit_valid_i,
    input brc_job_tag_t admit_job_i,
    input logic         admit_admitted_i,
    input logic         final_valid_i,
    input brc_job_tag_t final_job_i,
    input logic         final_corrected_i,

    // Combine
    input  brc_comb_key_t key_i,
    output logic          armed_match_o,
    output logic          n_match_o,
    input  logic          claim_i,
    input  logic          claim_hit_i,
    input  logic          read_end_i,

    // Firmware
    input  brc_slot_cmd_t    cmd_i,
    output brc_slot_state_e  state_o,
    output logic             reading_o,
    output brc_slot_status_t status_o
);

  // State and what holds a pending slot
  brc_slot_state_e                state_q;
  brc_slot_state_e                state_d;
  logic                           filling_q;
  logic                           filling_d;
  logic                           admit_wait_q;
  logic                           admit_wait_d;
  logic                           soft_q;
  logic                           soft_d;
  logic                           reading_q;
  logic                           reading_d;
  logic                           release_q;
  logic                           release_d;
  logic                           refused_q;
  logic                           refused_d;
  logic                           held;

  // Retained word and armed key
  brc_comb_word_t                 word_q;
  logic            [STREAM_W-1:0] arm_stream_q;
  logic            [   TAG_W-1:0] arm_tag_q;

  // Events aimed at this slot
  logic                           cmd_here;
  logic                           cmd_accept;
  logic                           admit_match;
  logic                           final_match;

  // Accept a command on the state at the start of the cycle. A take that claims the slot in the
  // same cycle wins, so the command is refused.
  assign cmd_here = cmd_i.valid && (cmd_i.slot == COMBINE_SLOT_W'(INDEX));
  assign cmd_accept = cmd_here && (state_q != SLOT_PENDING) && !claim_i
      && !((cmd_i.op == SLOT_CMD_ARM) && (state_q == SLOT_FREE));

  // Match soft-path messages on the stored job tag
  assign admit_match = admit_valid_i && admit_wait_q && (admit_job_i == word_q.job);
  assign final_match = final_valid_i && soft_q && (final_job_i == word_q.job);

  // Compare a taken word with the armed key
  assign armed_match_o = (state_q == SLOT_ARMED) && (arm_stream_q == key_i.stream)
      && (arm_tag_q == key_i.tag);
  assign n_match_o = word_q.key.n == key_i.n;

  always_comb begin
    state_d      = state_q;
    filling_d    = filling_q;
    admit_wait_d = admit_wait_q;
    soft_d       = soft_q;
    reading_d    = reading_q;
    release_d    = release_q;
    refused_d    = refused_q;

    // Apply a firmware command
    if (cmd_accept) begin
      refused_d = 1'b0;
      state_d   = (cmd_i.op == SLOT_CMD_ARM) ? SLOT_ARMED : SLOT_FREE;
    end else if (cmd_here) begin
      refused_d = 1'b1;
    end

    // Take the slot for a failed word
    if (alloc_i) begin
      state_d      = SLOT_PENDING;
      filling_d    = 1'b1;
      admit_wait_d = alloc_soft_i;
      soft_d       = 1'b0;
      release_d    = 1'b0;
    end
    if (fill_end_i) begin
      filling_d = 1'b0;
    end

    // Follow the soft outcome
    if (admit_match) begin
      admit_wait_d = 1'b0;
      soft_d       = admit_admitted_i;
    end
    if (final_match) begin
      soft_d    = 1'b0;
      release_d = final_corrected_i;
    end

    // Claim for a combine, or give the slot back on a length mismatch
    if (claim_i) begin
      if (claim_hit_i) begin
        state_d   = SLOT_PENDING;
        reading_d = 1'b1;
        release_d = 1'b1;
      end else begin
        state_d = SLOT_BUSY;
      end
    end
    if (read_end_i) begin
      reading_d = 1'b0;
    end

    // Settle a pending slot once nothing holds it
    held = filling_d || admit_wait_d || soft_d || reading_d;
    if ((state_q == SLOT_PENDING) && !held) begin
      state_d = release_d ? SLOT_FREE : SLOT_BUSY;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SLOT_FREE;
      filling_q    <= 1'b0;
      admit_wait_q <= 1'b0;
      soft_q       <= 1'b0;
      reading_q    <= 1'b0;
      release_q    <= 1'b0;
      refused_q    <= 1'b0;
    end else begin
      state_q      <= state_d;
      filling_q    <= filling_d;
      admit_wait_q <= admit_wait_d;
      soft_q       <= soft_d;
      reading_q    <= reading_d;
      release_q    <= release_d;
      refused_q    <= refused_d;
    end
  end

  // Reset fields to keep status reads known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q       <= '0;
      arm_stream_q <= '0;
      arm_tag_q    <= '0;
    end else begin
      if (alloc_i) begin
        word_q <= alloc_word_i;
      end
      if (cmd_accept && (cmd_i.op == SLOT_CMD_ARM)) begin
        arm_stream_q <= cmd_i.stream;
        arm_tag_q    <= cmd_i.tag;
      end
    end
  end

  // Show the armed key while armed and nothing while free
  always_comb begin
    status_o         = '0;
    status_o.refused = refused_q;
    status_o.state   = state_q;
    if (state_q != SLOT_FREE) begin
      status_o.profile_id = word_q.profile_id;
      status_o.stream     = (state_q == SLOT_ARMED) ? arm_stream_q : word_q.key.stream;
      status_o.tag        = (state_q == SLOT_ARMED) ? arm_tag_q : word_q.key.tag;
    end
  end

  assign state_o   = state_q;
  assign reading_o = reading_q;

  // Unused fields
  logic unused_word;
  assign unused_word = word_q.retain;

  // Legal states and their holds
  `BRC_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `BRC_ASSERT(a_held_pending,
              filling_q || admit_wait_q || soft_q || reading_q |-> state_q == SLOT_PENDING, clk_i,
              rst_ni)
  `BRC_ASSERT(a_pending_held,
              state_q == SLOT_PENDING |-> filling_q || admit_wait_q || soft_q || reading_q, clk_i,
              rst_ni)
  `BRC_ASSERT(a_fill_or_read, !(filling_q && reading_q), clk_i, rst_ni)
  `BRC_ASSERT(a_soft_after_admit, !(admit_wait_q && soft_q), clk_i, rst_ni)

  // Check allocation and claims
  `BRC_ASSERT(a_alloc_free, alloc_i |-> state_q == SLOT_FREE, clk_i, rst_ni)
  `BRC_ASSERT(a_claim_armed, claim_i |-> state_q == SLOT_ARMED, clk_i, rst_ni)
  `BRC_ASSERT(a_fill_end_filling, fill_end_i |-> filling_q, clk_i, rst_ni)
  `BRC_ASSERT(a_read_end_reading, read_end_i |-> reading_q, clk_i, rst_ni)

  // Check commands on pending slots
  `BRC_ASSERT(a_cmd_not_pending, cmd_accept |-> state_q != SLOT_PENDING, clk_i, rst_ni)
  `BRC_ASSERT(a_pending_kept, state_q == SLOT_PENDING && cmd_here |=> refused_q, clk_i, rst_ni)

  `BRC_COVER(c_refused, cmd_here && !cmd_accept, clk_i, rst_ni)
  `BRC_COVER(c_leave_pending_cmd, cmd_here && state_q == SLOT_PENDING && state_d != SLOT_PENDING,
             clk_i, rst_ni)
  `BRC_COVER(c_final_stale, final_valid_i && soft_q && !final_match, clk_i, rst_ni)
  `BRC_COVER(c_final_free, final_match && final_corrected_i, clk_i, rst_ni)
  `BRC_COVER(c_claim_cmd, claim_i && cmd_here, clk_i, rst_ni)

endmodule : brc_combine_slot
