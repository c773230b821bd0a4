// Job scheduler

`include "brc_assert.svh"

module brc_sched
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS   = 64,
    parameter bit SOFT_EN      = 1'b1,
    parameter int RESERVE      = 4,
    parameter int P            = 8,
    parameter int SOFT_ENGINES = 2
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

    // Re-encoders
    output logic          [SOFT_ENGINES-1:0] reenc_start_valid_o,
    output brc_soft_job_t [SOFT_ENGINES-1:0] reenc_start_o,
    input  logic          [SOFT_ENGINES-1:0] reenc_start_ready_i,
    input  logic          [SOFT_ENGINES-1:0] reenc_done_valid_i,
    input  brc_job_tag_t  [SOFT_ENGINES-1:0] reenc_done_job_i,

    // Interpolators
    input  logic          [SOFT_ENGINES-1:0] interp_load_free_i,
    output logic          [SOFT_ENGINES-1:0] interp_start_valid_o,
    output brc_soft_job_t [SOFT_ENGINES-1:0] interp_start_o,
    input  logic          [SOFT_ENGINES-1:0] interp_start_ready_i,
    input  logic          [SOFT_ENGINES-1:0] interp_done_valid_i,
    input  brc_job_tag_t  [SOFT_ENGINES-1:0] interp_done_job_i,

    // Polynomial selection
    input  logic          [SOFT_ENGINES-1:0] dec_valid_i,
    input  brc_decision_t [SOFT_ENGINES-1:0] dec_i,
    output logic          [SOFT_ENGINES-1:0] dec_ready_o,

    // Correctors and commits
    output logic             [SOFT_ENGINES-1:0] corr_start_valid_o,
    output brc_soft_job_t    [SOFT_ENGINES-1:0] corr_start_o,
    input  logic             [SOFT_ENGINES-1:0] corr_start_ready_i,
    input  logic             [SOFT_ENGINES-1:0] corr_result_valid_i,
    input  brc_corr_result_t [SOFT_ENGINES-1:0] corr_result_i,
    output logic             [SOFT_ENGINES-1:0] commit_go_o,
    output brc_job_tag_t     [SOFT_ENGINES-1:0] commit_job_o,
    input  logic             [SOFT_ENGINES-1:0] commit_done_valid_i,
    input  brc_commit_done_t [SOFT_ENGINES-1:0] commit_done_i,

    // Abort of an expired job, to the engine that holds it
    output logic         [SOFT_ENGINES-1:0] abort_valid_o,
    output brc_job_tag_t [SOFT_ENGINES-1:0] abort_job_o,

    // Engines holding a job past its queue
    output logic [SOFT_ENGINES_MAX-1:0] engine_busy_o,

    // Total backlog test against the shortest deadline
    input  logic     [DEADLINE_W-1:0] dl_min_i,
    input  backlog_t                  backlog_limit_i,
    input  logic                      backlog_wait_i,
    output logic                      backlog_fits_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SLOT_CNT_W = $clog2(OBUF_SLOTS + 1);
  localparam int BEATS_W = ROWCNT_W;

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

  brc_job_state_e                  job_state           [OBUF_SLOTS];
  logic           [     GEN_W-1:0] job_gen             [OBUF_SLOTS];
  logic           [OBUF_SLOTS-1:0] job_keyed;
  logic           [OBUF_SLOTS-1:0] job_released;
  logic           [OBUF_SLOTS-1:0] job_failed;
  logic           [OBUF_SLOTS-1:0] job_soft;

  // Word data, written at allocation, end and verdict
  stream_t                         stream_q            [OBUF_SLOTS];
  logic           [     TAG_W-1:0] tag_q               [OBUF_SLOTS];
  brc_geom_t                       geom_q              [OBUF_SLOTS];
  logic                            out_parity_q        [OBUF_SLOTS];
  logic                            combined_q          [OBUF_SLOTS];
  beats_t                          beats_q             [OBUF_SLOTS];
  logic           [DEADLINE_W-1:0] deadline_q          [OBUF_SLOTS];
  brc_outcome_e                    outcome_q           [OBUF_SLOTS];
  brc_reason_e                     reason_q            [OBUF_SLOTS];
  logic           [  ERRCNT_W-1:0] err_count_q         [OBUF_SLOTS];
  logic           [  MARGIN_W-1:0] margin_q            [OBUF_SLOTS];

  // Stream lists
  slot_t                           list_head           [   STREAMS];
  logic           [SLOT_CNT_W-1:0] list_count          [   STREAMS];

  // Soft job events
  logic                            soft_done_valid;
  brc_job_tag_t                    soft_done_job;
  soft_engine_t                    soft_done_engine;
  slot_t                           soft_done_slot;
  brc_outcome_e                    soft_done_outcome;
  brc_reason_e                     soft_done_reason;
  logic           [  ERRCNT_W-1:0] soft_done_err_count;
  logic           [      TV_W-1:0] soft_done_tv_index;
  slot_t                           admit_slot;

  assign admit_slot     = admit_o.info.job.id[SLOT_W-1:0];
  assign soft_done_slot = soft_done_job.id[SLOT_W-1:0];

  // -------------------------------------------------------------------------
  // Free list

  slot_t                    offer_slot;
  logic                     reserve_low;
  logic    [SLOT_CNT_W-1:0] used_count;
  logic                     take_q;
  slot_t                    take_slot_q;
  take_t                    take_data_q;
  stream_t                  take_stream;
  slot_t                    done_slot;
  slot_t                    end_slot;

  assign done_slot  = out_done_slot_i[SLOT_W-1:0];
  assign end_slot   = word_end_job_i.id[SLOT_W-1:0];
  assign slot_tag_o = '{gen: job_gen[offer_slot], id: JOB_W'(offer_slot)};

  // Pop on allocation, push on the last output beat
  brc_sched_free #(
      .OBUF_SLOTS(OBUF_SLOTS),
      .RESERVE   (RESERVE)
  ) u_free (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pop_i        (take_q),
      .push_i       (out_done_i),
      .push_slot_i  (done_slot),
      .offer_valid_o(slot_avail_o),
      .offer_slot_o (offer_slot),
      .reserve_low_o(reserve_low),
      .used_count_o (used_count)
  );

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

  // A verdict that needs no admission decision rides the admission pipeline beside the
  // candidates and finishes in the cycle a refused candidate would, so the hard-path
  // latency stays the same whatever the verdict.
  logic         pass_final;
  brc_job_tag_t pass_job;
  slot_t        pass_slot;

  assign pass_slot = pass_job.id[SLOT_W-1:0];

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
  logic         [   STREAMS-1:0] order_before  [   STREAMS];
  backlog_t                      stream_rem    [   STREAMS];
  logic         [   STREAMS-1:0] listed;
  time_t                         slot_guard_gap[OBUF_SLOTS];
  logic         [     JOB_W-1:0] keyed_job;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      listed[s] = (list_count[s] != '0);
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
      .head_i          (list_head),
      .listed_i        (listed),
      .leave_valid_i   (rel_fire),
      .leave_stream_i  (rel_stream),
      .leave_beats_i   (rel_beats_q),
      .free_valid_i    (out_done_i),
      .free_slot_i     (done_slot),
      .keyed_valid_o   (keyed_valid),
      .keyed_job_o     (keyed_job),
      .ug_o            (urgency_g),
      .before_o        (order_before),
      .rem_o           (stream_rem),
      .eligible_i      (eligible),
      .winner_o        (winner)
  );

  // Find eligible stream heads
  always_comb begin
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      release_ok[i] = (job_state[i] == JOB_FINAL) && job_keyed[i] && !job_released[i];
    end
    for (int s = 0; s < STREAMS; s++) begin
      eligible[s] = (list_count[s] != '0) && release_ok[list_head[s]];
    end
  end

  // Take the winner's head
  always_comb begin
    chosen_slot   = '0;
    chosen_stream = '0;
    for (int s = 0; s < STREAMS; s++) begin
      if (winner[s]) begin
        chosen_slot   = chosen_slot | list_head[s];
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
    rel_d.side.margin    = margin_q[chosen_slot];
    rel_d.side.err_count = err_count_q[chosen_slot];
    rel_d.side.path      = '{combined: combined_q[chosen_slot], soft_dec: job_soft[chosen_slot]};
    rel_d.side.reason    = reason_q[chosen_slot];
    rel_d.side.outcome   = outcome_q[chosen_slot];
    rel_d.side.tag       = tag_q[chosen_slot];
    rel_d.side.stream    = chosen_stream;
  end

  // Offer the winner in every cycle until the output takes it, so that a word whose stream has
  // become more urgent meanwhile goes first. Only the word that the output has started is ahead
  // of it then, which is what EXPIRE_GUARD allows for. After a transfer the register is empty for
  // a cycle, which skips the released head.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_q       <= '0;
      rel_beats_q <= '0;
    end else if (!rel_valid_q || !rel_ready_i) begin
      rel_valid_q <= (winner != '0);
      rel_q       <= rel_d;
      rel_beats_q <= beats_q[chosen_slot];
    end else begin
      rel_valid_q <= 1'b0;
    end
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_o       = rel_q;

  // -------------------------------------------------------------------------
  // Job table and stream list update

  brc_sched_table #(
      .OBUF_SLOTS(OBUF_SLOTS)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .take_valid_i     (take_q),
      .take_slot_i      (take_slot_q),
      .take_stream_i    (take_stream),
      .end_valid_i      (word_end_i),
      .end_slot_i       (end_slot),
      .keyed_valid_i    (keyed_valid),
      .keyed_slot_i     (keyed_job[SLOT_W-1:0]),
      .verdict_valid_i  (verdict_valid_i),
      .verdict_slot_i   (verdict_slot),
      .verdict_state_i  (verdict_state),
      .verdict_failed_i (!verdict_i.ok),
      .final_valid_i    (pass_final),
      .final_slot_i     (pass_slot),
      .admit_valid_i    (admit_valid_o),
      .admit_slot_i     (admit_slot),
      .admit_admitted_i (admit_o.admitted),
      .soft_done_valid_i(soft_done_valid),
      .soft_done_slot_i (soft_done_slot),
      .rel_valid_i      (rel_fire),
      .rel_slot_i       (rel_slot),
      .rel_stream_i     (rel_stream),
      .done_valid_i     (out_done_i),
      .done_slot_i      (done_slot),
      .state_o          (job_state),
      .gen_o            (job_gen),
      .keyed_o          (job_keyed),
      .released_o       (job_released),
      .failed_o         (job_failed),
      .soft_o           (job_soft),
      .head_o           (list_head),
      .count_o          (list_count)
  );

  // The profile number is not needed once the snapshot is taken
  logic unused_profile_id;
  assign unused_profile_id = ^slot_desc_i.profile_id;

  // Slot numbers above a small store are checked, not decoded
  if (SLOT_W < JOB_W) begin : g_narrow_slots
    logic unused_slot_bits;
    assign unused_slot_bits = ^{out_done_slot_i[JOB_W-1:SLOT_W], word_end_job_i.id[JOB_W-1:SLOT_W],
                                verdict_i.job.id[JOB_W-1:SLOT_W], keyed_job[JOB_W-1:SLOT_W], retain_job_i.id[JOB_W-1:SLOT_W],
                                pass_job.id[JOB_W-1:SLOT_W]};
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
    if (verdict_valid_i) begin
      outcome_q[verdict_slot]   <= verdict_outcome;
      reason_q[verdict_slot]    <= verdict_reason;
      err_count_q[verdict_slot] <= verdict_i.err_count;
      margin_q[verdict_slot]    <= verdict_i.margin;
    end
    if (soft_done_valid) begin
      outcome_q[soft_done_slot]   <= soft_done_outcome;
      reason_q[soft_done_slot]    <= soft_done_reason;
      err_count_q[soft_done_slot] <= soft_done_err_count;
    end
  end

  // -------------------------------------------------------------------------
  // Completion record and final event

  slot_t retain_slot_id;

  assign retain_slot_id         = retain_job_i.id[SLOT_W-1:0];
  assign soft_final_valid_o     = soft_done_valid;
  assign soft_final_job_o       = soft_done_job;
  assign soft_final_corrected_o = (soft_done_outcome == OUTCOME_CORRECTED);

  brc_sched_record #(
      .OBUF_SLOTS(OBUF_SLOTS),
      .SOFT_EN   (SOFT_EN)
  ) u_record (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .time_i              (time_i),
      .take_valid_i        (take_q),
      .take_slot_i         (take_slot_q),
      .end_valid_i         (word_end_i),
      .end_slot_i          (end_slot),
      .end_time_i          (word_end_time_i),
      .verdict_valid_i     (verdict_valid_i),
      .verdict_slot_i      (verdict_slot),
      .verdict_erasures_i  (verdict_i.erasures),
      .soft_done_valid_i   (soft_done_valid),
      .soft_done_slot_i    (soft_done_slot),
      .soft_done_engine_i  (soft_done_engine),
      .soft_done_tv_index_i(soft_done_tv_index),
      .retain_valid_i      (retain_valid_i),
      .retain_word_i       (retain_slot_id),
      .retain_slot_i       (retain_slot_i),
      .slot_stream_i       (stream_q),
      .slot_tag_i          (tag_q),
      .slot_outcome_i      (outcome_q),
      .slot_reason_i       (reason_q),
      .slot_err_count_i    (err_count_q),
      .slot_margin_i       (margin_q),
      .slot_combined_i     (combined_q),
      .slot_soft_i         (job_soft),
      .slot_failed_i       (job_failed),
      .done_valid_i        (out_done_i),
      .done_slot_i         (done_slot),
      .record_valid_o      (record_valid_o),
      .record_o            (record_o),
      .final_evt_o         (final_evt_o)
  );

  // -------------------------------------------------------------------------
  // Soft jobs

  if (SOFT_EN) begin : g_soft
    logic                         cand_valid;
    brc_job_tag_t                 cand_job;
    stream_t                      cand_stream;
    brc_geom_t                    cand_geom;
    logic         [ERASCNT_W-1:0] cand_rho;
    logic                         cand_soft_en;
    logic         [    ETA_W-1:0] cand_eta;
    logic         [ BUDGET_W-1:0] cand_budget;
    rel_t                         cand_rel_keep;
    rel_t                         cand_rel_fix;
    logic                         pass_valid;

    // Register the candidate with its word data
    brc_sched_candidate #(
        .OBUF_SLOTS(OBUF_SLOTS)
    ) u_candidate (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .slot_take_i        (slot_take_i),
        .take_soft_en_i     (slot_desc_i.profile.soft_en),
        .take_eta_i         (slot_desc_i.profile.eta),
        .take_budget_i      (slot_desc_i.profile.soft_budget),
        .take_deadline_i    (slot_desc_i.profile.deadline),
        .take_guard_i       (slot_desc_i.profile.expire_guard),
        .take_rel_keep_i    (slot_desc_i.profile.rel.soft_keep),
        .take_rel_fix_i     (slot_desc_i.profile.rel.soft_fix),
        .take_valid_i       (take_q),
        .take_slot_i        (take_slot_q),
        .verdict_valid_i    (verdict_valid_i),
        .verdict_candidate_i(candidate),
        .verdict_i          (verdict_i),
        .verdict_slot_i     (verdict_slot),
        .verdict_stream_i   (stream_q[verdict_slot]),
        .verdict_geom_i     (geom_q[verdict_slot]),
        .guard_gap_o        (slot_guard_gap),
        .cand_valid_o       (cand_valid),
        .cand_job_o         (cand_job),
        .cand_stream_o      (cand_stream),
        .cand_geom_o        (cand_geom),
        .cand_rho_o         (cand_rho),
        .cand_soft_en_o     (cand_soft_en),
        .cand_eta_o         (cand_eta),
        .cand_budget_o      (cand_budget),
        .cand_rel_keep_o    (cand_rel_keep),
        .cand_rel_fix_o     (cand_rel_fix),
        .pass_valid_o       (pass_valid)
    );

    // Mark the words whose window is above the shortest deadline
    logic [OBUF_SLOTS-1:0] slot_busy;
    logic                  long_word;

    always_comb begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        slot_busy[i] = (job_state[i] != JOB_FREE);
      end
    end

    brc_sched_long #(
        .OBUF_SLOTS(OBUF_SLOTS)
    ) u_long (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .dl_min_i     (dl_min_i),
        .take_valid_i (take_q),
        .take_slot_i  (take_slot_q),
        .take_window_i(take_data_q.deadline),
        .window_i     (deadline_q),
        .busy_i       (slot_busy),
        .long_o       (long_word)
    );

    brc_sched_soft #(
        .OBUF_SLOTS  (OBUF_SLOTS),
        .P           (P),
        .SOFT_ENGINES(SOFT_ENGINES)
    ) u_soft (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .time_i              (time_i),
        .cand_valid_i        (cand_valid),
        .cand_job_i          (cand_job),
        .cand_stream_i       (cand_stream),
        .cand_geom_i         (cand_geom),
        .cand_rho_i          (cand_rho),
        .cand_soft_en_i      (cand_soft_en),
        .cand_eta_i          (cand_eta),
        .cand_budget_i       (cand_budget),
        .cand_rel_keep_i     (cand_rel_keep),
        .cand_rel_fix_i      (cand_rel_fix),
        .pass_valid_i        (pass_valid),
        .pass_job_i          (cand_job),
        .ug_i                (urgency_g),
        .before_i            (order_before),
        .rem_i               (stream_rem),
        .backlog_long_i      (long_word),
        .backlog_wait_i      (backlog_wait_i),
        .backlog_limit_i     (backlog_limit_i),
        .backlog_fits_o      (backlog_fits_o),
        .reserve_low_i       (reserve_low),
        .slot_freed_i        (out_done_i),
        .slot_freed_slot_i   (out_done_slot_i),
        .admit_valid_o       (admit_valid_o),
        .admit_o             (admit_o),
        .pass_valid_o        (pass_final),
        .pass_job_o          (pass_job),
        .done_valid_o        (soft_done_valid),
        .done_job_o          (soft_done_job),
        .done_engine_o       (soft_done_engine),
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
        .abort_job_o         (abort_job_o),
        .engine_busy_o       (engine_busy_o)
    );

  end else begin : g_hard
    for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_slot
      assign slot_guard_gap[i] = '0;
    end
    assign pass_final           = 1'b0;
    assign pass_job             = '0;
    assign soft_done_valid      = 1'b0;
    assign soft_done_job        = '0;
    assign soft_done_engine     = '0;
    assign soft_done_outcome    = OUTCOME_UNCORRECTABLE;
    assign soft_done_reason     = REASON_NONE;
    assign soft_done_err_count  = '0;
    assign soft_done_tv_index   = '0;
    assign admit_valid_o        = 1'b0;
    assign admit_o              = '0;
    assign reenc_start_valid_o  = '0;
    assign reenc_start_o        = '0;
    assign interp_start_valid_o = '0;
    assign interp_start_o       = '0;
    assign dec_ready_o          = '0;
    assign corr_start_valid_o   = '0;
    assign corr_start_o         = '0;
    assign commit_go_o          = '0;
    assign commit_job_o         = '0;
    assign abort_valid_o        = '0;
    assign abort_job_o          = '0;
    assign engine_busy_o        = '0;

    // Without soft jobs nothing holds a backlog, so the test is off and the total always fits
    assign backlog_fits_o       = 1'b1;

    // The soft ports are idle in a hard-only build
    logic unused_soft;
    assign unused_soft = ^{rec_done_valid_i, rec_done_job_i, reenc_start_ready_i,
                           reenc_done_valid_i, reenc_done_job_i, interp_load_free_i,
                           interp_start_ready_i, interp_done_valid_i, interp_done_job_i,
                           dec_valid_i, dec_i, corr_start_ready_i, corr_result_valid_i,
                           corr_result_i, commit_done_valid_i, commit_done_i, reserve_low,
                           urgency_g[0], order_before[0], stream_rem[0], dl_min_i,
                           backlog_limit_i, backlog_wait_i};
  end

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  logic last_word;
  assign last_word = (list_count[rel_stream] == SLOT_CNT_W'(1));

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
      busy_slots = busy_slots + SLOT_CNT_W'(job_state[i] != JOB_FREE);
    end
  end

  // Allocation
  `BRC_ASSERT(a_take_avail, !slot_take_i || slot_avail_o, clk_i, rst_ni)
  `BRC_ASSERT(a_take_tag, !slot_take_i || (slot_desc_i.job == slot_tag_o), clk_i, rst_ni)
  `BRC_ASSERT(a_take_not_done, !(take_q && out_done_i && (take_slot_q == done_slot)), clk_i, rst_ni)
  `BRC_ASSERT(a_offer_free, !slot_avail_o || (job_state[offer_slot] == JOB_FREE), clk_i, rst_ni)
  `BRC_ASSERT(a_offer_not_taken, !(slot_avail_o && take_q) || (offer_slot != take_slot_q), clk_i,
              rst_ni)
  `BRC_ASSERT(a_slot_busy, busy_slots == used_count, clk_i, rst_ni)

  // Retention names a word that has had its verdict
  `BRC_ASSERT(
      a_retain_live,
      !retain_valid_i || ((job_state[retain_slot_id] != JOB_FREE) && (job_gen[retain_slot_id] == retain_job_i.gen) && job_failed[retain_slot_id]),
      clk_i, rst_ni)

  // Retention comes before the release, so the record never misses it
  `BRC_ASSERT(a_retain_unreleased, !retain_valid_i || !job_released[retain_slot_id], clk_i, rst_ni)

  // Word end and verdict
  `BRC_ASSERT(a_end_gen, !word_end_i || (job_gen[end_slot] == word_end_job_i.gen), clk_i, rst_ni)
  `BRC_ASSERT(a_verdict_gen, !verdict_valid_i || (job_gen[verdict_slot] == verdict_i.job.gen),
              clk_i, rst_ni)

  // Only a word that passed the hard verdict has a margin, and a soft result keeps it at zero
  `BRC_ASSERT(a_verdict_margin, !verdict_valid_i || verdict_i.ok || (verdict_i.margin == '0),
              clk_i, rst_ni)

  // Release
  `BRC_ASSERT(a_rel_order, !rel_fire || (slot_seq_q[rel_slot] == release_seq_q[rel_stream]), clk_i,
              rst_ni)
  `BRC_ASSERT(a_rel_hold, !rel_held_q || rel_valid_o, clk_i, rst_ni)

  // A held offer gives way only to another stream's word
  `BRC_ASSERT(a_rel_give_way,
              !rel_held_q || (rel_o == rel_prev_q) || (rel_o.side.stream != rel_prev_q.side.stream),
              clk_i, rst_ni)
  `BRC_COVER(c_rel_give_way, rel_held_q && (rel_o != rel_prev_q), clk_i, rst_ni)

  // Output done
  `BRC_ASSERT(a_done_not_rel, !(out_done_i && rel_fire && (rel_slot == done_slot)), clk_i, rst_ni)

  // Soft admission and completion
  `BRC_ASSERT(
      a_admit_waiting,
      !admit_valid_o || ((job_state[admit_slot] == JOB_HARD) && job_failed[admit_slot] && (job_gen[admit_slot] == admit_o.info.job.gen)),
      clk_i, rst_ni)
  `BRC_ASSERT(
      a_pass_waiting,
      !pass_final || ((job_state[pass_slot] == JOB_HARD) && (job_gen[pass_slot] == pass_job.gen)),
      clk_i, rst_ni)
  `BRC_ASSERT(
      a_soft_done_once,
      !soft_done_valid || ((job_state[soft_done_slot] == JOB_QUEUED) && (job_gen[soft_done_slot] == soft_done_job.gen)),
      clk_i, rst_ni)
  `BRC_ASSERT(a_admit_not_done,
              !(admit_valid_o && soft_done_valid && (admit_slot == soft_done_slot)), clk_i, rst_ni)

  `BRC_COVER(c_reserve_low, reserve_low && take_q, clk_i, rst_ni)
  `BRC_COVER(c_take_on_release, take_q && rel_fire && (take_stream == rel_stream) && last_word,
             clk_i, rst_ni)
  `BRC_COVER(c_take_back_to_back, take_q && slot_take_i, clk_i, rst_ni)
  `BRC_COVER(c_rel_backpressure, rel_valid_o && !rel_ready_i, clk_i, rst_ni)
  `BRC_COVER(c_all_busy, !slot_avail_o, clk_i, rst_ni)
  `BRC_COVER(c_rel_margin, rel_fire && (rel_o.side.margin != '0), clk_i, rst_ni)

  // Checks that the proof tools do not read
`ifndef FORMAL
  `BRC_ASSERT(a_rel_stream, !rel_fire || (stream_q[rel_slot] == rel_stream), clk_i, rst_ni)
  `BRC_ASSERT(
      a_rel_head,
      !rel_valid_o || ((list_count[rel_stream] != '0) && (list_head[rel_stream] == rel_slot) && release_ok[rel_slot]),
      clk_i, rst_ni)

  `BRC_ASSERT_KNOWN(a_take_known, slot_take_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_end_known, word_end_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_verdict_known, verdict_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ready_known, rel_ready_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, out_done_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rel_valid_known, rel_valid_o, clk_i, rst_ni)
`endif
`endif

endmodule : brc_sched
