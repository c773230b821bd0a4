// Scheduler proof harness with soft jobs

// Immediate form for the proof tools, concurrent form for the simulators
`ifdef FORMAL
`define SOFT_CHECK(name, prop) \
  always @(posedge clk_i) begin \
    if (rst_ni) begin \
      name : assert (prop); \
    end \
  end
`define SOFT_ASSUME(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assume (prop); \
    end \
  end
`define SOFT_COVER(name, prop) \
  always @(posedge clk_i) begin \
    if (rst_ni) begin \
      name : cover (prop); \
    end \
  end
`else
`define SOFT_CHECK(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define SOFT_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define SOFT_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

module brc_sched_soft_formal
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS   = 4,
    parameter int STREAMS_USED = 2,
    parameter int WORDS_MAX    = 3
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    input logic                       slot_take_i,
    input brc_word_desc_t             slot_desc_i,
    input logic                       word_end_i,
    input brc_job_tag_t               word_end_job_i,
    input time_t                      word_end_time_i,
    input logic                       verdict_valid_i,
    input brc_verdict_t               verdict_i,
    input logic                       rel_ready_i,
    input logic                       out_done_i,
    input logic           [JOB_W-1:0] out_done_slot_i,

    // Soft units, free within their handshakes
    input logic             rec_done_valid_i,
    input brc_job_tag_t     rec_done_job_i,
    input logic             reenc_start_ready_i,
    input logic             reenc_done_valid_i,
    input brc_job_tag_t     reenc_done_job_i,
    input logic             interp_load_free_i,
    input logic             interp_start_ready_i,
    input logic             interp_done_valid_i,
    input brc_job_tag_t     interp_done_job_i,
    input logic             dec_valid_i,
    input brc_decision_t    dec_i,
    input logic             corr_start_ready_i,
    input logic             corr_result_valid_i,
    input brc_corr_result_t corr_result_i,
    input logic             commit_done_valid_i,
    input brc_commit_done_t commit_done_i
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SEQ_W = $clog2(OBUF_SLOTS + 1) + 1;
  localparam int INDEX_W = (STREAMS_USED > 1) ? $clog2(STREAMS_USED) : 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [INDEX_W-1:0] index_t;

  // Life of a slot as seen at the ports
  typedef enum logic [2:0] {
    SHADOW_FREE     = 3'd0,
    SHADOW_TAKEN    = 3'd1,
    SHADOW_ENDED    = 3'd2,
    SHADOW_JUDGED   = 3'd3,
    SHADOW_SOFT     = 3'd4,
    SHADOW_FINAL    = 3'd5,
    SHADOW_RELEASED = 3'd6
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
  logic           admit_valid;
  brc_admit_t     admit;
  logic           reenc_start_valid;
  brc_soft_job_t  reenc_start;
  logic           interp_start_valid;
  brc_soft_job_t  interp_start;
  logic           dec_ready;
  logic           corr_start_valid;
  brc_soft_job_t  corr_start;
  logic           commit_go;
  brc_job_tag_t   commit_job;
  logic           abort_valid;
  brc_job_tag_t   abort_job;

  brc_sched #(
      .OBUF_SLOTS(OBUF_SLOTS),
      .SOFT_EN   (1'b1),
      .RESERVE   (1)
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
      .admit_valid_o         (admit_valid),
      .admit_o               (admit),
      .rec_done_valid_i      (rec_done_valid_i),
      .rec_done_job_i        (rec_done_job_i),
      .reenc_start_valid_o   (reenc_start_valid),
      .reenc_start_o         (reenc_start),
      .reenc_start_ready_i   (reenc_start_ready_i),
      .reenc_done_valid_i    (reenc_done_valid_i),
      .reenc_done_job_i      (reenc_done_job_i),
      .interp_load_free_i    (interp_load_free_i),
      .interp_start_valid_o  (interp_start_valid),
      .interp_start_o        (interp_start),
      .interp_start_ready_i  (interp_start_ready_i),
      .interp_done_valid_i   (interp_done_valid_i),
      .interp_done_job_i     (interp_done_job_i),
      .dec_valid_i           (dec_valid_i),
      .dec_i                 (dec_i),
      .dec_ready_o           (dec_ready),
      .corr_start_valid_o    (corr_start_valid),
      .corr_start_o          (corr_start),
      .corr_start_ready_i    (corr_start_ready_i),
      .corr_result_valid_i   (corr_result_valid_i),
      .corr_result_i         (corr_result_i),
      .commit_go_o           (commit_go),
      .commit_job_o          (commit_job),
      .commit_done_valid_i   (commit_done_valid_i),
      .commit_done_i         (commit_done_i),
      .abort_valid_o         (abort_valid),
      .abort_job_o           (abort_job)
  );

  logic unused_outputs;
  assign unused_outputs = ^{record_valid, record, final_evt, reenc_start, interp_start,
                            corr_start, admit.info.rec};

  // -------------------------------------------------------------------------
  // Shadow of the slots and of the soft units

  shadow_state_e                  state_q           [  OBUF_SLOTS];
  brc_job_tag_t                   job_q             [  OBUF_SLOTS];
  logic          [  STREAM_W-1:0] stream_q          [  OBUF_SLOTS];
  seq_t                           seq_q             [  OBUF_SLOTS];
  logic          [OBUF_SLOTS-1:0] admitted_q;
  seq_t                           alloc_seq_q       [STREAMS_USED];
  seq_t                           release_seq_q     [STREAMS_USED];
  logic                           verdict_gap_q     [           3];

  // Units holding a job, by slot
  logic          [OBUF_SLOTS-1:0] sel_q;
  logic          [OBUF_SLOTS-1:0] reenc_q;
  logic          [OBUF_SLOTS-1:0] engine_q;
  logic          [OBUF_SLOTS-1:0] psel_q;
  logic          [OBUF_SLOTS-1:0] corr_q;
  logic          [OBUF_SLOTS-1:0] corr_go_q;
  logic          [OBUF_SLOTS-1:0] commit_q;
  logic                           dec_held_q;
  brc_decision_t                  dec_prev_q;
  logic                           end_last_q;
  logic          [           3:0] words_q;
  logic                           take_last_q;
  slot_t                          take_last_slot_q;

  slot_t                          take_slot;
  slot_t                          end_slot;
  slot_t                          verdict_slot;
  slot_t                          done_slot;
  slot_t                          offer_slot;
  slot_t                          admit_slot;
  slot_t                          soft_done_slot;
  slot_t                          abort_slot;
  slot_t                          rec_slot;
  slot_t                          reenc_start_slot;
  slot_t                          reenc_done_slot;
  slot_t                          interp_start_slot;
  slot_t                          interp_done_slot;
  slot_t                          dec_slot;
  slot_t                          corr_start_slot;
  slot_t                          result_slot;
  slot_t                          commit_go_slot;
  slot_t                          commit_done_slot;
  logic                           rel_fire;
  logic                           candidate;

  assign take_slot         = slot_tag.id[SLOT_W-1:0];
  assign end_slot          = word_end_job_i.id[SLOT_W-1:0];
  assign verdict_slot      = verdict_i.job.id[SLOT_W-1:0];
  assign done_slot         = out_done_slot_i[SLOT_W-1:0];
  assign offer_slot        = rel.slot[SLOT_W-1:0];
  assign admit_slot        = admit.info.job.id[SLOT_W-1:0];
  assign soft_done_slot    = u_dut.soft_done_job.id[SLOT_W-1:0];
  assign abort_slot        = abort_job.id[SLOT_W-1:0];
  assign rec_slot          = rec_done_job_i.id[SLOT_W-1:0];
  assign reenc_start_slot  = reenc_start.job.id[SLOT_W-1:0];
  assign reenc_done_slot   = reenc_done_job_i.id[SLOT_W-1:0];
  assign interp_start_slot = interp_start.job.id[SLOT_W-1:0];
  assign interp_done_slot  = interp_done_job_i.id[SLOT_W-1:0];
  assign dec_slot          = dec_i.job.id[SLOT_W-1:0];
  assign corr_start_slot   = corr_start.job.id[SLOT_W-1:0];
  assign result_slot       = corr_result_i.job.id[SLOT_W-1:0];
  assign commit_go_slot    = commit_job.id[SLOT_W-1:0];
  assign commit_done_slot  = commit_done_i.job.id[SLOT_W-1:0];
  assign rel_fire          = rel_valid && rel_ready_i;
  assign candidate         = !verdict_i.ok && (verdict_i.reason == REASON_NONE);

  // A message names a job that the sending unit holds
  function automatic logic holds(input logic [OBUF_SLOTS-1:0] unit, input brc_job_tag_t tag,
                                 input brc_job_tag_t job[OBUF_SLOTS]);
    return (tag.id < JOB_W'(OBUF_SLOTS)) && unit[tag.id[SLOT_W-1:0]]
           && (job[tag.id[SLOT_W-1:0]] == tag);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        state_q[i]  <= SHADOW_FREE;
        job_q[i]    <= '0;
        stream_q[i] <= '0;
        seq_q[i]    <= '0;
      end
      for (int s = 0; s < STREAMS_USED; s++) begin
        alloc_seq_q[s]   <= '0;
        release_seq_q[s] <= '0;
      end
      verdict_gap_q    <= '{default: 1'b0};
      admitted_q       <= '0;
      sel_q            <= '0;
      reenc_q          <= '0;
      engine_q         <= '0;
      psel_q           <= '0;
      corr_q           <= '0;
      corr_go_q        <= '0;
      commit_q         <= '0;
      dec_held_q       <= 1'b0;
      dec_prev_q       <= '0;
      end_last_q       <= 1'b0;
      words_q          <= '0;
      take_last_q      <= 1'b0;
      take_last_slot_q <= '0;
    end else begin
      end_last_q       <= word_end_i;
      take_last_q      <= slot_take_i;
      take_last_slot_q <= take_slot;
      verdict_gap_q    <= '{verdict_valid_i, verdict_gap_q[0], verdict_gap_q[1]};
      dec_held_q       <= dec_valid_i && !dec_ready && !(abort_valid && (abort_job == dec_i.job));
      dec_prev_q       <= dec_i;

      // Slots
      if (slot_take_i) begin
        words_q <= words_q + 1'b1;
        state_q[take_slot] <= SHADOW_TAKEN;
        job_q[take_slot] <= slot_tag;
        stream_q[take_slot] <= slot_desc_i.stream;
        seq_q[take_slot] <= alloc_seq_q[slot_desc_i.stream[INDEX_W-1:0]];
        admitted_q[take_slot] <= 1'b0;
        alloc_seq_q[slot_desc_i.stream[INDEX_W-1:0]] <=
            alloc_seq_q[slot_desc_i.stream[INDEX_W-1:0]] + 1'b1;
      end
      if (word_end_i) begin
        state_q[end_slot] <= SHADOW_ENDED;
      end
      if (verdict_valid_i) begin
        state_q[verdict_slot] <= candidate ? SHADOW_JUDGED : SHADOW_FINAL;
      end
      if (admit_valid) begin
        state_q[admit_slot]    <= admit.admitted ? SHADOW_SOFT : SHADOW_FINAL;
        admitted_q[admit_slot] <= admit.admitted;
        sel_q[admit_slot]      <= admit.admitted;
      end
      if (u_dut.soft_done_valid) begin
        state_q[soft_done_slot] <= SHADOW_FINAL;
      end
      if (rel_fire) begin
        state_q[offer_slot] <= SHADOW_RELEASED;
        release_seq_q[rel.side.stream[INDEX_W-1:0]] <=
            release_seq_q[rel.side.stream[INDEX_W-1:0]] + 1'b1;
      end
      if (out_done_i) begin
        state_q[done_slot] <= SHADOW_FREE;
      end

      // Soft units
      if (rec_done_valid_i) begin
        sel_q[rec_slot] <= 1'b0;
      end
      if (reenc_start_valid && reenc_start_ready_i) begin
        reenc_q[reenc_start_slot] <= 1'b1;
      end
      if (reenc_done_valid_i) begin
        reenc_q[reenc_done_slot] <= 1'b0;
      end
      if (interp_start_valid && interp_start_ready_i) begin
        engine_q[interp_start_slot] <= 1'b1;
        psel_q[interp_start_slot]   <= 1'b1;
      end
      if (interp_done_valid_i) begin
        engine_q[interp_done_slot] <= 1'b0;
      end
      if (dec_valid_i && dec_ready) begin
        psel_q[dec_slot] <= 1'b0;
      end
      if (corr_start_valid && corr_start_ready_i) begin
        corr_q[corr_start_slot] <= 1'b1;
      end
      if (corr_result_valid_i) begin
        corr_q[result_slot]    <= 1'b0;
        corr_go_q[result_slot] <= corr_result_i.ok;
      end
      if (commit_go) begin
        corr_go_q[commit_go_slot] <= 1'b0;
        commit_q[commit_go_slot]  <= 1'b1;
      end
      if (commit_done_valid_i) begin
        commit_q[commit_done_slot] <= 1'b0;
      end

      // Every unit drops an aborted job
      if (abort_valid) begin
        sel_q[abort_slot]     <= 1'b0;
        reenc_q[abort_slot]   <= 1'b0;
        engine_q[abort_slot]  <= 1'b0;
        psel_q[abort_slot]    <= 1'b0;
        corr_q[abort_slot]    <= 1'b0;
        corr_go_q[abort_slot] <= 1'b0;
      end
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

  // A few words keep the interleavings within reach of the bounded check, and 0 lifts the limit
  `SOFT_ASSUME(m_take_avail, !slot_take_i || slot_avail)
  `SOFT_ASSUME(m_take_count, !slot_take_i || (WORDS_MAX == 0) || (words_q < 4'(WORDS_MAX)))
  `SOFT_ASSUME(m_take_tag, !slot_take_i || (slot_desc_i.job == slot_tag))
  `SOFT_ASSUME(m_take_stream, !slot_take_i || (slot_desc_i.stream < STREAM_W'(STREAMS_USED)))
  `SOFT_ASSUME(
      m_end_taken,
      !word_end_i || ((word_end_job_i.id < JOB_W'(OBUF_SLOTS)) && (state_q[end_slot] == SHADOW_TAKEN) && (job_q[end_slot] == word_end_job_i) && !(take_last_q && (take_last_slot_q == end_slot))))
  `SOFT_ASSUME(m_end_spacing, !(word_end_i && end_last_q))
  `SOFT_ASSUME(
      m_verdict_ended,
      !verdict_valid_i || ((verdict_i.job.id < JOB_W'(OBUF_SLOTS)) && (state_q[verdict_slot] == SHADOW_ENDED) && (job_q[verdict_slot] == verdict_i.job)))
  `SOFT_ASSUME(m_verdict_spacing,
               !(verdict_valid_i && (verdict_gap_q[0] || verdict_gap_q[1] || verdict_gap_q[2])))
  `SOFT_ASSUME(m_verdict_rho, !verdict_valid_i || (verdict_i.erasures < ERASCNT_W'(64)))
  `SOFT_ASSUME(
      m_done_released,
      !out_done_i || ((out_done_slot_i < JOB_W'(OBUF_SLOTS)) && (state_q[done_slot] == SHADOW_RELEASED)))

  // Soft units answer only for jobs they hold, and the selector holds its decision
  `SOFT_ASSUME(m_rec_done, !rec_done_valid_i || holds(sel_q, rec_done_job_i, job_q))
  `SOFT_ASSUME(m_reenc_done, !reenc_done_valid_i || holds(reenc_q, reenc_done_job_i, job_q))
  `SOFT_ASSUME(m_interp_done, !interp_done_valid_i || holds(engine_q, interp_done_job_i, job_q))
  `SOFT_ASSUME(m_dec, !dec_valid_i || holds(psel_q, dec_i.job, job_q))
  `SOFT_ASSUME(m_dec_hold, !dec_held_q || (dec_valid_i && (dec_i == dec_prev_q)))
  `SOFT_ASSUME(m_corr_ready, !corr_start_ready_i || ((corr_q | corr_go_q | commit_q) == '0))
  `SOFT_ASSUME(m_result, !corr_result_valid_i || holds(corr_q, corr_result_i.job, job_q))
  `SOFT_ASSUME(m_commit_done, !commit_done_valid_i || holds(commit_q, commit_done_i.job, job_q))
  `SOFT_ASSUME(m_reenc_ready, !reenc_start_ready_i || (reenc_q == '0))

  // -------------------------------------------------------------------------
  // Exactly once

  `SOFT_CHECK(p_offer_free, !slot_avail || (state_q[take_slot] == SHADOW_FREE))
  `SOFT_CHECK(
      p_admit_candidate,
      !admit_valid || ((state_q[admit_slot] == SHADOW_JUDGED) && (job_q[admit_slot] == admit.info.job)))
  `SOFT_CHECK(
      p_soft_done_once,
      !u_dut.soft_done_valid || ((state_q[soft_done_slot] == SHADOW_SOFT) && (job_q[soft_done_slot] == u_dut.soft_done_job)))
  `SOFT_CHECK(
      p_abort_live,
      !abort_valid || ((state_q[abort_slot] == SHADOW_SOFT) && (job_q[abort_slot] == abort_job)))
  `SOFT_CHECK(p_commit_held, !commit_go || holds(corr_go_q, commit_job, job_q))
  `SOFT_CHECK(p_rel_final, !rel_valid || (state_q[offer_slot] == SHADOW_FINAL))
  `SOFT_CHECK(p_rel_path, !rel_valid || (rel.side.path.soft_dec == admitted_q[offer_slot]))
  `SOFT_CHECK(p_rel_tag, !rel_valid || (rel.side.stream == stream_q[offer_slot]))

  // -------------------------------------------------------------------------
  // Stream order

  `SOFT_CHECK(p_rel_order,
              !rel_valid || (seq_q[offer_slot] == release_seq_q[rel.side.stream[INDEX_W-1:0]]))

  // -------------------------------------------------------------------------
  // Reachability

  `SOFT_COVER(c_soft_release,
              rel_fire && admitted_q[offer_slot] && (rel.side.outcome == OUTCOME_CORRECTED))
  `SOFT_COVER(c_expired_release, rel_fire && (rel.side.reason == REASON_EXPIRED))
  `SOFT_COVER(c_abort, abort_valid)
  `SOFT_COVER(c_commit, commit_go)

endmodule : brc_sched_soft_formal

`undef SOFT_CHECK
`undef SOFT_ASSUME
`undef SOFT_COVER
