// Scheduler proof harness

// Immediate form for the proof tools, concurrent form for the simulators
`ifdef FORMAL
`define SCHED_CHECK(name, prop) \
  always @(posedge clk_i) begin \
    if (rst_ni) begin \
      name : assert (prop); \
    end \
  end
`define SCHED_ASSUME(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assume (prop); \
    end \
  end
`define SCHED_COVER(name, prop) \
  always @(posedge clk_i) begin \
    if (rst_ni) begin \
      name : cover (prop); \
    end \
  end
`else
`define SCHED_CHECK(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define SCHED_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define SCHED_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

module brc_sched_formal
  import brc_pkg::*;
#(
    parameter int OBUF_SLOTS     = 4,
    parameter int STREAMS_USED   = 2,
    parameter int PROFILES_USED  = 2,
    parameter int CHECK_TAG_W    = 2,
    parameter int PROGRESS_BOUND = 11,
    parameter bit CHECK_PROGRESS = 1'b1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    input logic           slot_take_i,
    input brc_word_desc_t slot_desc_i,

    input logic         word_end_i,
    input brc_job_tag_t word_end_job_i,
    input time_t        word_end_time_i,

    input logic         verdict_valid_i,
    input brc_verdict_t verdict_i,

    input logic rel_ready_i,

    input logic             out_done_i,
    input logic [JOB_W-1:0] out_done_slot_i
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SLOT_CNT_W = $clog2(OBUF_SLOTS + 1);
  localparam int SEQ_W = SLOT_CNT_W + 1;
  localparam int INDEX_W = (STREAMS_USED > 1) ? $clog2(STREAMS_USED) : 1;
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 1);
  localparam logic [SLOT_CNT_W-1:0] SLOTS_ALL = SLOT_CNT_W'(OBUF_SLOTS);
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(PROGRESS_BOUND);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Life of a slot as seen at the ports
  typedef enum logic [2:0] {
    SHADOW_FREE     = 3'd0,
    SHADOW_TAKEN    = 3'd1,
    SHADOW_ENDED    = 3'd2,
    SHADOW_FINAL    = 3'd3,
    SHADOW_RELEASED = 3'd4
  } shadow_state_e;

  // -------------------------------------------------------------------------
  // Scheduler

  logic           slot_avail;
  brc_job_tag_t   slot_tag;
  logic           rel_valid;
  brc_release_t   rel;
  logic           record_valid;
  brc_record_t    record;
  brc_final_evt_t final_evt;

  brc_sched #(
      .OBUF_SLOTS(OBUF_SLOTS),
      .SOFT_EN   (1'b0)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .time_i                (time_i),
      .slot_avail_o          (slot_avail),
      .slot_tag_o            (slot_tag),
      .slot_take_i           (slot_take_i),
      .slot_desc_i           (slot_desc_i),
      .word_end_i            (word_end_i),
      .word_end_job_i        (word_end_job_i),
      .word_end_time_i       (word_end_time_i),
      .verdict_valid_i       (verdict_valid_i),
      .verdict_i             (verdict_i),
      .rel_valid_o           (rel_valid),
      .rel_ready_i           (rel_ready_i),
      .rel_o                 (rel),
      .out_done_i            (out_done_i),
      .out_done_slot_i       (out_done_slot_i),
      .retain_valid_i        (1'b0),
      .retain_job_i          ('0),
      .retain_slot_i         ('0),
      .soft_final_valid_o    (),
      .soft_final_job_o      (),
      .soft_final_corrected_o(),
      .record_valid_o        (record_valid),
      .record_o              (record),
      .final_evt_o           (final_evt),

      // The hard-only build leaves every soft port idle
      .admit_valid_o       (),
      .admit_o             (),
      .rec_done_valid_i    (1'b0),
      .rec_done_job_i      ('0),
      .reenc_start_valid_o (),
      .reenc_start_o       (),
      .reenc_start_ready_i (1'b0),
      .reenc_done_valid_i  (1'b0),
      .reenc_done_job_i    ('0),
      .interp_load_free_i  (1'b0),
      .interp_start_valid_o(),
      .interp_start_o      (),
      .interp_start_ready_i(1'b0),
      .interp_done_valid_i (1'b0),
      .interp_done_job_i   ('0),
      .dec_valid_i         (1'b0),
      .dec_i               ('0),
      .dec_ready_o         (),
      .corr_start_valid_o  (),
      .corr_start_o        (),
      .corr_start_ready_i  (1'b0),
      .corr_result_valid_i (1'b0),
      .corr_result_i       ('0),
      .commit_go_o         (),
      .commit_job_o        (),
      .commit_done_valid_i (1'b0),
      .commit_done_i       ('0),
      .abort_valid_o       (),
      .abort_job_o         (),

      // Nor does it read the backlog test
      .dl_min_i       ('0),
      .backlog_limit_i('0),
      .backlog_wait_i (1'b0),
      .backlog_fits_o ()
  );

  logic unused_outputs;
  assign unused_outputs = ^{record_valid, record, final_evt};

  // -------------------------------------------------------------------------
  // Shadow tracker

  shadow_state_e                   state_q          [  OBUF_SLOTS];
  brc_job_tag_t                    job_q            [  OBUF_SLOTS];
  logic          [   STREAM_W-1:0] stream_q         [  OBUF_SLOTS];
  logic          [CHECK_TAG_W-1:0] tag_q            [  OBUF_SLOTS];
  seq_t                            seq_q            [  OBUF_SLOTS];
  logic          [ OBUF_SLOTS-1:0] used_q;
  logic          [     WAIT_W-1:0] wait_q           [  OBUF_SLOTS];
  seq_t                            alloc_seq_q      [STREAMS_USED];
  seq_t                            release_seq_q    [STREAMS_USED];
  logic                            end_last_q;
  logic                            take_last_q;
  slot_t                           take_last_slot_q;
  logic                            hold_q;
  logic                            fire_last_q;
  brc_release_t                    hold_rel_q;

  slot_t                           take_slot;
  slot_t                           end_slot;
  slot_t                           verdict_slot;
  slot_t                           done_slot;
  slot_t                           offer_slot;
  logic                            rel_fire;
  logic          [   STREAM_W-1:0] take_stream;
  logic          [   STREAM_W-1:0] offer_stream;
  index_t                          take_index;
  index_t                          offer_index;

  assign take_slot    = slot_tag.id[SLOT_W-1:0];
  assign end_slot     = word_end_job_i.id[SLOT_W-1:0];
  assign verdict_slot = verdict_i.job.id[SLOT_W-1:0];
  assign done_slot    = out_done_slot_i[SLOT_W-1:0];
  assign offer_slot   = rel.slot[SLOT_W-1:0];
  assign offer_stream = rel.side.stream;
  assign take_stream  = slot_desc_i.stream;
  assign take_index   = take_stream[INDEX_W-1:0];
  assign offer_index  = offer_stream[INDEX_W-1:0];
  assign rel_fire     = rel_valid && rel_ready_i;

  // Derive the lists that the shadow implies
  logic   [STREAMS_USED-1:0] head_final;
  slot_t                     head_slot    [STREAMS_USED];
  slot_t                     tail_slot    [STREAMS_USED];
  seq_t                      listed       [STREAMS_USED];
  logic   [  OBUF_SLOTS-1:0] in_list;
  logic   [  OBUF_SLOTS-1:0] taking;
  logic   [  OBUF_SLOTS-1:0] joined;
  logic   [STREAMS_USED-1:0] joining;
  seq_t                      joined_count [STREAMS_USED];
  index_t                    taking_index;
  logic   [  OBUF_SLOTS-1:0] has_next;
  slot_t                     next_slot    [  OBUF_SLOTS];
  logic   [  OBUF_SLOTS-1:0] waiting;
  logic   [  SLOT_CNT_W-1:0] busy_count;
  seq_t                      members      [STREAMS_USED];

  always_comb begin
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      in_list[i] = (state_q[i] == SHADOW_TAKEN) || (state_q[i] == SHADOW_ENDED)
                   || (state_q[i] == SHADOW_FINAL);
      taking[i] = take_last_q && (take_last_slot_q == slot_t'(i));
      joined[i] = in_list[i] && !taking[i];
    end

    // The job table takes a slot one edge after the port
    taking_index = stream_q[take_last_slot_q][INDEX_W-1:0];
    for (int s = 0; s < STREAMS_USED; s++) begin
      joining[s]      = take_last_q && (taking_index == index_t'(s));
      joined_count[s] = alloc_seq_q[s] - release_seq_q[s] - seq_t'(joining[s]);
    end

    busy_count = '0;
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      busy_count = busy_count + SLOT_CNT_W'(state_q[i] != SHADOW_FREE);
    end

    for (int s = 0; s < STREAMS_USED; s++) begin
      members[s] = '0;
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        members[s] = members[s] + seq_t'(in_list[i] && (stream_q[i] == STREAM_W'(s)));
      end
    end

    for (int s = 0; s < STREAMS_USED; s++) begin
      listed[s]     = alloc_seq_q[s] - release_seq_q[s];
      head_slot[s]  = '0;
      tail_slot[s]  = '0;
      head_final[s] = 1'b0;
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        if (in_list[i] && (stream_q[i] == STREAM_W'(s))) begin
          if (seq_q[i] == release_seq_q[s]) begin
            head_slot[s]  = slot_t'(i);
            head_final[s] = (state_q[i] == SHADOW_FINAL);
          end
          if (seq_q[i] == seq_t'(alloc_seq_q[s] - 1'b1 - seq_t'(joining[s]))) begin
            tail_slot[s] = slot_t'(i);
          end
        end
      end
    end

    for (int i = 0; i < OBUF_SLOTS; i++) begin
      has_next[i]  = 1'b0;
      next_slot[i] = '0;
      for (int j = 0; j < OBUF_SLOTS; j++) begin
        if (joined[i] && joined[j] && (stream_q[j] == stream_q[i])
            && (seq_q[j] == seq_t'(seq_q[i] + 1'b1))) begin
          has_next[i]  = 1'b1;
          next_slot[i] = slot_t'(j);
        end
      end
    end

    for (int i = 0; i < OBUF_SLOTS; i++) begin
      waiting[i] = 1'b0;
      for (int s = 0; s < STREAMS_USED; s++) begin
        if (head_final[s] && (head_slot[s] == slot_t'(i))) begin
          waiting[i] = 1'b1;
        end
      end
    end
  end

  // Follow every slot through take, end, verdict, release and done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        state_q[i]  <= SHADOW_FREE;
        job_q[i]    <= '0;
        stream_q[i] <= '0;
        tag_q[i]    <= '0;
        seq_q[i]    <= '0;
        wait_q[i]   <= '0;
      end
      for (int s = 0; s < STREAMS_USED; s++) begin
        alloc_seq_q[s]   <= '0;
        release_seq_q[s] <= '0;
      end
      used_q           <= '0;
      end_last_q       <= 1'b0;
      take_last_q      <= 1'b0;
      take_last_slot_q <= '0;
      hold_q           <= 1'b0;
      hold_rel_q       <= '0;
      fire_last_q      <= 1'b0;
    end else begin
      if (slot_take_i) begin
        state_q[take_slot]  <= SHADOW_TAKEN;
        job_q[take_slot]    <= slot_tag;
        stream_q[take_slot] <= take_stream;
        tag_q[take_slot]    <= slot_desc_i.tag[CHECK_TAG_W-1:0];
        seq_q[take_slot]    <= alloc_seq_q[take_index];
        used_q[take_slot]   <= 1'b1;
        alloc_seq_q[take_index] <= alloc_seq_q[take_index] + 1'b1;
      end
      if (word_end_i) begin
        state_q[end_slot] <= SHADOW_ENDED;
      end
      if (verdict_valid_i) begin
        state_q[verdict_slot] <= SHADOW_FINAL;
      end
      if (rel_fire) begin
        state_q[offer_slot] <= SHADOW_RELEASED;
        release_seq_q[offer_index] <= release_seq_q[offer_index] + 1'b1;
      end
      if (out_done_i) begin
        state_q[done_slot] <= SHADOW_FREE;
      end

      // Count cycles that a final head waits with the output ready
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        if (!waiting[i] || !rel_ready_i || (rel_fire && (offer_slot == slot_t'(i)))) begin
          wait_q[i] <= '0;
        end else if (wait_q[i] != WAIT_LIMIT) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end

      end_last_q       <= word_end_i;
      take_last_q      <= slot_take_i;
      take_last_slot_q <= take_slot;
      hold_q           <= rel_valid && !rel_ready_i;
      hold_rel_q       <= rel;
      fire_last_q      <= rel_fire;
    end
  end

  // Start from reset
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      m_init_reset : assume (!rst_ni);
    end
  end
`endif

  // -------------------------------------------------------------------------
  // Interface contract

  // Take only an offered slot, with its tag, on a used stream
  `SCHED_ASSUME(m_take_avail, !slot_take_i || slot_avail)
  `SCHED_ASSUME(m_take_tag, !slot_take_i || (slot_desc_i.job == slot_tag))
  `SCHED_ASSUME(m_take_stream, !slot_take_i || (slot_desc_i.stream < STREAM_W'(STREAMS_USED)))
  `SCHED_ASSUME(m_take_profile, !slot_take_i || (slot_desc_i.profile_id < PROF_W'(PROFILES_USED)))
  `SCHED_ASSUME(m_take_tag_width, !slot_take_i || ((slot_desc_i.tag >> CHECK_TAG_W) == '0))

  // Take the geometry of a profile within the code limits, as the input unit gives it
  `SCHED_ASSUME(
      m_take_geom, !slot_take_i || ((slot_desc_i.geom == geom_of(slot_desc_i.profile
      )) && (slot_desc_i.profile.n <= N_W'(N_MAX)) && (slot_desc_i.profile.k < slot_desc_i.profile.n)))

  // End a word once, from the second cycle after its take, never in two cycles running
  `SCHED_ASSUME(
      m_end_taken,
      !word_end_i || ((word_end_job_i.id < JOB_W'(OBUF_SLOTS)) && (state_q[end_slot] == SHADOW_TAKEN) && !taking[end_slot] && (job_q[end_slot] == word_end_job_i)))
  `SCHED_ASSUME(m_end_spacing, !(word_end_i && end_last_q))

  // Give one verdict for an ended word
  `SCHED_ASSUME(
      m_verdict_ended,
      !verdict_valid_i || ((verdict_i.job.id < JOB_W'(OBUF_SLOTS)) && (state_q[verdict_slot] == SHADOW_ENDED) && (job_q[verdict_slot] == verdict_i.job)))
  `SCHED_ASSUME(m_verdict_margin, !verdict_valid_i || verdict_i.ok || (verdict_i.margin == '0))

  // Finish a released word once, after its release cycle
  `SCHED_ASSUME(
      m_done_released,
      !out_done_i || ((out_done_slot_i < JOB_W'(OBUF_SLOTS)) && (state_q[done_slot] == SHADOW_RELEASED)))

  // -------------------------------------------------------------------------
  // Exactly once

  // Offer only a free slot, with a new generation
  `SCHED_CHECK(p_offer_range, !slot_avail || (slot_tag.id < JOB_W'(OBUF_SLOTS)))
  `SCHED_CHECK(p_offer_free, !slot_avail || (state_q[take_slot] == SHADOW_FREE))
  `SCHED_CHECK(p_offer_gen,
               !slot_avail || !used_q[take_slot] || (slot_tag.gen != job_q[take_slot].gen))

  // Release each final word once, with its own sideband
  `SCHED_CHECK(p_rel_range, !rel_valid || (rel.slot < JOB_W'(OBUF_SLOTS)))
  `SCHED_CHECK(p_rel_final, !rel_valid || (state_q[offer_slot] == SHADOW_FINAL))
  `SCHED_CHECK(p_rel_stream, !rel_valid || (offer_stream == stream_q[offer_slot]))
  `SCHED_CHECK(p_rel_tag, !rel_valid || (rel.side.tag == TAG_W'(tag_q[offer_slot])))

  // Keep an offer until it is taken, giving way only to another stream's word
  `SCHED_CHECK(
      p_rel_hold,
      !hold_q || (rel_valid && ((rel == hold_rel_q) || (rel.side.stream != hold_rel_q.side.stream))))

  // -------------------------------------------------------------------------
  // Stream order

  `SCHED_CHECK(p_rel_stream_range, !rel_valid || (offer_stream < STREAM_W'(STREAMS_USED)))
  `SCHED_CHECK(p_rel_order, !rel_valid || (seq_q[offer_slot] == release_seq_q[offer_index]))
  `SCHED_CHECK(p_rel_head, !rel_valid || (offer_slot == head_slot[offer_index]))

  // -------------------------------------------------------------------------
  // Stream lists

  for (genvar s = 0; s < STREAMS_USED; s++) begin : g_list
    `SCHED_CHECK(p_list_count, u_dut.u_table.count_q[s] == SLOT_CNT_W'(joined_count[s]))
    `SCHED_CHECK(p_list_head, (joined_count[s] == '0) || (u_dut.u_table.head_q[s] == head_slot[s]))
    `SCHED_CHECK(p_list_tail, (joined_count[s] == '0) || (u_dut.u_table.tail_q[s] == tail_slot[s]))
  end

  for (genvar s = STREAMS_USED; s < STREAMS; s++) begin : g_idle_stream
    `SCHED_CHECK(p_idle_empty, u_dut.u_table.count_q[s] == '0)
  end

  // Never link a slot to itself, on append or in a list
  `SCHED_CHECK(
      p_append_self_link,
      !take_last_q || (joined_count[taking_index] == '0) || (u_dut.u_table.tail_q[taking_index] != take_last_slot_q))

  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_link
    `SCHED_CHECK(p_no_self_link, !has_next[i] || (u_dut.u_table.next_q[i] != slot_t'(i)))
    `SCHED_CHECK(p_link_next, !has_next[i] || (u_dut.u_table.next_q[i] == next_slot[i]))
  end

  // -------------------------------------------------------------------------
  // Slot accounting

  `SCHED_CHECK(p_avail_count, slot_avail == (busy_count != SLOTS_ALL))
  `SCHED_CHECK(p_used_count, u_dut.u_free.used_count_q == (busy_count - SLOT_CNT_W'(take_last_q)))
  `SCHED_CHECK(p_free_count,
               u_dut.u_free.free_count_q == (SLOTS_ALL - busy_count + SLOT_CNT_W'(take_last_q)))

  // -------------------------------------------------------------------------
  // Inductive invariants
  //
  // These tie the shadow to the job table, free list and key pipeline, so that
  // the induction step starts only from states that reset can reach.

  logic [OBUF_SLOTS-1:0] key_in_flight;

  always_comb begin
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      key_in_flight[i] = (u_dut.u_urgency.e1_valid_q && (u_dut.u_urgency.e1_slot_q == slot_t'(i)))
                         || (u_dut.u_urgency.e2_valid_q && (u_dut.u_urgency.e2_slot_q == slot_t'(i)))
                         || (u_dut.u_urgency.u_order.fold_valid_q
                             && (u_dut.u_urgency.u_order.fold_job_q == JOB_W'(i)))
                         || (u_dut.u_urgency.u_order.cmp_valid_q && u_dut.u_urgency.u_order.cmp_word_q
                             && (u_dut.u_urgency.u_order.cmp_job_q == JOB_W'(i)));
    end
  end

  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_table
    `SCHED_CHECK(
        q_state_free,
        ((state_q[i] == SHADOW_FREE) || taking[i]) == (u_dut.u_table.state_q[i] == JOB_FREE))
    `SCHED_CHECK(q_state_hard,
                 (((state_q[i] == SHADOW_TAKEN) && !taking[i])
                 || (state_q[i] == SHADOW_ENDED)) == (u_dut.u_table.state_q[i] == JOB_HARD))
    `SCHED_CHECK(q_taking, !taking[i] || (state_q[i] == SHADOW_TAKEN))
    `SCHED_CHECK(q_state_final,
                 ((state_q[i] == SHADOW_FINAL) || (state_q[i] == SHADOW_RELEASED))
                 == (u_dut.u_table.state_q[i] == JOB_FINAL))
    `SCHED_CHECK(q_state_range, state_q[i] <= SHADOW_RELEASED)
    `SCHED_CHECK(
        q_ended,
        u_dut.u_table.ended_q[i] == ((state_q[i] != SHADOW_FREE) && (state_q[i] != SHADOW_TAKEN)))
    `SCHED_CHECK(q_released, u_dut.u_table.released_q[i] == (state_q[i] == SHADOW_RELEASED))
    `SCHED_CHECK(q_failed,
                 !u_dut.u_table.failed_q[i] || (state_q[i] == SHADOW_FINAL) || (state_q[i] == SHADOW_RELEASED))
    `SCHED_CHECK(q_keyed,
                 !u_dut.u_table.keyed_q[i] || ((state_q[i] != SHADOW_FREE)
                 && (state_q[i] != SHADOW_TAKEN) && !key_in_flight[i]))
    `SCHED_CHECK(
        q_key_flight,
        !key_in_flight[i] || ((state_q[i] == SHADOW_ENDED) || (state_q[i] == SHADOW_FINAL)))
    `SCHED_CHECK(q_key_owed,
                 !((state_q[i] == SHADOW_ENDED) || (state_q[i] == SHADOW_FINAL))
                 || u_dut.u_table.keyed_q[i] || key_in_flight[i])
    `SCHED_CHECK(q_job,
                 (state_q[i] == SHADOW_FREE)
                 || (used_q[i] && (u_dut.u_table.gen_q[i] == job_q[i].gen) && (job_q[i].id == JOB_W'(i))))
    `SCHED_CHECK(q_job_next,
                 (state_q[i] != SHADOW_FREE) || (u_dut.u_table.gen_q[i] == (used_q[i] ? (job_q[i].gen + 1'b1) : '0)))
    `SCHED_CHECK(q_stream, (state_q[i] == SHADOW_FREE) || (stream_q[i] < STREAM_W'(STREAMS_USED)))
    `SCHED_CHECK(q_data,
                 (state_q[i] == SHADOW_FREE) || taking[i]
                 || ((u_dut.stream_q[i] == stream_q[i]) && (stream_q[i] < STREAM_W'(STREAMS_USED))
                     && (u_dut.tag_q[i] == TAG_W'(tag_q[i]))))
    `SCHED_CHECK(q_seq, !joined[i] || (u_dut.slot_seq_q[i] == seq_q[i]))
    `SCHED_CHECK(q_seq_window,
                 !in_list[i]
                 || (seq_t'(seq_q[i] - release_seq_q[stream_q[i][INDEX_W-1:0]])
                     < listed[stream_q[i][INDEX_W-1:0]]))
    `SCHED_CHECK(q_wait, (wait_q[i] == '0) || waiting[i])
    for (genvar j = i + 1; j < OBUF_SLOTS; j++) begin : g_pair
      `SCHED_CHECK(
          q_seq_unique,
          !(in_list[i] && in_list[j] && (stream_q[i] == stream_q[j]) && (seq_q[i] == seq_q[j])))
    end
  end

  for (genvar s = 0; s < STREAMS_USED; s++) begin : g_order
    `SCHED_CHECK(q_alloc_seq, u_dut.alloc_seq_q[s] == (alloc_seq_q[s] - seq_t'(joining[s])))
    `SCHED_CHECK(q_release_seq, u_dut.release_seq_q[s] == release_seq_q[s])
    `SCHED_CHECK(q_listed, members[s] == listed[s])
  end

  // Pointers and entries of the free list
  `SCHED_CHECK(
      q_free_ptr,
      u_dut.u_free.free_wr_q == slot_t'(u_dut.u_free.free_rd_q + u_dut.u_free.free_count_q))
  `SCHED_CHECK(q_free_max, u_dut.u_free.free_count_q <= SLOTS_ALL)

  `SCHED_CHECK(
      q_take_stage,
      (u_dut.take_q == take_last_q) && (!take_last_q || ((u_dut.take_slot_q == take_last_slot_q) && (u_dut.u_free.free_count_q != '0) && (u_dut.u_free.free_mem_q[u_dut.u_free.free_rd_q] == take_last_slot_q) && (u_dut.take_data_q.stream == stream_q[take_last_slot_q]) && (u_dut.take_data_q.tag == TAG_W'(tag_q[take_last_slot_q])))))

  for (genvar k = 0; k < OBUF_SLOTS; k++) begin : g_free
    `SCHED_CHECK(q_free_entry,
                 (u_dut.u_free.free_count_q <= SLOT_CNT_W'(k))
                 || (state_q[u_dut.u_free.free_mem_q[slot_t'(u_dut.u_free.free_rd_q + k)]] == SHADOW_FREE)
                 || ((k == 0) && take_last_q))
    for (genvar m = k + 1; m < OBUF_SLOTS; m++) begin : g_pair
      `SCHED_CHECK(q_free_distinct,
                   (u_dut.u_free.free_count_q <= SLOT_CNT_W'(m))
                   || (u_dut.u_free.free_mem_q[slot_t'(u_dut.u_free.free_rd_q + k)]
                       != u_dut.u_free.free_mem_q[slot_t'(u_dut.u_free.free_rd_q + m)]))
    end
  end

  // Key pipeline and held offer
  `SCHED_CHECK(q_end_stage, u_dut.u_urgency.e1_valid_q == end_last_q)
  `SCHED_CHECK(q_end_gap, !(u_dut.u_urgency.e1_valid_q && u_dut.u_urgency.e2_valid_q))
  `SCHED_CHECK(q_fold_gap, !(u_dut.u_urgency.e2_valid_q && u_dut.u_urgency.u_order.fold_valid_q))
  `SCHED_CHECK(
      q_fold_job,
      !u_dut.u_urgency.u_order.fold_valid_q || (u_dut.u_urgency.u_order.fold_job_q < JOB_W'(OBUF_SLOTS)))
  `SCHED_CHECK(
      q_cmp_job,
      !(u_dut.u_urgency.u_order.cmp_valid_q && u_dut.u_urgency.u_order.cmp_word_q) || (u_dut.u_urgency.u_order.cmp_job_q < JOB_W'(OBUF_SLOTS)))
  `SCHED_CHECK(q_rel_keyed, !rel_valid || u_dut.u_table.keyed_q[offer_slot])

  // Suffix fold and recomputed urgency after a word leaves
  `SCHED_CHECK(q_fold_e3, u_dut.u_urgency.e3_valid_q == u_dut.u_urgency.u_order.fold_valid_q)
  `SCHED_CHECK(q_leave_stage, u_dut.u_urgency.p1_valid_q == fire_last_q)
  `SCHED_CHECK(q_leave_gap, !(fire_last_q && rel_valid))
  `SCHED_CHECK(q_pub_gap, !(u_dut.u_urgency.p1_valid_q && u_dut.u_urgency.p2_valid_q))
  `SCHED_CHECK(
      q_pub_held,
      !(u_dut.u_urgency.p2_valid_q && u_dut.u_urgency.u_order.pub_valid_q && !u_dut.u_urgency.u_order.pub_take))
  `SCHED_CHECK(q_held,
               (u_dut.rel_held_q == hold_q) && (!hold_q || (u_dut.rel_prev_q == hold_rel_q)))

  // -------------------------------------------------------------------------
  // Progress

  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_progress
    if (CHECK_PROGRESS) begin : g_check
      `SCHED_CHECK(p_head_progress, wait_q[i] != WAIT_LIMIT)
    end
  end

  // -------------------------------------------------------------------------
  // Reachability

  `SCHED_COVER(c_all_busy, !slot_avail)
  `SCHED_COVER(c_reuse, slot_take_i && used_q[take_slot])
  `SCHED_COVER(c_both_final, head_final == '1)
  `SCHED_COVER(c_offer_held, hold_q && (listed[0] != '0) && (listed[1] != '0))
  `SCHED_COVER(
      c_take_on_release,
      slot_take_i && rel_fire && (take_index == offer_index) && (listed[offer_index] == seq_t'(1)))

endmodule : brc_sched_formal

`undef SCHED_CHECK
`undef SCHED_ASSUME
`undef SCHED_COVER
