// Job scheduler

`include "brc_assert.svh"

module brc_sched
  import brc_pkg::*;
#(
    parameter int OBUF_SLOTS = 64,
    parameter bit SOFT_EN    = 1'b1,
    parameter int RESERVE    = 4
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Slot allocation
    output logic           slot_avail_o,
    output brc_job_tag_t   slot_tag_o,
    input  logic           slot_take_i,
    input  brc_word_desc_t slot_desc_i,

    // Word end
    input logic         word_end_i,
    input brc_job_tag_t word_end_job_i,
    input time_t        word_end_time_i,

    // Hard verdict
    input logic         verdict_valid_i,
    input brc_verdict_t verdict_i,

    // Release to the output
    output logic         rel_valid_o,
    input  logic         rel_ready_i,
    output brc_release_t rel_o,

    // Last output beat
    input logic             out_done_i,
    input logic [JOB_W-1:0] out_done_slot_i,

    // Completion
    output logic           record_valid_o,
    output brc_record_t    record_o,
    output brc_final_evt_t final_evt_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SLOT_CNT_W = $clog2(OBUF_SLOTS + 1);
  localparam int BEATS_W = ROWCNT_W;
  localparam int PEND_W = BEATS_W + SLOT_W + 1;
  localparam logic [SLOT_CNT_W-1:0] SLOTS_ALL = SLOT_CNT_W'(OBUF_SLOTS);
  localparam logic [LATENCY_W-1:0] LATENCY_MAX = '1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [PEND_W-1:0] pend_t;

  if ((OBUF_SLOTS < 2) || (OBUF_SLOTS > SLOTS_MAX) || ((1 << SLOT_W) != OBUF_SLOTS))
  begin : g_bad_slots
    $error("OBUF_SLOTS must be a power of two from 2 to %0d", SLOTS_MAX);
  end

  // Output beats of a word
  function automatic beats_t out_beats(input logic [N_W-1:0] k, input logic [ROWCNT_W-1:0] rows,
                                       input logic out_parity);
    logic [N_W+1:0] k_padded;
    k_padded = {2'b00, k} + (N_W + 2)'(LANES - 1);
    return out_parity ? rows : beats_t'(k_padded >> 2);
  endfunction

  // Word data kept from the allocation
  typedef struct packed {
    stream_t               stream;
    logic [TAG_W-1:0]      tag;
    brc_geom_t             geom;
    logic                  out_parity;
    logic                  combined;
    logic [DEADLINE_W-1:0] deadline;
  } take_t;

  // -------------------------------------------------------------------------
  // Job table

  brc_job_state_e                  state_q      [OBUF_SLOTS];
  brc_job_state_e                  state_d      [OBUF_SLOTS];
  logic           [     GEN_W-1:0] gen_q        [OBUF_SLOTS];
  logic           [     GEN_W-1:0] gen_d        [OBUF_SLOTS];
  slot_t                           next_q       [OBUF_SLOTS];
  slot_t                           next_d       [OBUF_SLOTS];
  logic           [OBUF_SLOTS-1:0] ended_q;
  logic           [OBUF_SLOTS-1:0] ended_d;
  logic           [OBUF_SLOTS-1:0] keyed_q;
  logic           [OBUF_SLOTS-1:0] keyed_d;
  logic           [OBUF_SLOTS-1:0] released_q;
  logic           [OBUF_SLOTS-1:0] released_d;
  logic           [OBUF_SLOTS-1:0] failed_q;
  logic           [OBUF_SLOTS-1:0] failed_d;

  // Word data, written at allocation, end and verdict
  stream_t                         stream_q     [OBUF_SLOTS];
  logic           [     TAG_W-1:0] tag_q        [OBUF_SLOTS];
  brc_geom_t                       geom_q       [OBUF_SLOTS];
  logic                            out_parity_q [OBUF_SLOTS];
  logic                            combined_q   [OBUF_SLOTS];
  beats_t                          beats_q      [OBUF_SLOTS];
  logic           [DEADLINE_W-1:0] deadline_q   [OBUF_SLOTS];
  time_t                           end_time_q   [OBUF_SLOTS];
  brc_outcome_e                    outcome_q    [OBUF_SLOTS];
  brc_reason_e                     reason_q     [OBUF_SLOTS];
  logic           [  ERRCNT_W-1:0] err_count_q  [OBUF_SLOTS];
  logic           [ ERASCNT_W-1:0] erasures_q   [OBUF_SLOTS];

  // Stream lists
  slot_t                           head_q       [   STREAMS];
  slot_t                           head_d       [   STREAMS];
  slot_t                           tail_q       [   STREAMS];
  slot_t                           tail_d       [   STREAMS];
  logic           [SLOT_CNT_W-1:0] count_q      [   STREAMS];
  logic           [SLOT_CNT_W-1:0] count_d      [   STREAMS];
  pend_t                           pending_q    [   STREAMS];
  pend_t                           pending_d    [   STREAMS];


  // -------------------------------------------------------------------------
  // Free list

  slot_t                           free_mem_q   [OBUF_SLOTS];
  slot_t                           free_rd_q;
  slot_t                           free_wr_q;
  logic           [SLOT_CNT_W-1:0] free_count_q;
  logic           [SLOT_CNT_W-1:0] used_count_q;

  slot_t                           offer_slot;
  logic                            take_q;
  slot_t                           take_slot_q;
  take_t                           take_data_q;
  stream_t                         take_stream;
  slot_t                           done_slot;
  slot_t                           end_slot;

  assign done_slot    = out_done_slot_i[SLOT_W-1:0];
  assign end_slot     = word_end_job_i.id[SLOT_W-1:0];

  // Offer the entry behind a slot taken in the last cycle, which is popped only now
  assign offer_slot   = free_mem_q[free_rd_q+slot_t'(take_q)];
  assign slot_avail_o = (free_count_q > SLOT_CNT_W'(take_q));
  assign slot_tag_o   = '{gen: gen_q[offer_slot], id: JOB_W'(offer_slot)};

  // Register the allocation, so the input's start grant never reaches the job table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= slot_take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_take_i) begin
      take_slot_q            <= offer_slot;
      take_data_q.stream     <= slot_desc_i.stream;
      take_data_q.tag        <= slot_desc_i.tag;
      take_data_q.geom       <= slot_desc_i.geom;
      take_data_q.out_parity <= slot_desc_i.profile.out_parity;
      take_data_q.combined   <= slot_desc_i.combined;
      take_data_q.deadline   <= slot_desc_i.profile.deadline;
    end
  end

  assign take_stream = take_data_q.stream;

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
      if (out_done_i) begin
        free_mem_q[free_wr_q] <= done_slot;
        free_wr_q             <= free_wr_q + 1'b1;
      end
      if (take_q) begin
        free_rd_q <= free_rd_q + 1'b1;
      end
      if (take_q && !out_done_i) begin
        free_count_q <= free_count_q - 1'b1;
        used_count_q <= used_count_q + 1'b1;
      end else if (out_done_i && !take_q) begin
        free_count_q <= free_count_q + 1'b1;
        used_count_q <= used_count_q - 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Release register

  logic         rel_valid_q;
  brc_release_t rel_q;
  beats_t       rel_beats_q;
  logic         rel_fire;
  slot_t        rel_slot;
  stream_t      rel_stream;

  assign rel_fire   = rel_valid_q && rel_ready_i;
  assign rel_slot   = rel_q.slot[SLOT_W-1:0];
  assign rel_stream = rel_q.side.stream;

  // -------------------------------------------------------------------------
  // Hard verdict and the soft admission point

  slot_t          verdict_slot;
  logic           soft_queue_space;
  logic           soft_admit;
  brc_job_state_e verdict_state;
  brc_outcome_e   verdict_outcome;
  brc_reason_e    verdict_reason;

  assign verdict_slot = verdict_i.job.id[SLOT_W-1:0];

  // No soft queue is built, so no space is reported and failed words finish at the verdict
  assign soft_queue_space = 1'b0;
  assign soft_admit = SOFT_EN && soft_queue_space && !verdict_i.ok
                      && (verdict_i.reason == REASON_NONE);

  always_comb begin
    verdict_state   = soft_admit ? JOB_QUEUED : JOB_FINAL;
    verdict_outcome = OUTCOME_UNCORRECTABLE;
    verdict_reason  = verdict_i.reason;
    if (verdict_i.ok) begin
      verdict_outcome = (verdict_i.err_count == '0) ? OUTCOME_CLEAN : OUTCOME_CORRECTED;
      verdict_reason  = REASON_NONE;
    end else if (verdict_i.reason == REASON_NONE) begin
      verdict_reason = REASON_NOT_ADMITTED;
    end
  end

  // -------------------------------------------------------------------------
  // Deadline key
  //
  // E1 looks up the ended word. E2 adds its output beats to the stream backlog and
  // forms its key, the deadline less every beat queued in the stream up to and
  // including the word. brc_sched_order then folds the key into the stream minimum
  // and updates the output order two cycles later.

  logic    e1_valid_q;
  slot_t   e1_slot_q;
  time_t   e1_time_q;

  logic    e2_valid_q;
  slot_t   e2_slot_q;
  stream_t e2_stream_q;
  time_t   e2_deadline_q;
  beats_t  e2_beats_q;

  pend_t   e2_pend_base;
  pend_t   e2_pend_new;
  time_t   e2_key;

  // Stamp the deadline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= word_end_i;
      e2_valid_q <= e1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_end_i) begin
      e1_slot_q <= end_slot;
      e1_time_q <= word_end_time_i;
    end
    if (e1_valid_q) begin
      e2_slot_q     <= e1_slot_q;
      e2_stream_q   <= stream_q[e1_slot_q];
      e2_deadline_q <= e1_time_q + time_t'(deadline_q[e1_slot_q]);
      e2_beats_q    <= beats_q[e1_slot_q];
    end
  end

  // Subtract the backlog ahead of the word
  always_comb begin
    e2_pend_base = pending_q[e2_stream_q];
    if (rel_fire && (rel_stream == e2_stream_q)) begin
      e2_pend_base = e2_pend_base - pend_t'(rel_beats_q);
    end
    e2_pend_new = e2_pend_base + pend_t'(e2_beats_q);
    e2_key      = e2_deadline_q - time_t'(e2_pend_new);
  end

  // -------------------------------------------------------------------------
  // Output choice

  logic         [OBUF_SLOTS-1:0] release_ok;
  logic         [   STREAMS-1:0] eligible;
  logic         [   STREAMS-1:0] winner;
  logic                          keyed_valid;
  logic         [     JOB_W-1:0] keyed_job;
  slot_t                         chosen_slot;
  stream_t                       chosen_stream;
  brc_release_t                  rel_d;

  brc_sched_order u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (time_i),
      .key_valid_i  (e2_valid_q),
      .key_job_i    (JOB_W'(e2_slot_q)),
      .key_stream_i (e2_stream_q),
      .key_i        (e2_key),
      .key_fresh_i  (e2_pend_base == '0),
      .keyed_valid_o(keyed_valid),
      .keyed_job_o  (keyed_job),
      .eligible_i   (eligible),
      .winner_o     (winner)
  );

  // Find eligible stream heads
  always_comb begin
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      release_ok[i] = (state_q[i] == JOB_FINAL) && keyed_q[i] && !released_q[i];
    end
    for (int s = 0; s < STREAMS; s++) begin
      eligible[s] = (count_q[s] != '0) && release_ok[head_q[s]];
    end
  end

  // Take the winner's head
  always_comb begin
    chosen_slot   = '0;
    chosen_stream = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (winner[s]) begin
        chosen_slot   = chosen_slot | head_q[s];
        chosen_stream = chosen_stream | stream_t'(s);
      end
    end
  end

  // Gather the release fields
  always_comb begin
    rel_d                = '0;
    rel_d.slot           = JOB_W'(chosen_slot);
    rel_d.geom           = geom_q[chosen_slot];
    rel_d.out_parity     = out_parity_q[chosen_slot];
    rel_d.side.err_count = err_count_q[chosen_slot];
    rel_d.side.path      = '{combined: combined_q[chosen_slot], soft_dec: 1'b0};
    rel_d.side.reason    = reason_q[chosen_slot];
    rel_d.side.outcome   = outcome_q[chosen_slot];
    rel_d.side.tag       = tag_q[chosen_slot];
    rel_d.side.stream    = chosen_stream;
  end

  // Load only when empty, which keeps an offer stable and skips the released head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_q       <= '0;
      rel_beats_q <= '0;
    end else if (!rel_valid_q) begin
      rel_valid_q <= (winner != '0);
      rel_q       <= rel_d;
      rel_beats_q <= beats_q[chosen_slot];
    end else if (rel_ready_i) begin
      rel_valid_q <= 1'b0;
    end
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_o       = rel_q;

  // -------------------------------------------------------------------------
  // Stream list update

  logic list_append;

  always_comb begin
    list_append = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      logic remove;
      logic add;
      logic [SLOT_CNT_W-1:0] kept;
      remove       = rel_fire && (rel_stream == stream_t'(s));
      add          = take_q && (take_stream == stream_t'(s));
      kept         = count_q[s] - SLOT_CNT_W'(remove);
      head_d[s]    = head_q[s];
      tail_d[s]    = tail_q[s];
      count_d[s]   = kept + SLOT_CNT_W'(add);
      pending_d[s] = pending_q[s];
      if (remove) begin
        head_d[s]    = next_q[rel_slot];
        pending_d[s] = pending_d[s] - pend_t'(rel_beats_q);
      end
      if (e2_valid_q && (e2_stream_q == stream_t'(s))) begin
        pending_d[s] = pending_d[s] + pend_t'(e2_beats_q);
      end
      if (add) begin
        tail_d[s] = take_slot_q;
        if (kept == '0) begin
          head_d[s] = take_slot_q;
        end else begin
          list_append = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STREAMS; s++) begin
        head_q[s]    <= '0;
        tail_q[s]    <= '0;
        count_q[s]   <= '0;
        pending_q[s] <= '0;
      end
    end else begin
      head_q    <= head_d;
      tail_q    <= tail_d;
      count_q   <= count_d;
      pending_q <= pending_d;
    end
  end

  // -------------------------------------------------------------------------
  // Job table update

  always_comb begin
    state_d    = state_q;
    gen_d      = gen_q;
    next_d     = next_q;
    ended_d    = ended_q;
    keyed_d    = keyed_q;
    released_d = released_q;
    failed_d   = failed_q;

    // Allocate
    if (take_q) begin
      state_d[take_slot_q] = JOB_HARD;
      if (list_append) begin
        next_d[tail_q[take_stream]] = take_slot_q;
      end
    end

    // Mark the end and the key
    if (word_end_i) begin
      ended_d[end_slot] = 1'b1;
    end
    if (keyed_valid) begin
      keyed_d[keyed_job[SLOT_W-1:0]] = 1'b1;
    end

    // Apply the verdict
    if (verdict_valid_i) begin
      state_d[verdict_slot]  = verdict_state;
      failed_d[verdict_slot] = !verdict_i.ok;
    end

    // Hand over to the output
    if (rel_fire) begin
      released_d[rel_slot] = 1'b1;
    end

    // Free after the last beat
    if (out_done_i) begin
      state_d[done_slot]    = JOB_FREE;
      gen_d[done_slot]      = gen_q[done_slot] + 1'b1;
      ended_d[done_slot]    = 1'b0;
      keyed_d[done_slot]    = 1'b0;
      released_d[done_slot] = 1'b0;
      failed_d[done_slot]   = 1'b0;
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
    end else begin
      state_q    <= state_d;
      gen_q      <= gen_d;
      next_q     <= next_d;
      ended_q    <= ended_d;
      keyed_q    <= keyed_d;
      released_q <= released_d;
      failed_q   <= failed_d;
    end
  end

  // The profile number is not needed once the snapshot is taken
  logic unused_profile_id;
  assign unused_profile_id = ^slot_desc_i.profile_id;

  // Slot numbers above a small store are checked, not decoded
  if (SLOT_W < JOB_W) begin : g_narrow_slots
    logic unused_slot_bits;
    assign unused_slot_bits = ^{out_done_slot_i[JOB_W-1:SLOT_W], word_end_job_i.id[JOB_W-1:SLOT_W],
                                verdict_i.job.id[JOB_W-1:SLOT_W], keyed_job[JOB_W-1:SLOT_W]};
  end

  // Capture word data
  always_ff @(posedge clk_i) begin
    if (take_q) begin
      stream_q[take_slot_q] <= take_data_q.stream;
      tag_q[take_slot_q] <= take_data_q.tag;
      geom_q[take_slot_q] <= take_data_q.geom;
      out_parity_q[take_slot_q] <= take_data_q.out_parity;
      combined_q[take_slot_q] <= take_data_q.combined;
      beats_q[take_slot_q] <= out_beats(
          take_data_q.geom.k, take_data_q.geom.rows, take_data_q.out_parity
      );
      deadline_q[take_slot_q] <= take_data_q.deadline;
    end
    if (word_end_i) begin
      end_time_q[end_slot] <= word_end_time_i;
    end
    if (verdict_valid_i) begin
      outcome_q[verdict_slot]   <= verdict_outcome;
      reason_q[verdict_slot]    <= verdict_reason;
      err_count_q[verdict_slot] <= verdict_i.err_count;
      erasures_q[verdict_slot]  <= verdict_i.erasures;
    end
  end

  // -------------------------------------------------------------------------
  // Completion record and final event

  logic           done_valid_q;
  slot_t          done_slot_q;
  logic           done_failed_q;
  logic           record_valid_q;
  brc_record_t    record_q;
  brc_final_evt_t final_evt_q;
  time_t          done_age;
  brc_record_t    record_d;

  // Register the freed slot. An allocation rewrites its table entry two edges later at the
  // earliest, after the edge that captures the record.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      done_slot_q   <= '0;
      done_failed_q <= 1'b0;
    end else begin
      done_valid_q <= out_done_i;
      if (out_done_i) begin
        done_slot_q   <= done_slot;
        done_failed_q <= failed_q[done_slot];
      end
    end
  end

  // Age at the slot free, one cycle back: now - end - 1 is now + ~end
  always_comb begin
    done_age           = time_i + ~end_time_q[done_slot_q];
    record_d           = '0;
    record_d.stream    = stream_q[done_slot_q];
    record_d.tag       = tag_q[done_slot_q];
    record_d.outcome   = outcome_q[done_slot_q];
    record_d.reason    = reason_q[done_slot_q];
    record_d.path      = '{combined: combined_q[done_slot_q], soft_dec: 1'b0};
    record_d.err_count = err_count_q[done_slot_q];
    record_d.erasures  = erasures_q[done_slot_q];
    record_d.latency   = (done_age > time_t'(LATENCY_MAX)) ? LATENCY_MAX : done_age[LATENCY_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      final_evt_q    <= '0;
    end else begin
      record_valid_q    <= done_valid_q && done_failed_q;
      final_evt_q.valid <= done_valid_q;
      if (done_valid_q) begin
        final_evt_q.outcome <= record_d.outcome;
        final_evt_q.reason  <= record_d.reason;
        final_evt_q.path    <= record_d.path;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_q) begin
      record_q <= record_d;
    end
  end

  assign record_valid_o = record_valid_q;
  assign record_o       = record_q;
  assign final_evt_o    = final_evt_q;

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  // Reserve level for the early expiry of soft jobs
  logic reserve_low;
  logic last_word;
  assign reserve_low = (free_count_q <= SLOT_CNT_W'(RESERVE));
  assign last_word   = (count_q[rel_stream] == SLOT_CNT_W'(1));

  // Order numbers and the held offer, kept for the checks only
  logic         [SLOT_CNT_W:0] alloc_seq_q  [   STREAMS];
  logic         [SLOT_CNT_W:0] release_seq_q[   STREAMS];
  logic         [SLOT_CNT_W:0] slot_seq_q   [OBUF_SLOTS];
  logic                        rel_held_q;
  brc_release_t                rel_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < STREAMS; s++) begin
        alloc_seq_q[s]   <= '0;
        release_seq_q[s] <= '0;
      end
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        slot_seq_q[i] <= '0;
      end
      rel_held_q <= 1'b0;
      rel_prev_q <= '0;
    end else begin
      if (take_q) begin
        alloc_seq_q[take_stream] <= alloc_seq_q[take_stream] + 1'b1;
        slot_seq_q[take_slot_q]  <= alloc_seq_q[take_stream];
      end
      if (rel_fire) begin
        release_seq_q[rel_stream] <= release_seq_q[rel_stream] + 1'b1;
      end
      rel_held_q <= rel_valid_o && !rel_ready_i;
      rel_prev_q <= rel_o;
    end
  end

  logic [SLOT_CNT_W-1:0] busy_slots;
  always_comb begin
    busy_slots = '0;
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      busy_slots = busy_slots + SLOT_CNT_W'(state_q[i] != JOB_FREE);
    end
  end

  // Allocation
  `BRC_ASSERT(a_take_avail, !slot_take_i || slot_avail_o, clk_i, rst_ni)
  `BRC_ASSERT(a_take_tag, !slot_take_i || (slot_desc_i.job == slot_tag_o), clk_i, rst_ni)
  `BRC_ASSERT(a_take_free, !take_q || (state_q[take_slot_q] == JOB_FREE), clk_i, rst_ni)
  `BRC_ASSERT(a_take_not_done, !(take_q && out_done_i && (take_slot_q == done_slot)), clk_i, rst_ni)
  `BRC_ASSERT(a_offer_free, !slot_avail_o || (state_q[offer_slot] == JOB_FREE), clk_i, rst_ni)
  `BRC_ASSERT(a_offer_not_taken, !(slot_avail_o && take_q) || (offer_slot != take_slot_q), clk_i,
              rst_ni)
  `BRC_ASSERT(a_no_self_link, !list_append || (tail_q[take_stream] != take_slot_q), clk_i, rst_ni)
  `BRC_ASSERT(a_slot_sum, (free_count_q + used_count_q) == SLOTS_ALL, clk_i, rst_ni)
  `BRC_ASSERT(a_slot_busy, busy_slots == used_count_q, clk_i, rst_ni)
  `BRC_ASSERT(a_free_push, !out_done_i || (free_count_q != SLOTS_ALL), clk_i, rst_ni)

  // Word end and verdict
  `BRC_ASSERT(a_end_hard, !word_end_i || ((state_q[end_slot] == JOB_HARD) && !ended_q[end_slot]),
              clk_i, rst_ni)
  `BRC_ASSERT(a_end_gen, !word_end_i || (gen_q[end_slot] == word_end_job_i.gen), clk_i, rst_ni)
  `BRC_ASSERT(a_verdict_hard, !verdict_valid_i || (state_q[verdict_slot] == JOB_HARD), clk_i,
              rst_ni)
  `BRC_ASSERT(a_verdict_gen, !verdict_valid_i || (gen_q[verdict_slot] == verdict_i.job.gen), clk_i,
              rst_ni)
  `BRC_ASSERT(a_verdict_ended, !verdict_valid_i || ended_q[verdict_slot], clk_i, rst_ni)

  // Release
  `BRC_ASSERT(a_rel_head, !rel_fire || (head_q[rel_stream] == rel_slot), clk_i, rst_ni)
  `BRC_ASSERT(a_rel_listed, !rel_fire || (count_q[rel_stream] != '0), clk_i, rst_ni)
  `BRC_ASSERT(a_rel_once, !rel_fire || ((state_q[rel_slot] == JOB_FINAL) && !released_q[rel_slot]),
              clk_i, rst_ni)
  `BRC_ASSERT(a_rel_order, !rel_fire || (slot_seq_q[rel_slot] == release_seq_q[rel_stream]), clk_i,
              rst_ni)
  `BRC_ASSERT(a_rel_hold, !rel_held_q || (rel_valid_o && (rel_o == rel_prev_q)), clk_i, rst_ni)

  // Output done
  `BRC_ASSERT(a_done_released,
              !out_done_i || ((state_q[done_slot] != JOB_FREE) && released_q[done_slot]), clk_i,
              rst_ni)
  `BRC_ASSERT(a_done_not_rel, !(out_done_i && rel_fire && (rel_slot == done_slot)), clk_i, rst_ni)

  `BRC_COVER(c_reserve_low, reserve_low && take_q, clk_i, rst_ni)
  `BRC_COVER(c_take_on_release, take_q && rel_fire && (take_stream == rel_stream) && last_word,
             clk_i, rst_ni)
  `BRC_COVER(c_take_back_to_back, take_q && slot_take_i, clk_i, rst_ni)
  `BRC_COVER(c_rel_backpressure, rel_valid_o && !rel_ready_i, clk_i, rst_ni)
  `BRC_COVER(c_all_busy, !slot_avail_o, clk_i, rst_ni)

  // Checks that the proof tools do not read
`ifndef FORMAL
  `BRC_ASSERT(a_rel_stream, !rel_fire || (stream_q[rel_slot] == rel_stream), clk_i, rst_ni)
  `BRC_ASSERT(a_rel_stable, rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(rel_o), clk_i,
              rst_ni)

  `BRC_ASSERT_KNOWN(a_take_known, slot_take_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_end_known, word_end_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_verdict_known, verdict_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ready_known, rel_ready_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, out_done_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rel_valid_known, rel_valid_o, clk_i, rst_ni)
`endif
`endif

endmodule : brc_sched
