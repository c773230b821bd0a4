// Job scheduler

`include "brc_assert.svh"

module brc_sched
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS = 64,
    parameter bit SOFT_EN    = 1'b1,
    parameter int RESERVE    = 4,
    parameter int P          = 8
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
    output brc_final_evt_t final_evt_o,

    // Retained LLRs and soft outcomes for combining
    input  logic                        retain_valid_i,
    input  brc_job_tag_t                retain_job_i,
    input  logic         [RETAIN_W-1:0] retain_slot_i,
    output logic                        soft_final_valid_o,
    output brc_job_tag_t                soft_final_job_o,
    output logic                        soft_final_corrected_o,

    // Soft admission and record
    output logic         admit_valid_o,
    output brc_admit_t   admit_o,
    input  logic         rec_done_valid_i,
    input  brc_job_tag_t rec_done_job_i,

    // Re-encoder
    output logic          reenc_start_valid_o,
    output brc_soft_job_t reenc_start_o,
    input  logic          reenc_start_ready_i,
    input  logic          reenc_done_valid_i,
    input  brc_job_tag_t  reenc_done_job_i,

    // Interpolators
    input  logic          interp_load_free_i,
    output logic          interp_start_valid_o,
    output brc_soft_job_t interp_start_o,
    input  logic          interp_start_ready_i,
    input  logic          interp_done_valid_i,
    input  brc_job_tag_t  interp_done_job_i,

    // Polynomial selection
    input  logic          dec_valid_i,
    input  brc_decision_t dec_i,
    output logic          dec_ready_o,

    // Corrector and commit
    output logic             corr_start_valid_o,
    output brc_soft_job_t    corr_start_o,
    input  logic             corr_start_ready_i,
    input  logic             corr_result_valid_i,
    input  brc_corr_result_t corr_result_i,
    output logic             commit_go_o,
    output brc_job_tag_t     commit_job_o,
    input  logic             commit_done_valid_i,
    input  brc_commit_done_t commit_done_i,

    // Abort of an expired job
    output logic         abort_valid_o,
    output brc_job_tag_t abort_job_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SLOT_CNT_W = $clog2(OBUF_SLOTS + 1);
  localparam int BEATS_W = ROWCNT_W;
  localparam logic [SLOT_CNT_W-1:0] SLOTS_ALL = SLOT_CNT_W'(OBUF_SLOTS);
  localparam logic [LATENCY_W-1:0] LATENCY_MAX = '1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [STREAM_W-1:0] stream_t;
  typedef logic [BEATS_W-1:0] beats_t;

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

  // Wrap-safe time order
  function automatic logic earlier(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  function automatic time_t time_min(input time_t a, input time_t b);
    return earlier(b, a) ? b : a;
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

  brc_job_state_e                  state_q             [OBUF_SLOTS];
  brc_job_state_e                  state_d             [OBUF_SLOTS];
  logic           [     GEN_W-1:0] gen_q               [OBUF_SLOTS];
  logic           [     GEN_W-1:0] gen_d               [OBUF_SLOTS];
  slot_t                           next_q              [OBUF_SLOTS];
  slot_t                           next_d              [OBUF_SLOTS];
  logic           [OBUF_SLOTS-1:0] ended_q;
  logic           [OBUF_SLOTS-1:0] ended_d;
  logic           [OBUF_SLOTS-1:0] keyed_q;
  logic           [OBUF_SLOTS-1:0] keyed_d;
  logic           [OBUF_SLOTS-1:0] released_q;
  logic           [OBUF_SLOTS-1:0] released_d;
  logic           [OBUF_SLOTS-1:0] failed_q;
  logic           [OBUF_SLOTS-1:0] failed_d;

  // Word data, written at allocation, end and verdict
  stream_t                         stream_q            [OBUF_SLOTS];
  logic           [     TAG_W-1:0] tag_q               [OBUF_SLOTS];
  brc_geom_t                       geom_q              [OBUF_SLOTS];
  logic                            out_parity_q        [OBUF_SLOTS];
  logic                            combined_q          [OBUF_SLOTS];
  beats_t                          beats_q             [OBUF_SLOTS];
  logic           [DEADLINE_W-1:0] deadline_q          [OBUF_SLOTS];
  time_t                           end_time_q          [OBUF_SLOTS];
  brc_outcome_e                    outcome_q           [OBUF_SLOTS];
  brc_reason_e                     reason_q            [OBUF_SLOTS];
  logic           [  ERRCNT_W-1:0] err_count_q         [OBUF_SLOTS];
  logic           [ ERASCNT_W-1:0] erasures_q          [OBUF_SLOTS];

  // Admitted to the soft path
  logic           [OBUF_SLOTS-1:0] soft_q;
  logic           [OBUF_SLOTS-1:0] soft_d;

  // Stream lists
  slot_t                           head_q              [   STREAMS];
  slot_t                           head_d              [   STREAMS];
  slot_t                           tail_q              [   STREAMS];
  slot_t                           tail_d              [   STREAMS];
  logic           [SLOT_CNT_W-1:0] count_q             [   STREAMS];
  logic           [SLOT_CNT_W-1:0] count_d             [   STREAMS];

  // Soft job events
  logic                            soft_done_valid;
  brc_job_tag_t                    soft_done_job;
  slot_t                           soft_done_slot;
  brc_outcome_e                    soft_done_outcome;
  brc_reason_e                     soft_done_reason;
  logic           [  ERRCNT_W-1:0] soft_done_err_count;
  logic           [      TV_W-1:0] soft_done_tv_index;
  slot_t                           admit_slot;
  logic           [      TV_W-1:0] done_tv_index;

  assign admit_slot     = admit_o.info.job.id[SLOT_W-1:0];
  assign soft_done_slot = soft_done_job.id[SLOT_W-1:0];

  // -------------------------------------------------------------------------
  // Free list

  slot_t                    free_mem_q   [OBUF_SLOTS];
  slot_t                    free_rd_q;
  slot_t                    free_wr_q;
  logic    [SLOT_CNT_W-1:0] free_count_q;
  logic    [SLOT_CNT_W-1:0] used_count_q;

  slot_t                    offer_slot;
  logic                     reserve_low;
  logic                     take_q;
  slot_t                    take_slot_q;
  take_t                    take_data_q;
  stream_t                  take_stream;
  slot_t                    done_slot;
  slot_t                    end_slot;

  assign done_slot    = out_done_slot_i[SLOT_W-1:0];
  assign reserve_low  = (free_count_q <= SLOT_CNT_W'(RESERVE));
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
  logic           candidate;
  brc_job_state_e verdict_state;
  brc_outcome_e   verdict_outcome;
  brc_reason_e    verdict_reason;

  assign verdict_slot = verdict_i.job.id[SLOT_W-1:0];

  // A failed word without another reason waits in the hard state for its admission decision
  assign candidate = SOFT_EN && !verdict_i.ok && (verdict_i.reason == REASON_NONE);

  always_comb begin
    verdict_state   = (SOFT_EN || candidate) ? JOB_HARD : JOB_FINAL;
    verdict_outcome = OUTCOME_UNCORRECTABLE;
    verdict_reason  = verdict_i.reason;
    if (verdict_i.ok) begin
      verdict_outcome = (verdict_i.err_count == '0) ? OUTCOME_CLEAN : OUTCOME_CORRECTED;
      verdict_reason  = REASON_NONE;
    end else if (verdict_i.reason == REASON_NONE) begin
      verdict_reason = REASON_NOT_ADMITTED;
    end
  end

  // Finish a word that is not a soft candidate as late as a refused candidate, one cycle
  // after its admission decision, so the hard-path latency stays the same whatever the
  // verdict. Verdicts come at least four cycles apart, so each stage holds at most one.
  localparam int FINAL_DELAY = ADMIT_STAGES + 1;

  logic  late_final;
  slot_t late_slot;

  if (SOFT_EN) begin : g_late_final
    logic  [FINAL_DELAY-1:0] late_valid_q;
    slot_t [FINAL_DELAY-1:0] late_slot_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        late_valid_q <= '0;
        late_slot_q  <= '0;
      end else begin
        late_valid_q <= {late_valid_q[FINAL_DELAY-2:0], verdict_valid_i && !candidate};
        late_slot_q  <= {late_slot_q[FINAL_DELAY-2:0], verdict_slot};
      end
    end

    assign late_final = late_valid_q[FINAL_DELAY-1];
    assign late_slot  = late_slot_q[FINAL_DELAY-1];
  end else begin : g_no_late_final
    assign late_final = 1'b0;
    assign late_slot  = '0;
  end

  // -------------------------------------------------------------------------
  // Output choice

  logic         [OBUF_SLOTS-1:0] release_ok;
  logic         [   STREAMS-1:0] eligible;
  logic         [   STREAMS-1:0] winner;
  logic                          keyed_valid;
  slot_t                         chosen_slot;
  stream_t                       chosen_stream;
  brc_release_t                  rel_d;

  time_t                         urgency_g     [   STREAMS];
  logic         [   STREAMS-1:0] listed;
  time_t                         slot_guard_gap[OBUF_SLOTS];
  logic         [     JOB_W-1:0] keyed_job;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      listed[s] = (count_q[s] != '0);
    end
  end

  brc_sched_urgency #(
      .OBUF_SLOTS(OBUF_SLOTS),
      .GUARD_EN  (SOFT_EN)
  ) u_urgency (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .now_i           (time_i),
      .end_valid_i     (word_end_i),
      .end_slot_i      (end_slot),
      .end_time_i      (word_end_time_i),
      .slot_stream_i   (stream_q),
      .slot_deadline_i (deadline_q),
      .slot_beats_i    (beats_q),
      .slot_guard_gap_i(slot_guard_gap),
      .head_i          (head_q),
      .listed_i        (listed),
      .leave_valid_i   (rel_fire),
      .leave_stream_i  (rel_stream),
      .leave_beats_i   (rel_beats_q),
      .free_valid_i    (out_done_i),
      .free_slot_i     (done_slot),
      .keyed_valid_o   (keyed_valid),
      .keyed_job_o     (keyed_job),
      .ug_o            (urgency_g),
      .eligible_i      (eligible),
      .winner_o        (winner)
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
    rel_d.side.path      = '{combined: combined_q[chosen_slot], soft_dec: soft_q[chosen_slot]};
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
      remove     = rel_fire && (rel_stream == stream_t'(s));
      add        = take_q && (take_stream == stream_t'(s));
      kept       = count_q[s] - SLOT_CNT_W'(remove);
      head_d[s]  = head_q[s];
      tail_d[s]  = tail_q[s];
      count_d[s] = kept + SLOT_CNT_W'(add);
      if (remove) begin
        head_d[s] = next_q[rel_slot];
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
    soft_d     = soft_q;

    // Allocate
    if (take_q) begin
      state_d[take_slot_q] = JOB_HARD;
      soft_d[take_slot_q]  = 1'b0;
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

    // Finish a word whose verdict needs no admission decision
    if (late_final) begin
      state_d[late_slot] = JOB_FINAL;
    end

    // Queue an admitted word or finish a refused one
    if (admit_valid_o) begin
      state_d[admit_slot] = admit_o.admitted ? JOB_QUEUED : JOB_FINAL;
      soft_d[admit_slot]  = admit_o.admitted;
    end

    // Finish a soft job
    if (soft_done_valid) begin
      state_d[soft_done_slot] = JOB_FINAL;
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

  // The profile number is not needed once the snapshot is taken
  logic unused_profile_id;
  assign unused_profile_id = ^slot_desc_i.profile_id;

  // Slot numbers above a small store are checked, not decoded
  if (SLOT_W < JOB_W) begin : g_narrow_slots
    logic unused_slot_bits;
    assign unused_slot_bits = ^{out_done_slot_i[JOB_W-1:SLOT_W], word_end_job_i.id[JOB_W-1:SLOT_W],
                                verdict_i.job.id[JOB_W-1:SLOT_W], keyed_job[JOB_W-1:SLOT_W], retain_job_i.id[JOB_W-1:SLOT_W]};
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
    if (soft_done_valid) begin
      outcome_q[soft_done_slot]   <= soft_done_outcome;
      reason_q[soft_done_slot]    <= soft_done_reason;
      err_count_q[soft_done_slot] <= soft_done_err_count;
    end
  end

  // -------------------------------------------------------------------------
  // Completion record and final event

  logic                            done_valid_q;
  logic                            done_failed_q;
  brc_record_t                     done_record_q;
  time_t                           done_end_time_q;
  logic                            record_valid_q;
  brc_record_t                     record_q;
  brc_final_evt_t                  final_evt_q;
  time_t                           done_age;
  brc_record_t                     done_record;
  brc_record_t                     record_d;

  // Keep the retained slot of each word for its record
  logic           [OBUF_SLOTS-1:0] retained_q;
  logic           [  RETAIN_W-1:0] retain_slot_q       [OBUF_SLOTS];
  slot_t                           retain_slot_id;
  logic                            done_soft_corrected;

  assign retain_slot_id = retain_job_i.id[SLOT_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retained_q <= '0;
    end else begin
      if (take_q) begin
        retained_q[take_slot_q] <= 1'b0;
      end
      if (retain_valid_i) begin
        retained_q[retain_slot_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retain_valid_i) begin
      retain_slot_q[retain_slot_id] <= retain_slot_i;
    end
  end

  // A soft correction frees the retained slot
  assign done_soft_corrected = soft_q[done_slot] && (outcome_q[done_slot] == OUTCOME_CORRECTED);

  assign soft_final_valid_o = soft_done_valid;
  assign soft_final_job_o = soft_done_job;
  assign soft_final_corrected_o = (soft_done_outcome == OUTCOME_CORRECTED);

  // Read the word data as the slot frees, one cycle ahead of the record. Nothing writes a
  // released word's entry, and an allocation rewrites it two edges later at the earliest.
  always_comb begin
    done_record = '0;
    done_record.stream = stream_q[done_slot];
    done_record.tag = tag_q[done_slot];
    done_record.outcome = outcome_q[done_slot];
    done_record.reason = reason_q[done_slot];
    done_record.path = '{combined: combined_q[done_slot], soft_dec: soft_q[done_slot]};
    done_record.tv_index = done_tv_index;
    done_record.err_count = err_count_q[done_slot];
    done_record.erasures = erasures_q[done_slot];
    if (retained_q[done_slot] && !done_soft_corrected) begin
      done_record.retained    = 1'b1;
      done_record.retain_slot = retain_slot_q[done_slot];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      done_failed_q <= 1'b0;
    end else begin
      done_valid_q <= out_done_i;
      if (out_done_i) begin
        done_failed_q <= failed_q[done_slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_done_i) begin
      done_record_q   <= done_record;
      done_end_time_q <= end_time_q[done_slot];
    end
  end

  // Age at the slot free, one cycle back: now - end - 1 is now + ~end
  always_comb begin
    done_age = time_i + ~done_end_time_q;
    record_d = done_record_q;
    record_d.latency = (done_age > time_t'(LATENCY_MAX)) ? LATENCY_MAX : done_age[LATENCY_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      final_evt_q    <= '0;
    end else begin
      record_valid_q    <= done_valid_q && done_failed_q;
      final_evt_q.valid <= done_valid_q;
      if (done_valid_q) begin
        final_evt_q.outcome <= done_record_q.outcome;
        final_evt_q.reason  <= done_record_q.reason;
        final_evt_q.path    <= done_record_q.path;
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
  // Soft jobs


  if (SOFT_EN) begin : g_soft
    // Chosen test vector of a soft-corrected word
    logic [TV_W-1:0] tv_index_q[OBUF_SLOTS];

    always_ff @(posedge clk_i) begin
      if (verdict_valid_i) begin
        tv_index_q[verdict_slot] <= '0;
      end
      if (soft_done_valid) begin
        tv_index_q[soft_done_slot] <= soft_done_tv_index;
      end
    end

    assign done_tv_index = tv_index_q[done_slot];

    // Soft fields of each word's profile
    logic         [OBUF_SLOTS-1:0] soft_en_q;
    logic         [     ETA_W-1:0] eta_q            [OBUF_SLOTS];
    logic         [  BUDGET_W-1:0] budget_q         [OBUF_SLOTS];
    time_t                         guard_gap_q      [OBUF_SLOTS];
    logic                          take_soft_en_q;
    logic         [     ETA_W-1:0] take_eta_q;
    logic         [  BUDGET_W-1:0] take_budget_q;
    time_t                         take_guard_gap_q;

    // Candidate handed to the admission pipeline
    logic                          cand_valid_q;
    brc_job_tag_t                  cand_job_q;
    stream_t                       cand_stream_q;
    brc_geom_t                     cand_geom_q;
    logic         [ ERASCNT_W-1:0] cand_rho_q;
    logic                          cand_soft_en_q;
    logic         [     ETA_W-1:0] cand_eta_q;
    logic         [  BUDGET_W-1:0] cand_budget_q;

    always_ff @(posedge clk_i) begin
      if (slot_take_i) begin
        take_soft_en_q <= slot_desc_i.profile.soft_en;
        take_eta_q <= slot_desc_i.profile.eta;
        take_budget_q <= slot_desc_i.profile.soft_budget;
        take_guard_gap_q <= time_t'(slot_desc_i.profile.deadline)
                            - time_t'(slot_desc_i.profile.expire_guard);
      end
      if (take_q) begin
        soft_en_q[take_slot_q]   <= take_soft_en_q;
        eta_q[take_slot_q]       <= take_eta_q;
        budget_q[take_slot_q]    <= take_budget_q;
        guard_gap_q[take_slot_q] <= take_guard_gap_q;
      end
    end

    // Guarded deadline of the ended word
    assign slot_guard_gap = guard_gap_q;

    // Register the candidate with its word data
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_valid_q <= 1'b0;
      end else begin
        cand_valid_q <= verdict_valid_i && candidate;
      end
    end

    always_ff @(posedge clk_i) begin
      if (verdict_valid_i) begin
        cand_job_q     <= verdict_i.job;
        cand_stream_q  <= stream_q[verdict_slot];
        cand_geom_q    <= geom_q[verdict_slot];
        cand_rho_q     <= verdict_i.erasures;
        cand_soft_en_q <= soft_en_q[verdict_slot];
        cand_eta_q     <= eta_q[verdict_slot];
        cand_budget_q  <= budget_q[verdict_slot];
      end
    end

    brc_sched_soft #(
        .OBUF_SLOTS(OBUF_SLOTS),
        .P         (P)
    ) u_soft (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .time_i              (time_i),
        .cand_valid_i        (cand_valid_q),
        .cand_job_i          (cand_job_q),
        .cand_stream_i       (cand_stream_q),
        .cand_geom_i         (cand_geom_q),
        .cand_rho_i          (cand_rho_q),
        .cand_soft_en_i      (cand_soft_en_q),
        .cand_eta_i          (cand_eta_q),
        .cand_budget_i       (cand_budget_q),
        .ug_i                (urgency_g),
        .reserve_low_i       (reserve_low),
        .slot_freed_i        (out_done_i),
        .slot_freed_slot_i   (out_done_slot_i),
        .admit_valid_o       (admit_valid_o),
        .admit_o             (admit_o),
        .done_valid_o        (soft_done_valid),
        .done_job_o          (soft_done_job),
        .done_outcome_o      (soft_done_outcome),
        .done_reason_o       (soft_done_reason),
        .done_err_count_o    (soft_done_err_count),
        .done_tv_index_o     (soft_done_tv_index),
        .rec_done_valid_i    (rec_done_valid_i),
        .rec_done_job_i      (rec_done_job_i),
        .reenc_start_valid_o (reenc_start_valid_o),
        .reenc_start_o       (reenc_start_o),
        .reenc_start_ready_i (reenc_start_ready_i),
        .reenc_done_valid_i  (reenc_done_valid_i),
        .reenc_done_job_i    (reenc_done_job_i),
        .interp_load_free_i  (interp_load_free_i),
        .interp_start_valid_o(interp_start_valid_o),
        .interp_start_o      (interp_start_o),
        .interp_start_ready_i(interp_start_ready_i),
        .interp_done_valid_i (interp_done_valid_i),
        .interp_done_job_i   (interp_done_job_i),
        .dec_valid_i         (dec_valid_i),
        .dec_i               (dec_i),
        .dec_ready_o         (dec_ready_o),
        .corr_start_valid_o  (corr_start_valid_o),
        .corr_start_o        (corr_start_o),
        .corr_start_ready_i  (corr_start_ready_i),
        .corr_result_valid_i (corr_result_valid_i),
        .corr_result_i       (corr_result_i),
        .commit_go_o         (commit_go_o),
        .commit_job_o        (commit_job_o),
        .commit_done_valid_i (commit_done_valid_i),
        .commit_done_i       (commit_done_i),
        .abort_valid_o       (abort_valid_o),
        .abort_job_o         (abort_job_o)
    );

  end else begin : g_hard
    assign done_tv_index = '0;
    for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_slot
      assign slot_guard_gap[i] = '0;
    end
    assign soft_done_valid      = 1'b0;
    assign soft_done_job        = '0;
    assign soft_done_outcome    = OUTCOME_UNCORRECTABLE;
    assign soft_done_reason     = REASON_NONE;
    assign soft_done_err_count  = '0;
    assign soft_done_tv_index   = '0;
    assign admit_valid_o        = 1'b0;
    assign admit_o              = '0;
    assign reenc_start_valid_o  = 1'b0;
    assign reenc_start_o        = '0;
    assign interp_start_valid_o = 1'b0;
    assign interp_start_o       = '0;
    assign dec_ready_o          = 1'b0;
    assign corr_start_valid_o   = 1'b0;
    assign corr_start_o         = '0;
    assign commit_go_o          = 1'b0;
    assign commit_job_o         = '0;
    assign abort_valid_o        = 1'b0;
    assign abort_job_o          = '0;

    // The soft ports are idle in a hard-only build
    logic unused_soft;
    assign unused_soft = ^{rec_done_valid_i, rec_done_job_i, reenc_start_ready_i,
                           reenc_done_valid_i, reenc_done_job_i, interp_load_free_i,
                           interp_start_ready_i, interp_done_valid_i, interp_done_job_i,
                           dec_valid_i, dec_i, corr_start_ready_i, corr_result_valid_i,
                           corr_result_i, commit_done_valid_i, commit_done_i, reserve_low,
                           admit_slot, soft_done_slot, soft_done_tv_index, urgency_g[0]};
  end

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  logic last_word;
  assign last_word = (count_q[rel_stream] == SLOT_CNT_W'(1));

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

  // Retention names a word that has had its verdict
  `BRC_ASSERT(
      a_retain_live,
      !retain_valid_i || ((state_q[retain_slot_id] != JOB_FREE) && (gen_q[retain_slot_id] == retain_job_i.gen) && failed_q[retain_slot_id]),
      clk_i, rst_ni)

  // Retention comes before the release, so the record never misses it
  `BRC_ASSERT(a_retain_unreleased, !retain_valid_i || !released_q[retain_slot_id], clk_i, rst_ni)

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

  // Soft admission and completion
  `BRC_ASSERT(
      a_admit_waiting,
      !admit_valid_o || ((state_q[admit_slot] == JOB_HARD) && failed_q[admit_slot] && (gen_q[admit_slot] == admit_o.info.job.gen)),
      clk_i, rst_ni)
  `BRC_ASSERT(
      a_soft_done_once,
      !soft_done_valid || ((state_q[soft_done_slot] == JOB_QUEUED) && (gen_q[soft_done_slot] == soft_done_job.gen)),
      clk_i, rst_ni)
  `BRC_ASSERT(a_admit_not_done,
              !(admit_valid_o && soft_done_valid && (admit_slot == soft_done_slot)), clk_i, rst_ni)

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
