// Stream urgency

`include "brc_assert.svh"

module brc_sched_urgency
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS = 64,
    parameter bit GUARD_EN   = 1'b1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // Word end
    input logic                           end_valid_i,
    input logic  [$clog2(OBUF_SLOTS)-1:0] end_slot_i,
    input time_t                          end_time_i,

    // Word data of every slot
    input logic  [  STREAM_W-1:0] slot_stream_i   [OBUF_SLOTS],
    input logic  [DEADLINE_W-1:0] slot_deadline_i [OBUF_SLOTS],
    input logic  [  ROWCNT_W-1:0] slot_beats_i    [OBUF_SLOTS],
    input time_t                  slot_guard_gap_i[OBUF_SLOTS],

    // Stream lists
    input logic [$clog2(OBUF_SLOTS)-1:0] head_i  [STREAMS],
    input logic [           STREAMS-1:0] listed_i,

    // Word leaving for the output, and a slot freed
    input logic                          leave_valid_i,
    input logic [          STREAM_W-1:0] leave_stream_i,
    input logic [          ROWCNT_W-1:0] leave_beats_i,
    input logic                          free_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] free_slot_i,

    // Key now counted in the order
    output logic             keyed_valid_o,
    output logic [JOB_W-1:0] keyed_job_o,

    // Guarded urgency of every stream
    output time_t ug_o[STREAMS],

    // Output order and the beats still to leave in each stream
    output logic     [STREAMS-1:0] before_o[STREAMS],
    output backlog_t               rem_o   [STREAMS],

    // Stream choice
    input  logic [STREAMS-1:0] eligible_i,
    output logic [STREAMS-1:0] winner_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  // Words of legal profiles have at most ROWS_MAX beats, but the sums are sized for any beat
  // count that the word data can hold
  localparam int REM_MAX = OBUF_SLOTS * ((1 << ROWCNT_W) - 1);

  if (REM_MAX >= 2 ** BACKLOG_W) begin : g_bad_slots
    $error("OBUF_SLOTS words of the largest beat count do not fit backlog_t");
  end

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [STREAM_W-1:0] stream_t;

  // Urgency frame: output beats of the words that joined and that left each stream,
  // counted modulo the time range
  time_t                    joined_q          [   STREAMS];
  time_t                    left_q            [   STREAMS];

  // Each word's key (deadline less the joined count up to it) folded with the keys
  // of every later word of its stream
  time_t                    suffix_q          [OBUF_SLOTS];
  logic    [OBUF_SLOTS-1:0] suffix_ok_q;

  // -------------------------------------------------------------------------
  // Deadline key
  //
  // E1 looks up the ended word. E2 forms its key, the deadline less the beats that
  // joined its stream up to and including the word, and its urgency, that key plus
  // the beats that have left. brc_sched_order then folds the urgency into the stream
  // minimum (the E3 cycle) and updates the output order a cycle later.

  logic                     e1_valid_q;
  slot_t                    e1_slot_q;
  time_t                    e1_time_q;

  logic                     e2_valid_q;
  slot_t                    e2_slot_q;
  stream_t                  e2_stream_q;
  logic    [  ROWCNT_W-1:0] e2_beats_q;
  time_t                    e2_deadline_q;
  time_t                    e2_guarded_q;
  time_t                    e2_joined_q;

  logic                     e3_valid_q;
  slot_t                    e3_slot_q;
  stream_t                  e3_stream_q;
  logic    [  ROWCNT_W-1:0] e3_beats_q;
  time_t                    e3_key_q;
  time_t                    e3_key_g_q;
  time_t                    e3_urgency_q;
  time_t                    e3_urgency_g_q;

  logic                     e2_leaving;
  time_t                    e2_left_held;
  time_t                    e2_left_gone;

  // Keep both sums, so that synthesis does not fold the late leave back into the adders
  (* keep *)time_t                    e2_urgency_held;
  (* keep *)time_t                    e2_urgency_gone;
  (* keep *)time_t                    e2_urgency_g_held;
  (* keep *)time_t                    e2_urgency_g_gone;

  logic                     e2_fresh_held;
  logic                     e2_fresh_gone;
  time_t                    e2_key;
  time_t                    e2_key_g;
  time_t                    e2_urgency;
  time_t                    e2_urgency_g;
  logic                     e2_fresh;
  time_t                    e1_guarded;

  // Stamp the deadline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= end_valid_i;
      e2_valid_q <= e1_valid_q;
      e3_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_valid_i) begin
      e1_slot_q <= end_slot_i;
      e1_time_q <= end_time_i;
    end
    if (e1_valid_q) begin
      e2_slot_q     <= e1_slot_q;
      e2_stream_q   <= slot_stream_i[e1_slot_q];
      e2_beats_q    <= slot_beats_i[e1_slot_q];
      e2_deadline_q <= e1_time_q + time_t'(slot_deadline_i[e1_slot_q]);
      e2_guarded_q  <= e1_guarded;
      e2_joined_q   <= joined_q[slot_stream_i[e1_slot_q]] + time_t'(slot_beats_i[e1_slot_q]);
    end
    if (e2_valid_q) begin
      e3_slot_q      <= e2_slot_q;
      e3_stream_q    <= e2_stream_q;
      e3_beats_q     <= e2_beats_q;
      e3_key_q       <= e2_key;
      e3_key_g_q     <= e2_key_g;
      e3_urgency_q   <= e2_urgency;
      e3_urgency_g_q <= e2_urgency_g;
    end
  end

  // Count a word leaving in this cycle as gone. Both sums are formed ahead and the
  // leave picks one, because the output's ready arrives late in the cycle.
  always_comb begin
    e2_leaving        = (leave_stream_i == e2_stream_q);
    e2_left_held      = left_q[e2_stream_q];
    e2_left_gone      = e2_left_held + time_t'(leave_beats_i);
    e2_key            = e2_deadline_q - e2_joined_q;
    e2_key_g          = e2_guarded_q - e2_joined_q;
    e2_urgency_held   = e2_key + e2_left_held;
    e2_urgency_gone   = e2_urgency_held + time_t'(leave_beats_i);
    e2_urgency_g_held = e2_key_g + e2_left_held;
    e2_urgency_g_gone = e2_urgency_g_held + time_t'(leave_beats_i);
    e2_fresh_held     = (joined_q[e2_stream_q] == e2_left_held);
    e2_fresh_gone     = (joined_q[e2_stream_q] == e2_left_gone);

    e2_urgency        = e2_urgency_held;
    e2_urgency_g      = e2_urgency_g_held;
    e2_fresh          = e2_fresh_held;
    if (leave_valid_i && e2_leaving) begin
      e2_urgency   = e2_urgency_gone;
      e2_urgency_g = e2_urgency_g_gone;
      e2_fresh     = e2_fresh_gone;
    end
  end

  // Fold the new key into the suffix minimum of every word of its stream
  always_ff @(posedge clk_i) begin
    if (e3_valid_q) begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        if (slot_stream_i[i] == e3_stream_q) begin
          suffix_q[i] <= time_min(suffix_q[i], e3_key_q);
        end
      end
      suffix_q[e3_slot_q] <= e3_key_q;
    end
  end

  // -------------------------------------------------------------------------
  // Urgency after a word leaves
  //
  // P1 reads the suffix minimum of the new head, P2 adds the beats that have left.
  // Keys folded into the order while P1 and P2 run are not in the value read, so
  // they travel with it as a tap.

  logic    p1_valid_q;
  stream_t p1_stream_q;
  logic    p2_valid_q;
  stream_t p2_stream_q;
  time_t   p2_key_q;
  time_t   p2_key_g_q;
  logic    p2_tap_valid_q;
  time_t   p2_tap_q;
  time_t   p2_tap_g_q;
  slot_t   p1_head;
  time_t   p1_key_g;
  logic    p1_tap;
  logic    p2_tap;
  logic    pub_tap_valid;
  time_t   pub_tap;
  time_t   pub_tap_g;

  assign p1_head = head_i[p1_stream_q];
  assign p1_tap  = e3_valid_q && (e3_stream_q == p1_stream_q);
  assign p2_tap  = e3_valid_q && (e3_stream_q == p2_stream_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= leave_valid_i;
      p2_valid_q <= p1_valid_q && listed_i[p1_stream_q] && suffix_ok_q[p1_head];
    end
  end

  always_ff @(posedge clk_i) begin
    if (leave_valid_i) begin
      p1_stream_q <= leave_stream_i;
    end
    if (p1_valid_q) begin
      p2_stream_q    <= p1_stream_q;
      p2_key_q       <= suffix_q[p1_head];
      p2_key_g_q     <= p1_key_g;
      p2_tap_valid_q <= p1_tap;
      p2_tap_q       <= e3_urgency_q;
      p2_tap_g_q     <= e3_urgency_g_q;
    end
  end

  always_comb begin
    pub_tap_valid = p2_tap_valid_q || p2_tap;
    pub_tap       = p2_tap_q;
    pub_tap_g     = p2_tap_g_q;
    if (p2_tap && p2_tap_valid_q) begin
      pub_tap   = time_min(p2_tap_q, e3_urgency_q);
      pub_tap_g = time_min(p2_tap_g_q, e3_urgency_g_q);
    end else if (p2_tap) begin
      pub_tap   = e3_urgency_q;
      pub_tap_g = e3_urgency_g_q;
    end
  end

  // -------------------------------------------------------------------------
  // Urgency frame and key marks

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STREAMS; s++) begin
        joined_q[s] <= '0;
        left_q[s]   <= '0;
      end
      suffix_ok_q <= '0;
    end else begin
      if (e2_valid_q) begin
        joined_q[e2_stream_q] <= e2_joined_q;
      end
      if (leave_valid_i) begin
        left_q[leave_stream_i] <= left_q[leave_stream_i] + time_t'(leave_beats_i);
      end
      if (e3_valid_q) begin
        suffix_ok_q[e3_slot_q] <= 1'b1;
      end
      if (free_valid_i) begin
        suffix_ok_q[free_slot_i] <= 1'b0;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Guarded keys

  if (GUARD_EN) begin : g_guard
    time_t suffix_g_q[OBUF_SLOTS];

    assign e1_guarded = e1_time_q + slot_guard_gap_i[e1_slot_q];
    assign p1_key_g   = suffix_g_q[p1_head];

    always_ff @(posedge clk_i) begin
      if (e3_valid_q) begin
        for (int i = 0; i < OBUF_SLOTS; i++) begin
          if (slot_stream_i[i] == e3_stream_q) begin
            suffix_g_q[i] <= time_min(suffix_g_q[i], e3_key_g_q);
          end
        end
        suffix_g_q[e3_slot_q] <= e3_key_g_q;
      end
    end
  end else begin : g_no_guard
    assign e1_guarded = '0;
    assign p1_key_g   = '0;

    logic unused_guard;
    always_comb begin
      unused_guard = ^e3_key_g_q;
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        unused_guard = unused_guard ^ (^slot_guard_gap_i[i]);
      end
    end
  end

  // -------------------------------------------------------------------------
  // Output order

  brc_sched_order #(
      .GUARD_EN(GUARD_EN)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_i),
      .key_valid_i  (e2_valid_q),
      .key_job_i    (JOB_W'(e2_slot_q)),
      .key_stream_i (e2_stream_q),
      .key_i        (e2_urgency),
      .key_guard_i  (e2_urgency_g),
      .key_fresh_i  (e2_fresh),
      .pub_valid_i  (p2_valid_q),
      .pub_stream_i (p2_stream_q),
      .pub_i        (left_q[p2_stream_q] + p2_key_q),
      .pub_guard_i  (left_q[p2_stream_q] + p2_key_g_q),
      .tap_valid_i  (pub_tap_valid),
      .tap_i        (pub_tap),
      .tap_guard_i  (pub_tap_g),
      .keyed_valid_o(keyed_valid_o),
      .keyed_job_o  (keyed_job_o),
      .ug_o         (ug_o),
      .before_o     (before_o),
      .eligible_i   (eligible_i),
      .winner_o     (winner_o)
  );

  // -------------------------------------------------------------------------
  // Remaining beats
  //
  // A word's beats are added in the cycle that brc_sched_order counts its key, so rem_o and
  // before_o take the word at the same edge. They are removed at the edge where its release
  // starts. The count is joined_q less left_q, without the two words in E3 and E4.

  logic                    e4_valid_q;
  stream_t                 e4_stream_q;
  logic     [ROWCNT_W-1:0] e4_beats_q;
  backlog_t                rem_q           [STREAMS];
  backlog_t                rem_joined;
  backlog_t                rem_joined_gone;
  backlog_t                rem_left;
  logic                    rem_both;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e4_valid_q <= 1'b0;
    end else begin
      e4_valid_q <= e3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e3_valid_q) begin
      e4_stream_q <= e3_stream_q;
      e4_beats_q  <= e3_beats_q;
    end
  end

  // Form both sums ahead, because the leave arrives late in the cycle
  always_comb begin
    rem_joined      = rem_q[e4_stream_q] + backlog_t'(e4_beats_q);
    rem_joined_gone = rem_joined - backlog_t'(leave_beats_i);
    rem_left        = rem_q[leave_stream_i] - backlog_t'(leave_beats_i);
    rem_both        = leave_valid_i && (leave_stream_i == e4_stream_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STREAMS; s++) begin
        rem_q[s] <= '0;
      end
    end else begin
      if (leave_valid_i) begin
        rem_q[leave_stream_i] <= rem_left;
      end
      if (e4_valid_q) begin
        rem_q[e4_stream_q] <= rem_both ? rem_joined_gone : rem_joined;
      end
    end
  end

  assign rem_o = rem_q;

  // -------------------------------------------------------------------------
  // Checks

  `BRC_ASSERT(a_end_spacing, !(end_valid_i && e1_valid_q), clk_i, rst_ni)
  `BRC_ASSERT(a_leave_spacing, !(leave_valid_i && p1_valid_q), clk_i, rst_ni)
  `BRC_ASSERT(a_key_before_free, !(free_valid_i && e3_valid_q && (free_slot_i == e3_slot_q)),
              clk_i, rst_ni)
  `BRC_ASSERT(a_keyed_e4, keyed_valid_o == e4_valid_q, clk_i, rst_ni)
  `BRC_COVER(c_join_and_leave, e4_valid_q && rem_both, clk_i, rst_ni)
  `BRC_COVER(c_tap_p1, p1_valid_q && p1_tap, clk_i, rst_ni)
  `BRC_COVER(c_tap_p2, p2_valid_q && p2_tap, clk_i, rst_ni)
  `BRC_COVER(c_leave_unkeyed_head, p1_valid_q && listed_i[p1_stream_q] && !suffix_ok_q[p1_head],
             clk_i, rst_ni)

  // Check the remaining beats against the urgency frame. The formal flow cuts joined_q and left_q,
  // so these hold in simulation only.
`ifndef FORMAL
  for (genvar s = 0; s < STREAMS; s++) begin : g_rem_check
    time_t    frame_rem;
    backlog_t pending;

    always_comb begin
      frame_rem = joined_q[s] - left_q[s];
      pending   = '0;
      if (e3_valid_q && (e3_stream_q == stream_t'(s))) begin
        pending = pending + backlog_t'(e3_beats_q);
      end
      if (e4_valid_q && (e4_stream_q == stream_t'(s))) begin
        pending = pending + backlog_t'(e4_beats_q);
      end
    end

    `BRC_ASSERT(a_frame_fits, frame_rem <= time_t'(REM_MAX), clk_i, rst_ni)
    `BRC_ASSERT(a_rem_frame, rem_q[s] + pending == backlog_t'(frame_rem), clk_i, rst_ni)
  end
`endif

endmodule : brc_sched_urgency
