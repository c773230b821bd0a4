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

// Design state read by the invariants
`define SCHED u_dut
`define TABLE u_dut.u_table
`define FREE u_dut.u_free
`define URGENCY u_dut.u_urgency
`define CAND u_dut.g_soft.u_candidate
`define SOFT u_dut.g_soft.u_soft
`define ADMIT u_dut.g_soft.u_soft.u_admit
`define ENGINE(k) u_dut.g_soft.u_soft.g_engine[k].u_engine

module brc_sched_soft_formal
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS     = 4,
    parameter int STREAMS_USED   = 2,
    parameter int SOFT_ENGINES   = 2,
    parameter int WORDS_MAX      = 0,
    parameter int PROGRESS_BOUND = 11,
    parameter int LEAVE_BOUND    = 8,
    parameter bit CHECK_PROGRESS = 1'b1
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

    // Soft units, free within their handshakes: the shared record, then each engine's units
    input logic                                rec_done_valid_i,
    input brc_job_tag_t                        rec_done_job_i,
    input logic             [SOFT_ENGINES-1:0] reenc_start_ready_i,
    input logic             [SOFT_ENGINES-1:0] reenc_done_valid_i,
    input brc_job_tag_t     [SOFT_ENGINES-1:0] reenc_done_job_i,
    input logic             [SOFT_ENGINES-1:0] interp_load_free_i,
    input logic             [SOFT_ENGINES-1:0] interp_start_ready_i,
    input logic             [SOFT_ENGINES-1:0] interp_done_valid_i,
    input brc_job_tag_t     [SOFT_ENGINES-1:0] interp_done_job_i,
    input logic             [SOFT_ENGINES-1:0] dec_valid_i,
    input brc_decision_t    [SOFT_ENGINES-1:0] dec_i,
    input logic             [SOFT_ENGINES-1:0] corr_start_ready_i,
    input logic             [SOFT_ENGINES-1:0] corr_result_valid_i,
    input brc_corr_result_t [SOFT_ENGINES-1:0] corr_result_i,
    input logic             [SOFT_ENGINES-1:0] commit_done_valid_i,
    input brc_commit_done_t [SOFT_ENGINES-1:0] commit_done_i,

    // Shortest deadline, backlog limit and APPLY wait, free in every cycle
    input logic     [DEADLINE_W-1:0] dl_min_i,
    input backlog_t                  backlog_limit_i,
    input logic                      backlog_wait_i
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam int SLOT_CNT_W = $clog2(OBUF_SLOTS + 1);
  localparam int SEQ_W = SLOT_CNT_W + 1;
  localparam int INDEX_W = (STREAMS_USED > 1) ? $clog2(STREAMS_USED) : 1;
  localparam int ENTRIES = soft_entries(SOFT_ENGINES);
  localparam int WAIT_W = $clog2(PROGRESS_BOUND + 1);
  localparam int LEAVE_W = $clog2(LEAVE_BOUND + 1);
  localparam int AGE_W = 3;

  // Shortest re-encoding and shortest spacing of interpolator starts
  localparam int REENC_MIN = 4;
  localparam int GO_SETTLE = 4;
  localparam logic [SLOT_CNT_W-1:0] SLOTS_ALL = SLOT_CNT_W'(OBUF_SLOTS);
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(PROGRESS_BOUND);
  localparam logic [LEAVE_W-1:0] LEAVE_LIMIT = LEAVE_W'(LEAVE_BOUND);

  // Cycles from a verdict to its admission decision
  localparam logic [AGE_W-1:0] DECIDE_AGE = AGE_W'(ADMIT_STAGES + 1);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [OBUF_SLOTS-1:0] slots_t;
  typedef logic [ENTRIES-1:0] entries_t;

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

  logic                                  slot_avail;
  brc_job_tag_t                          slot_tag;
  logic                                  rel_valid;
  brc_release_t                          rel;
  logic                                  record_valid;
  brc_record_t                           record;
  brc_final_evt_t                        final_evt;
  logic                                  final_valid;
  brc_job_tag_t                          final_job;
  logic                                  final_corrected;
  logic                                  admit_valid;
  brc_admit_t                            admit;
  logic           [    SOFT_ENGINES-1:0] reenc_start_valid;
  brc_soft_job_t  [    SOFT_ENGINES-1:0] reenc_start;
  logic           [    SOFT_ENGINES-1:0] interp_start_valid;
  brc_soft_job_t  [    SOFT_ENGINES-1:0] interp_start;
  logic           [    SOFT_ENGINES-1:0] dec_ready;
  logic           [    SOFT_ENGINES-1:0] corr_start_valid;
  brc_soft_job_t  [    SOFT_ENGINES-1:0] corr_start;
  logic           [    SOFT_ENGINES-1:0] commit_go;
  brc_job_tag_t   [    SOFT_ENGINES-1:0] commit_job;
  logic           [    SOFT_ENGINES-1:0] abort_valid;
  brc_job_tag_t   [    SOFT_ENGINES-1:0] abort_job;
  logic           [SOFT_ENGINES_MAX-1:0] engine_busy;
  logic                                  backlog_fits;

  brc_sched #(
      .OBUF_SLOTS  (OBUF_SLOTS),
      .SOFT_EN     (1'b1),
      .RESERVE     (1),
      .SOFT_ENGINES(SOFT_ENGINES)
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
      .soft_final_valid_o    (final_valid),
      .soft_final_job_o      (final_job),
      .soft_final_corrected_o(final_corrected),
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
      .abort_job_o           (abort_job),
      .engine_busy_o         (engine_busy),
      .dl_min_i              (dl_min_i),
      .backlog_limit_i       (backlog_limit_i),
      .backlog_wait_i        (backlog_wait_i),
      .backlog_fits_o        (backlog_fits)
  );

  logic unused_outputs;
  assign unused_outputs = ^{record_valid, record, final_evt, reenc_start, interp_start, corr_start,
                            admit.info.rec, engine_busy, backlog_fits};

  // -------------------------------------------------------------------------
  // Shadow of the slots

  shadow_state_e                state_q          [  OBUF_SLOTS];
  brc_job_tag_t                 job_q            [  OBUF_SLOTS];
  logic          [STREAM_W-1:0] stream_q         [  OBUF_SLOTS];
  seq_t                         seq_q            [  OBUF_SLOTS];
  slots_t                       used_q;
  logic          [   AGE_W-1:0] age_q            [  OBUF_SLOTS];
  slots_t                       cand_q;
  slots_t                       admitted_q;
  brc_outcome_e                 hard_outcome_q   [  OBUF_SLOTS];
  brc_reason_e                  hard_reason_q    [  OBUF_SLOTS];
  logic          [ERRCNT_W-1:0] err_count_q      [  OBUF_SLOTS];
  seq_t                         alloc_seq_q      [STREAMS_USED];
  seq_t                         release_seq_q    [STREAMS_USED];
  logic          [         2:0] verdict_gap_q;
  logic                         end_last_q;
  logic          [         3:0] words_q;
  logic                         take_last_q;
  slot_t                        take_last_slot_q;
  logic                         hold_q;
  brc_release_t                 hold_rel_q;
  logic                         fire_last_q;
  logic          [  WAIT_W-1:0] wait_q           [  OBUF_SLOTS];

  // Soft job history: engine bound at admission, answers taken, expiry seen, commit granted
  // and ended
  soft_engine_t                 bound_q          [  OBUF_SLOTS];
  slots_t                       failed_q;
  slots_t                       expired_q;
  slots_t                       committed_q;
  slots_t                       commit_ended_q;
  slots_t                       integrity_q;
  logic          [ LEAVE_W-1:0] leave_q          [  OBUF_SLOTS];

  // Admission order of the soft jobs: bit j of row i is set when job j was admitted before i
  slots_t                       first_q          [  OBUF_SLOTS];

  // Soft units holding a job, and units whose job was aborted in the last cycle. The selector's
  // record is shared, every other unit is one per engine.
  slots_t                       sel_q;
  slots_t                       sel_stale_q;
  slots_t                       reenc_q          [SOFT_ENGINES];
  slots_t                       psel_q           [SOFT_ENGINES];
  slots_t                       corr_q           [SOFT_ENGINES];
  slots_t                       corr_go_q        [SOFT_ENGINES];
  slots_t                       commit_q         [SOFT_ENGINES];
  slots_t                       reenc_stale_q    [SOFT_ENGINES];
  slots_t                       psel_stale_q     [SOFT_ENGINES];
  slots_t                       corr_stale_q     [SOFT_ENGINES];
  logic          [ERRCNT_W-1:0] result_count_q   [  OBUF_SLOTS];
  logic                         dec_held_q       [SOFT_ENGINES];
  brc_decision_t                dec_prev_q       [SOFT_ENGINES];
  logic          [         2:0] reenc_age_q      [SOFT_ENGINES];
  slots_t                       before_q         [  OBUF_SLOTS];
  logic          [         2:0] go_gap_q         [SOFT_ENGINES];

  // The same units over both engines
  slots_t                       reenc_all;
  slots_t                       psel_all;
  slots_t                       corr_all;
  slots_t                       corr_go_all;
  slots_t                       commit_all;
  slots_t                       reenc_stale_all;
  slots_t                       psel_stale_all;
  slots_t                       corr_stale_all;

  always_comb begin
    reenc_all       = '0;
    psel_all        = '0;
    corr_all        = '0;
    corr_go_all     = '0;
    commit_all      = '0;
    reenc_stale_all = '0;
    psel_stale_all  = '0;
    corr_stale_all  = '0;
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      reenc_all       = reenc_all | reenc_q[k];
      psel_all        = psel_all | psel_q[k];
      corr_all        = corr_all | corr_q[k];
      corr_go_all     = corr_go_all | corr_go_q[k];
      commit_all      = commit_all | commit_q[k];
      reenc_stale_all = reenc_stale_all | reenc_stale_q[k];
      psel_stale_all  = psel_stale_all | psel_stale_q[k];
      corr_stale_all  = corr_stale_all | corr_stale_q[k];
    end
  end

  slot_t        take_slot;
  slot_t        end_slot;
  slot_t        verdict_slot;
  slot_t        done_slot;
  slot_t        offer_slot;
  slot_t        admit_slot;
  slot_t        final_slot;
  slot_t        rec_slot;
  slot_t        abort_slot       [SOFT_ENGINES];
  slot_t        reenc_start_slot [SOFT_ENGINES];
  slot_t        reenc_done_slot  [SOFT_ENGINES];
  slot_t        interp_start_slot[SOFT_ENGINES];
  slot_t        dec_slot         [SOFT_ENGINES];
  slot_t        corr_start_slot  [SOFT_ENGINES];
  slot_t        result_slot      [SOFT_ENGINES];
  slot_t        commit_go_slot   [SOFT_ENGINES];
  slot_t        commit_done_slot [SOFT_ENGINES];
  index_t       take_index;
  index_t       offer_index;
  logic         rel_fire;
  logic         candidate;
  brc_outcome_e verdict_outcome;
  brc_reason_e  verdict_reason;

  assign take_slot    = slot_tag.id[SLOT_W-1:0];
  assign end_slot     = word_end_job_i.id[SLOT_W-1:0];
  assign verdict_slot = verdict_i.job.id[SLOT_W-1:0];
  assign done_slot    = out_done_slot_i[SLOT_W-1:0];
  assign offer_slot   = rel.slot[SLOT_W-1:0];
  assign admit_slot   = admit.info.job.id[SLOT_W-1:0];
  assign final_slot   = final_job.id[SLOT_W-1:0];
  assign rec_slot     = rec_done_job_i.id[SLOT_W-1:0];
  assign take_index   = slot_desc_i.stream[INDEX_W-1:0];
  assign offer_index  = rel.side.stream[INDEX_W-1:0];
  assign rel_fire     = rel_valid && rel_ready_i;
  assign candidate    = !verdict_i.ok && (verdict_i.reason == REASON_NONE);

  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_engine_slot
    assign abort_slot[k]        = abort_job[k].id[SLOT_W-1:0];
    assign reenc_start_slot[k]  = reenc_start[k].job.id[SLOT_W-1:0];
    assign reenc_done_slot[k]   = reenc_done_job_i[k].id[SLOT_W-1:0];
    assign interp_start_slot[k] = interp_start[k].job.id[SLOT_W-1:0];
    assign dec_slot[k]          = dec_i[k].job.id[SLOT_W-1:0];
    assign corr_start_slot[k]   = corr_start[k].job.id[SLOT_W-1:0];
    assign result_slot[k]       = corr_result_i[k].job.id[SLOT_W-1:0];
    assign commit_go_slot[k]    = commit_job[k].id[SLOT_W-1:0];
    assign commit_done_slot[k]  = commit_done_i[k].job.id[SLOT_W-1:0];
  end

  // Outcome of a word that does not go down the soft path
  always_comb begin
    verdict_outcome = OUTCOME_UNCORRECTABLE;
    verdict_reason  = candidate ? REASON_NOT_ADMITTED : verdict_i.reason;
    if (verdict_i.ok) begin
      verdict_outcome = (verdict_i.err_count == '0) ? OUTCOME_CLEAN : OUTCOME_CORRECTED;
      verdict_reason  = REASON_NONE;
    end
  end

  // A message names the job of its slot, which the sending unit holds
  function automatic logic holds(input slots_t unit, input brc_job_tag_t tag,
                                 input brc_job_tag_t job[OBUF_SLOTS]);
    return (tag.id < JOB_W'(OBUF_SLOTS)) && unit[tag.id[SLOT_W-1:0]]
           && (job[tag.id[SLOT_W-1:0]] == tag);
  endfunction

  // Outcome that the word's own verdict and soft answers explain
  function automatic logic outcome_ok(input slot_t slot, input brc_outcome_e outcome,
                                      input brc_reason_e reason, input logic [ERRCNT_W-1:0] count);
    if (!admitted_q[slot]) begin
      return (outcome == hard_outcome_q[slot]) && (reason == hard_reason_q[slot])
             && (count == err_count_q[slot]);
    end
    if (committed_q[slot] && integrity_q[slot]) begin
      return (outcome == OUTCOME_CORRECTED) && (reason == REASON_NONE)
             && (count == result_count_q[slot]);
    end
    if (count != '0) begin
      return 1'b0;
    end
    if (committed_q[slot]) begin
      return (outcome == OUTCOME_UNCORRECTABLE) && (reason == REASON_INTEGRITY);
    end
    return (outcome == OUTCOME_UNCORRECTABLE)
           && (((reason == REASON_SOFT_FAILED) && failed_q[slot])
               || ((reason == REASON_EXPIRED) && expired_q[slot]));
  endfunction

  // Accepted answers of each engine's units
  logic [SOFT_ENGINES-1:0] answer_fail;
  logic [SOFT_ENGINES-1:0] answer_result;
  logic [SOFT_ENGINES-1:0] answer_commit;

  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_answer
    assign answer_fail[k] = dec_valid_i[k] && dec_ready[k] && !dec_i[k].pass && holds(
        psel_q[k], dec_i[k].job, job_q
    );
    assign answer_result[k] = corr_result_valid_i[k] && holds(
        corr_q[k], corr_result_i[k].job, job_q
    );
    assign answer_commit[k] = commit_done_valid_i[k] && holds(
        commit_q[k], commit_done_i[k].job, job_q
    );
  end

  // Jobs that get a finishing answer in this cycle
  slots_t finishing;

  always_comb begin
    finishing = '0;
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      if (answer_fail[k]) begin
        finishing[dec_slot[k]] = 1'b1;
      end
      if (answer_result[k] && !corr_result_i[k].ok) begin
        finishing[result_slot[k]] = 1'b1;
      end
      if (answer_commit[k]) begin
        finishing[commit_done_slot[k]] = 1'b1;
      end
    end
  end

  // Jobs aborted in this cycle
  slots_t aborting;

  always_comb begin
    aborting = '0;
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      if (abort_valid[k]) begin
        aborting[abort_slot[k]] = 1'b1;
      end
    end
  end

  // Jobs in an engine's brc_psel that an older one waits ahead of, in the order they entered
  // its interpolators
  slots_t psel_older[SOFT_ENGINES];

  always_comb begin
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        psel_older[k][i] = ((before_q[i] & psel_q[k]) != '0);
      end
    end
  end

  // Jobs that reach their expiry in this cycle
  slots_t expiring;

  always_comb begin
    expiring = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (`SOFT.expire[e]) begin
        expiring[`SOFT.info_q[e].job.id[SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  // Lists that the shadow implies
  logic   [STREAMS_USED-1:0] head_final;
  slot_t                     head_slot    [STREAMS_USED];
  slot_t                     tail_slot    [STREAMS_USED];
  seq_t                      listed       [STREAMS_USED];
  slots_t                    in_list;
  slots_t                    taking;
  slots_t                    joined;
  logic   [STREAMS_USED-1:0] joining;
  seq_t                      joined_count [STREAMS_USED];
  index_t                    taking_index;
  slots_t                    has_next;
  slot_t                     next_slot    [  OBUF_SLOTS];
  slots_t                    waiting;
  slots_t                    live;
  logic   [  SLOT_CNT_W-1:0] busy_count;
  seq_t                      members      [STREAMS_USED];

  always_comb begin
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      in_list[i] = (state_q[i] != SHADOW_FREE) && (state_q[i] != SHADOW_RELEASED);
      taking[i]  = take_last_q && (take_last_slot_q == slot_t'(i));
      joined[i]  = in_list[i] && !taking[i];
      live[i]    = (state_q[i] == SHADOW_SOFT);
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

  // Follow every slot through take, end, verdict, admission, release and done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        state_q[i]        <= SHADOW_FREE;
        job_q[i]          <= '0;
        stream_q[i]       <= '0;
        seq_q[i]          <= '0;
        age_q[i]          <= '0;
        hard_outcome_q[i] <= OUTCOME_CLEAN;
        hard_reason_q[i]  <= REASON_NONE;
        err_count_q[i]    <= '0;
        result_count_q[i] <= '0;
        bound_q[i]        <= '0;
        wait_q[i]         <= '0;
        leave_q[i]        <= '0;
      end
      for (int s = 0; s < STREAMS_USED; s++) begin
        alloc_seq_q[s]   <= '0;
        release_seq_q[s] <= '0;
      end
      used_q           <= '0;
      cand_q           <= '0;
      admitted_q       <= '0;
      verdict_gap_q    <= '0;
      end_last_q       <= 1'b0;
      words_q          <= '0;
      take_last_q      <= 1'b0;
      take_last_slot_q <= '0;
      hold_q           <= 1'b0;
      hold_rel_q       <= '0;
      fire_last_q      <= 1'b0;
      failed_q         <= '0;
      expired_q        <= '0;
      committed_q      <= '0;
      commit_ended_q   <= '0;
      integrity_q      <= '0;
      sel_q            <= '0;
      sel_stale_q      <= '0;
      before_q         <= '{default: '0};
      first_q          <= '{default: '0};
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        reenc_q[k]       <= '0;
        psel_q[k]        <= '0;
        corr_q[k]        <= '0;
        corr_go_q[k]     <= '0;
        commit_q[k]      <= '0;
        reenc_stale_q[k] <= '0;
        psel_stale_q[k]  <= '0;
        corr_stale_q[k]  <= '0;
        dec_held_q[k]    <= 1'b0;
        dec_prev_q[k]    <= '0;
        reenc_age_q[k]   <= '0;
        go_gap_q[k]      <= '0;
      end
    end else begin
      end_last_q <= word_end_i;
      take_last_q <= slot_take_i;
      take_last_slot_q <= take_slot;
      verdict_gap_q <= {verdict_gap_q[1:0], verdict_valid_i};
      hold_q <= rel_valid && !rel_ready_i;
      hold_rel_q <= rel;
      fire_last_q <= rel_fire;
      expired_q <= expired_q | (expiring & live);

      // Slots
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        if ((state_q[i] == SHADOW_JUDGED) && (age_q[i] != DECIDE_AGE)) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
        if ((state_q[i] == SHADOW_JUDGED) && (age_q[i] == DECIDE_AGE) && !cand_q[i]) begin
          state_q[i] <= SHADOW_FINAL;
        end
      end
      // A new word is ordered behind no job until it is admitted
      if (slot_take_i) begin
        for (int i = 0; i < OBUF_SLOTS; i++) begin
          first_q[i][take_slot] <= 1'b0;
        end
      end
      if (slot_take_i) begin
        words_q                   <= words_q + 1'b1;
        state_q[take_slot]        <= SHADOW_TAKEN;
        job_q[take_slot]          <= slot_tag;
        stream_q[take_slot]       <= slot_desc_i.stream;
        seq_q[take_slot]          <= alloc_seq_q[take_index];
        used_q[take_slot]         <= 1'b1;
        admitted_q[take_slot]     <= 1'b0;
        failed_q[take_slot]       <= 1'b0;
        expired_q[take_slot]      <= 1'b0;
        committed_q[take_slot]    <= 1'b0;
        commit_ended_q[take_slot] <= 1'b0;
        integrity_q[take_slot]    <= 1'b0;
        alloc_seq_q[take_index]   <= alloc_seq_q[take_index] + 1'b1;
      end
      if (word_end_i) begin
        state_q[end_slot] <= SHADOW_ENDED;
      end
      if (verdict_valid_i) begin
        state_q[verdict_slot]        <= SHADOW_JUDGED;
        age_q[verdict_slot]          <= AGE_W'(1);
        cand_q[verdict_slot]         <= candidate;
        hard_outcome_q[verdict_slot] <= verdict_outcome;
        hard_reason_q[verdict_slot]  <= verdict_reason;
        err_count_q[verdict_slot]    <= verdict_i.err_count;
      end
      // Order an admitted job behind every live soft job
      if (admit_valid && admit.admitted) begin
        for (int i = 0; i < OBUF_SLOTS; i++) begin
          first_q[i][admit_slot] <= 1'b0;
        end
        first_q[admit_slot] <= live & ~(slots_t'(1) << admit_slot);
      end
      if (admit_valid) begin
        state_q[admit_slot]    <= admit.admitted ? SHADOW_SOFT : SHADOW_FINAL;
        admitted_q[admit_slot] <= admit.admitted;
        sel_q[admit_slot]      <= admit.admitted;
        bound_q[admit_slot]    <= admit.engine;
      end
      if (final_valid) begin
        state_q[final_slot] <= SHADOW_FINAL;
        leave_q[final_slot] <= '0;
      end
      if (rel_fire) begin
        state_q[offer_slot]        <= SHADOW_RELEASED;
        release_seq_q[offer_index] <= release_seq_q[offer_index] + 1'b1;
      end
      if (out_done_i) begin
        state_q[done_slot] <= SHADOW_FREE;
      end

      // Soft job history
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        if (answer_fail[k]) begin
          failed_q[dec_slot[k]] <= 1'b1;
        end
        if (answer_result[k] && !corr_result_i[k].ok) begin
          failed_q[result_slot[k]] <= 1'b1;
        end
        if (answer_result[k] && corr_result_i[k].ok) begin
          result_count_q[result_slot[k]] <= corr_result_i[k].err_count;
        end
        if (commit_go[k]) begin
          committed_q[commit_go_slot[k]] <= 1'b1;
        end
        if (answer_commit[k]) begin
          commit_ended_q[commit_done_slot[k]] <= 1'b1;
          integrity_q[commit_done_slot[k]]    <= commit_done_i[k].integrity_ok;
        end
      end

      // Count from the first expiry or finishing answer of a live job to its end
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        if (!live[i] || (final_valid && (final_slot == slot_t'(i)))) begin
          leave_q[i] <= '0;
        end else if (leave_q[i] != '0) begin
          if (leave_q[i] != LEAVE_LIMIT) begin
            leave_q[i] <= leave_q[i] + 1'b1;
          end
        end else if (expiring[i] || finishing[i]) begin
          leave_q[i] <= LEAVE_W'(1);
        end
      end

      // Count the cycles that a final head waits with the output ready
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        if (!waiting[i] || !rel_ready_i || (rel_fire && (offer_slot == slot_t'(i)))) begin
          wait_q[i] <= '0;
        end else if (wait_q[i] != WAIT_LIMIT) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end

      // Each engine's units
      sel_stale_q <= '0;
      if (rec_done_valid_i) begin
        sel_q[rec_slot] <= 1'b0;
      end
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        dec_held_q[k] <= dec_valid_i[k] && !dec_ready[k] && holds(
            psel_q[k], dec_i[k].job, job_q
        ) && !(abort_valid[k] && (abort_job[k] == dec_i[k].job));
        dec_prev_q[k] <= dec_i[k];

        // Cycles since the last re-encoder start and the last interpolator start
        if (reenc_start_valid[k] && reenc_start_ready_i[k]) begin
          reenc_age_q[k] <= 3'd1;
        end else if (reenc_age_q[k] != 3'd7) begin
          reenc_age_q[k] <= reenc_age_q[k] + 1'b1;
        end
        if (interp_start_valid[k] && interp_start_ready_i[k]) begin
          go_gap_q[k] <= '0;
        end else if (go_gap_q[k] != 3'(GO_SETTLE)) begin
          go_gap_q[k] <= go_gap_q[k] + 1'b1;
        end

        reenc_stale_q[k] <= '0;
        psel_stale_q[k]  <= '0;
        corr_stale_q[k]  <= '0;
        if (reenc_start_valid[k] && reenc_start_ready_i[k]) begin
          reenc_q[k][reenc_start_slot[k]] <= 1'b1;
        end
        if (reenc_done_valid_i[k]) begin
          reenc_q[k][reenc_done_slot[k]] <= 1'b0;
        end
        if (interp_start_valid[k] && interp_start_ready_i[k]) begin
          psel_q[k][interp_start_slot[k]] <= 1'b1;
          for (int i = 0; i < OBUF_SLOTS; i++) begin
            before_q[i][interp_start_slot[k]] <= 1'b0;
          end
          before_q[interp_start_slot[k]] <= psel_q[k];
        end
        if (dec_valid_i[k] && dec_ready[k]) begin
          psel_q[k][dec_slot[k]] <= 1'b0;
        end
        if (corr_start_valid[k] && corr_start_ready_i[k]) begin
          corr_q[k][corr_start_slot[k]] <= 1'b1;
        end
        if (answer_result[k]) begin
          corr_q[k][result_slot[k]]    <= 1'b0;
          corr_go_q[k][result_slot[k]] <= corr_result_i[k].ok;
        end
        if (commit_go[k]) begin
          corr_go_q[k][commit_go_slot[k]] <= 1'b0;
          commit_q[k][commit_go_slot[k]]  <= 1'b1;
        end
        if (answer_commit[k]) begin
          commit_q[k][commit_done_slot[k]] <= 1'b0;
        end

        // Every unit of the engine drops an aborted job, and may still send one message of it
        if (abort_valid[k]) begin
          sel_q[abort_slot[k]] <= 1'b0;
          reenc_q[k][abort_slot[k]] <= 1'b0;
          psel_q[k][abort_slot[k]] <= 1'b0;
          corr_q[k][abort_slot[k]] <= 1'b0;
          corr_go_q[k][abort_slot[k]] <= 1'b0;
          sel_stale_q[abort_slot[k]] <= sel_q[abort_slot[k]] && !rec_done_valid_i;
          reenc_stale_q[k][abort_slot[k]] <= reenc_q[k][abort_slot[k]] && !reenc_done_valid_i[k];
          psel_stale_q[k][abort_slot[k]] <= psel_q[k][abort_slot[k]]
                                            && !(dec_valid_i[k] && dec_ready[k]);
          corr_stale_q[k][abort_slot[k]] <= corr_q[k][abort_slot[k]] && !corr_result_valid_i[k];
        end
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

  // Take only an offered slot, with its tag, on a used stream, and a few words for a bounded run
  `SOFT_ASSUME(m_take_avail, !slot_take_i || slot_avail)
  `SOFT_ASSUME(m_take_count, !slot_take_i || (WORDS_MAX == 0) || (words_q < 4'(WORDS_MAX)))
  `SOFT_ASSUME(m_take_tag, !slot_take_i || (slot_desc_i.job == slot_tag))
  `SOFT_ASSUME(m_take_stream, !slot_take_i || (slot_desc_i.stream < STREAM_W'(STREAMS_USED)))

  // Take the geometry of a profile within the code limits, as the input unit gives it
  `SOFT_ASSUME(
      m_take_geom, !slot_take_i || ((slot_desc_i.geom == geom_of(slot_desc_i.profile
      )) && (slot_desc_i.profile.n <= N_W'(N_MAX)) && (slot_desc_i.profile.k < slot_desc_i.profile.n)))

  // End a word once, from the second cycle after its take, never in two cycles running
  `SOFT_ASSUME(
      m_end_taken,
      !word_end_i || ((word_end_job_i.id < JOB_W'(OBUF_SLOTS)) && (state_q[end_slot] == SHADOW_TAKEN) && !taking[end_slot] && (job_q[end_slot] == word_end_job_i)))
  `SOFT_ASSUME(m_end_spacing, !(word_end_i && end_last_q))

  // Give one verdict for an ended word, at least four cycles after the last one
  `SOFT_ASSUME(
      m_verdict_ended,
      !verdict_valid_i || ((verdict_i.job.id < JOB_W'(OBUF_SLOTS)) && (state_q[verdict_slot] == SHADOW_ENDED) && (job_q[verdict_slot] == verdict_i.job)))
  `SOFT_ASSUME(m_verdict_spacing, !(verdict_valid_i && (verdict_gap_q != '0)))
  `SOFT_ASSUME(m_verdict_rho, !verdict_valid_i || (verdict_i.erasures < ERASCNT_W'(64)))
  `SOFT_ASSUME(
      m_verdict_reason,
      !verdict_valid_i || (verdict_i.ok ? (verdict_i.reason == REASON_NONE) : (verdict_i.reason <= REASON_ERASURES)))
  `SOFT_ASSUME(m_verdict_count, !verdict_valid_i || verdict_i.ok || (verdict_i.err_count == '0))
  `SOFT_ASSUME(m_verdict_margin, !verdict_valid_i || verdict_i.ok || (verdict_i.margin == '0))

  // Finish a released word once, after its release cycle
  `SOFT_ASSUME(
      m_done_released,
      !out_done_i || ((out_done_slot_i < JOB_W'(OBUF_SLOTS)) && (state_q[done_slot] == SHADOW_RELEASED)))

  // Soft units answer only for a job they hold or dropped in the last cycle
  `SOFT_ASSUME(m_rec_done, !rec_done_valid_i || holds(sel_q | sel_stale_q, rec_done_job_i, job_q))

  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_unit
    `SOFT_ASSUME(m_reenc_ready, !reenc_start_ready_i[k] || (reenc_q[k] == '0))
    `SOFT_ASSUME(m_reenc_time, !reenc_done_valid_i[k] || (reenc_age_q[k] >= 3'(REENC_MIN)))
    `SOFT_ASSUME(m_interp_ready, !interp_start_ready_i[k] || (go_gap_q[k] == 3'(GO_SETTLE)))
    `SOFT_ASSUME(m_reenc_done, !reenc_done_valid_i[k] || holds(
                 reenc_q[k] | reenc_stale_q[k], reenc_done_job_i[k], job_q))
    `SOFT_ASSUME(m_dec, !dec_valid_i[k] || holds(psel_q[k] | psel_stale_q[k], dec_i[k].job, job_q))
    `SOFT_ASSUME(m_dec_order,
                 !dec_valid_i[k] || !psel_q[k][dec_slot[k]] || !psel_older[k][dec_slot[k]])
    `SOFT_ASSUME(m_dec_hold, !dec_held_q[k] || (dec_valid_i[k] && (dec_i[k] == dec_prev_q[k])))
    `SOFT_ASSUME(m_corr_ready,
                 !corr_start_ready_i[k] || ((corr_q[k] | corr_go_q[k] | commit_q[k]) == '0))
    `SOFT_ASSUME(m_result, !corr_result_valid_i[k] || holds(
                 corr_q[k] | corr_stale_q[k], corr_result_i[k].job, job_q))
    `SOFT_ASSUME(m_commit_done, !commit_done_valid_i[k] || holds(
                 commit_q[k], commit_done_i[k].job, job_q))
  end

  // -------------------------------------------------------------------------
  // Exactly once

  // Offer only a free slot, with a new generation
  `SOFT_CHECK(p_offer_range, !slot_avail || (slot_tag.id < JOB_W'(OBUF_SLOTS)))
  `SOFT_CHECK(p_offer_free, !slot_avail || (state_q[take_slot] == SHADOW_FREE))
  `SOFT_CHECK(p_offer_gen,
              !slot_avail || !used_q[take_slot] || (slot_tag.gen != job_q[take_slot].gen))

  // Decide every candidate once, in the fixed cycle after its verdict
  `SOFT_CHECK(
      p_admit_candidate,
      !admit_valid || ((admit.info.job.id < JOB_W'(OBUF_SLOTS)) && (state_q[admit_slot] == SHADOW_JUDGED) && cand_q[admit_slot] && (age_q[admit_slot] == DECIDE_AGE) && (job_q[admit_slot] == admit.info.job)))

  `SOFT_CHECK(p_admit_engine, !admit_valid || (int'(admit.engine) < SOFT_ENGINES))

  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_decide
    `SOFT_CHECK(p_admit_timely,
                !((state_q[i] == SHADOW_JUDGED) && cand_q[i] && (age_q[i] == DECIDE_AGE))
                || (admit_valid && (admit_slot == slot_t'(i))))
  end

  // End a soft job once, with an outcome that only its own answers explain
  `SOFT_CHECK(
      p_final_live,
      !final_valid || ((final_job.id < JOB_W'(OBUF_SLOTS)) && live[final_slot] && (job_q[final_slot] == final_job)))
  `SOFT_CHECK(p_final_commit,
              !final_valid || !committed_q[final_slot] || commit_ended_q[final_slot])
  `SOFT_CHECK(
      p_final_corrected,
      !final_valid || (final_corrected == (committed_q[final_slot] && integrity_q[final_slot])))

  // Abort a job only as it expires, never in its commit, on the engine it is bound to and on one
  // engine at a time, and free every unit that holds it
  `SOFT_CHECK(p_abort_one, $countones(abort_valid) <= 1)
  `SOFT_CHECK(
      p_abort_needed,
      !final_valid || !(sel_q[final_slot] || reenc_all[final_slot] || psel_all[final_slot] || corr_all[final_slot] || corr_go_all[final_slot]) || (abort_valid != '0))

  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_abort
    `SOFT_CHECK(p_abort_final,
                !abort_valid[k] || (final_valid && (final_job == abort_job[k]) && !committed_q[abort_slot[k]] && expired_q[abort_slot[k]]))
    `SOFT_CHECK(p_abort_engine, !abort_valid[k] || (bound_q[abort_slot[k]] == soft_engine_t'(k)))

    // Grant a commit only to a passing result of a live job that has not expired
    `SOFT_CHECK(p_commit_live, !commit_go[k] || (holds(corr_go_q[k], commit_job[k], job_q
                ) && live[commit_go_slot[k]] && !expired_q[commit_go_slot[k]]))
  end

  // Release each final word once, with its own stream and outcome
  `SOFT_CHECK(p_rel_range, !rel_valid || (rel.slot < JOB_W'(OBUF_SLOTS)))
  `SOFT_CHECK(p_rel_final, !rel_valid || (state_q[offer_slot] == SHADOW_FINAL))
  `SOFT_CHECK(p_rel_stream, !rel_valid || (rel.side.stream == stream_q[offer_slot]))
  `SOFT_CHECK(p_rel_path, !rel_valid || (rel.side.path.soft_dec == admitted_q[offer_slot]))
  `SOFT_CHECK(p_rel_outcome, !rel_valid || outcome_ok(offer_slot, rel.side.outcome,
                                                      rel.side.reason, rel.side.err_count))
  `SOFT_CHECK(
      p_rel_hold,
      !hold_q || (rel_valid && ((rel == hold_rel_q) || (rel.side.stream != hold_rel_q.side.stream))))

  // -------------------------------------------------------------------------
  // Stream order

  `SOFT_CHECK(p_rel_stream_range, !rel_valid || (rel.side.stream < STREAM_W'(STREAMS_USED)))
  `SOFT_CHECK(p_rel_order, !rel_valid || (seq_q[offer_slot] == release_seq_q[offer_index]))
  `SOFT_CHECK(p_rel_head, !rel_valid || (offer_slot == head_slot[offer_index]))

  // -------------------------------------------------------------------------
  // One holder of a job

  // Only the units of the job's own engine hold it, and only one unit at a time
  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_holder
    logic [5*SOFT_ENGINES-1:0] holders;

    for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_engine
      assign holders[5*k+:5] = {
        reenc_q[k][i], psel_q[k][i], corr_q[k][i], corr_go_q[k][i], commit_q[k][i]
      };

      `SOFT_CHECK(p_own_engine, (holders[5*k+:5] == '0) || (bound_q[i] == soft_engine_t'(k)))
    end

    `SOFT_CHECK(p_one_holder, $countones(holders) <= 1)
  end

  // -------------------------------------------------------------------------
  // Deadline progress

  // A passing result is granted its commit in the next cycle unless the job has expired
  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_grant
    for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_slot
      `SOFT_CHECK(
          p_commit_next,
          !corr_go_q[k][i] || (commit_go[k] && (commit_go_slot[k] == slot_t'(i))) || expired_q[i])
    end
  end

  // A live job ends within the bound of its first expiry or finishing answer, and a final
  // stream head leaves within its own bound while the output is ready
  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_progress
    if (CHECK_PROGRESS) begin : g_check
      `SOFT_CHECK(p_leave, leave_q[i] != LEAVE_LIMIT)
      `SOFT_CHECK(p_head_progress, wait_q[i] != WAIT_LIMIT)
    end
  end


  // -------------------------------------------------------------------------
  // Inductive invariants
  //
  // These tie the shadow to the job table, the free list, the key pipeline, the
  // admission pipeline and the soft job entries, so that the induction step starts
  // only from states that reset can reach.

  slots_t key_in_flight;

  always_comb begin
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      key_in_flight[i] = (`URGENCY.e1_valid_q && (`URGENCY.e1_slot_q == slot_t'(i)))
                         || (`URGENCY.e2_valid_q && (`URGENCY.e2_slot_q == slot_t'(i)))
                         || (`URGENCY.u_order.fold_valid_q
                             && (`URGENCY.u_order.fold_job_q == JOB_W'(i)))
                         || (`URGENCY.u_order.cmp_valid_q && `URGENCY.u_order.cmp_word_q
                             && (`URGENCY.u_order.cmp_job_q == JOB_W'(i)));
    end
  end

  // Job table
  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_table
    logic hard;
    logic queued;
    logic final_state;

    assign hard = ((state_q[i] == SHADOW_TAKEN) && !taking[i]) || (state_q[i] == SHADOW_ENDED)
                  || (state_q[i] == SHADOW_JUDGED);
    assign queued = (state_q[i] == SHADOW_SOFT);
    assign final_state = (state_q[i] == SHADOW_FINAL) || (state_q[i] == SHADOW_RELEASED);

    `SOFT_CHECK(q_state_free,
                ((state_q[i] == SHADOW_FREE) || taking[i]) == (`TABLE.state_q[i] == JOB_FREE))
    `SOFT_CHECK(q_state_hard, hard == (`TABLE.state_q[i] == JOB_HARD))
    `SOFT_CHECK(q_state_queued, queued == (`TABLE.state_q[i] == JOB_QUEUED))
    `SOFT_CHECK(q_state_final, final_state == (`TABLE.state_q[i] == JOB_FINAL))
    `SOFT_CHECK(q_state_range, state_q[i] <= SHADOW_RELEASED)
    `SOFT_CHECK(q_taking, !taking[i] || (state_q[i] == SHADOW_TAKEN))
    `SOFT_CHECK(q_ended,
                `TABLE.ended_q[i] == ((state_q[i] != SHADOW_FREE) && (state_q[i] != SHADOW_TAKEN)))
    `SOFT_CHECK(q_released, `TABLE.released_q[i] == (state_q[i] == SHADOW_RELEASED))
    `SOFT_CHECK(q_outcome, !final_state || outcome_ok(
                slot_t'(i), `SCHED.outcome_q[i], `SCHED.reason_q[i], `SCHED.err_count_q[i]))
    `SOFT_CHECK(q_verdict_data,
                !((state_q[i] == SHADOW_JUDGED) || queued)
                || ((`SCHED.outcome_q[i] == hard_outcome_q[i])
                    && (`SCHED.reason_q[i] == hard_reason_q[i])
                    && (`SCHED.err_count_q[i] == err_count_q[i])))
    `SOFT_CHECK(q_cand_data,
                !(((state_q[i] == SHADOW_JUDGED) && cand_q[i]) || queued)
                || ((hard_outcome_q[i] == OUTCOME_UNCORRECTABLE)
                    && (hard_reason_q[i] == REASON_NOT_ADMITTED) && (err_count_q[i] == '0)))
    `SOFT_CHECK(q_soft,
                (state_q[i] == SHADOW_FREE) || taking[i] || (`TABLE.soft_q[i] == admitted_q[i]))
    `SOFT_CHECK(q_admitted, !admitted_q[i] || !hard)
    `SOFT_CHECK(q_failed,
                `TABLE.failed_q[i] == (((state_q[i] == SHADOW_JUDGED) || queued || final_state)
                                       && (hard_outcome_q[i] == OUTCOME_UNCORRECTABLE)))
    `SOFT_CHECK(q_queued, !queued || admitted_q[i])
    `SOFT_CHECK(q_age,
                (state_q[i] != SHADOW_JUDGED) || ((age_q[i] != '0) && (age_q[i] <= DECIDE_AGE)))
    `SOFT_CHECK(q_keyed,
                !`TABLE.keyed_q[i] || ((state_q[i] != SHADOW_FREE)
                && (state_q[i] != SHADOW_TAKEN) && !key_in_flight[i]))
    `SOFT_CHECK(q_key_flight,
                !key_in_flight[i] || ((state_q[i] != SHADOW_FREE) && (state_q[i] != SHADOW_TAKEN)
                                      && (state_q[i] != SHADOW_RELEASED)))
    `SOFT_CHECK(
        q_key_owed,
        !in_list[i] || (state_q[i] == SHADOW_TAKEN) || `TABLE.keyed_q[i] || key_in_flight[i])
    `SOFT_CHECK(q_job,
                (state_q[i] == SHADOW_FREE)
                || (used_q[i] && (`TABLE.gen_q[i] == job_q[i].gen) && (job_q[i].id == JOB_W'(i))))
    `SOFT_CHECK(q_job_next,
                (state_q[i] != SHADOW_FREE) || (`TABLE.gen_q[i] == (used_q[i] ? (job_q[i].gen + 1'b1) : '0)))
    `SOFT_CHECK(q_stream, (state_q[i] == SHADOW_FREE) || (stream_q[i] < STREAM_W'(STREAMS_USED)))
    `SOFT_CHECK(q_data,
                (state_q[i] == SHADOW_FREE) || taking[i] || (`SCHED.stream_q[i] == stream_q[i]))
    `SOFT_CHECK(q_seq, !joined[i] || (`SCHED.slot_seq_q[i] == seq_q[i]))
    `SOFT_CHECK(q_seq_window,
                !in_list[i]
                || (seq_t'(seq_q[i] - release_seq_q[stream_q[i][INDEX_W-1:0]])
                    < listed[stream_q[i][INDEX_W-1:0]]))
    `SOFT_CHECK(q_wait, (wait_q[i] == '0) || waiting[i])
    `SOFT_CHECK(q_leave, (leave_q[i] == '0) || live[i])
    `SOFT_CHECK(q_leave_range, leave_q[i] <= LEAVE_LIMIT)
    `SOFT_CHECK(q_wait_range, wait_q[i] <= WAIT_LIMIT)

    `SOFT_CHECK(q_bound_range, int'(bound_q[i]) < SOFT_ENGINES)

    // History of a soft job
    `SOFT_CHECK(q_history,
                admitted_q[i] || ((failed_q[i] | expired_q[i] | committed_q[i]
                                   | commit_ended_q[i]) == 1'b0))
    `SOFT_CHECK(q_commit_ended, !commit_ended_q[i] || committed_q[i])
    `SOFT_CHECK(q_committed_alone, !committed_q[i] || !(failed_q[i] || expired_q[i]))
    `SOFT_CHECK(q_integrity, !integrity_q[i] || commit_ended_q[i])

    for (genvar j = i + 1; j < OBUF_SLOTS; j++) begin : g_pair
      `SOFT_CHECK(q_age_spacing,
                  !((state_q[i] == SHADOW_JUDGED) && (state_q[j] == SHADOW_JUDGED))
                  || ({1'b0, age_q[i]} >= {1'b0, age_q[j]} + 4'd4)
                  || ({1'b0, age_q[j]} >= {1'b0, age_q[i]} + 4'd4))
      `SOFT_CHECK(
          q_seq_unique,
          !(in_list[i] && in_list[j] && (stream_q[i] == stream_q[j]) && (seq_q[i] == seq_q[j])))
    end
  end

  for (genvar s = 0; s < STREAMS_USED; s++) begin : g_order
    `SOFT_CHECK(q_alloc_seq, `SCHED.alloc_seq_q[s] == (alloc_seq_q[s] - seq_t'(joining[s])))
    `SOFT_CHECK(q_release_seq, `SCHED.release_seq_q[s] == release_seq_q[s])
    `SOFT_CHECK(q_listed, members[s] == listed[s])
    `SOFT_CHECK(q_list_count, `TABLE.count_q[s] == SLOT_CNT_W'(joined_count[s]))
    `SOFT_CHECK(q_list_head, (joined_count[s] == '0) || (`TABLE.head_q[s] == head_slot[s]))
    `SOFT_CHECK(q_list_tail, (joined_count[s] == '0) || (`TABLE.tail_q[s] == tail_slot[s]))
  end

  for (genvar s = STREAMS_USED; s < STREAMS; s++) begin : g_idle_stream
    `SOFT_CHECK(q_idle_empty, `TABLE.count_q[s] == '0)
  end

  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_link
    `SOFT_CHECK(q_link_next, !has_next[i] || (`TABLE.next_q[i] == next_slot[i]))
  end

  // Slot accounting and the free list
  `SOFT_CHECK(q_avail_count, slot_avail == (busy_count != SLOTS_ALL))
  `SOFT_CHECK(q_used_count, `FREE.used_count_q == (busy_count - SLOT_CNT_W'(take_last_q)))
  `SOFT_CHECK(q_free_count,
              `FREE.free_count_q == (SLOTS_ALL - busy_count + SLOT_CNT_W'(take_last_q)))
  `SOFT_CHECK(q_free_ptr, `FREE.free_wr_q == slot_t'(`FREE.free_rd_q + `FREE.free_count_q))
  `SOFT_CHECK(
      q_take_stage,
      (`SCHED.take_q == take_last_q) && (!take_last_q || ((`SCHED.take_slot_q == take_last_slot_q) && (`FREE.free_count_q != '0) && (`FREE.free_mem_q[`FREE.free_rd_q] == take_last_slot_q) && (`SCHED.take_data_q.stream == stream_q[take_last_slot_q]))))

  for (genvar k = 0; k < OBUF_SLOTS; k++) begin : g_free
    `SOFT_CHECK(q_free_entry,
                (`FREE.free_count_q <= SLOT_CNT_W'(k))
                || (state_q[`FREE.free_mem_q[slot_t'(`FREE.free_rd_q + k)]] == SHADOW_FREE)
                || ((k == 0) && take_last_q))
    for (genvar m = k + 1; m < OBUF_SLOTS; m++) begin : g_pair
      `SOFT_CHECK(q_free_distinct,
                  (`FREE.free_count_q <= SLOT_CNT_W'(m))
                  || (`FREE.free_mem_q[slot_t'(`FREE.free_rd_q + k)]
                      != `FREE.free_mem_q[slot_t'(`FREE.free_rd_q + m)]))
    end
  end

  // Key pipeline and held offer
  `SOFT_CHECK(q_end_stage, `URGENCY.e1_valid_q == end_last_q)
  `SOFT_CHECK(q_end_gap, !(`URGENCY.e1_valid_q && `URGENCY.e2_valid_q))
  `SOFT_CHECK(q_fold_gap, !(`URGENCY.e2_valid_q && `URGENCY.u_order.fold_valid_q))
  `SOFT_CHECK(q_fold_job,
              !`URGENCY.u_order.fold_valid_q || (`URGENCY.u_order.fold_job_q < JOB_W'(OBUF_SLOTS)))
  `SOFT_CHECK(
      q_cmp_job,
      !(`URGENCY.u_order.cmp_valid_q && `URGENCY.u_order.cmp_word_q) || (`URGENCY.u_order.cmp_job_q < JOB_W'(OBUF_SLOTS)))
  `SOFT_CHECK(q_rel_keyed, !rel_valid || `TABLE.keyed_q[offer_slot])
  `SOFT_CHECK(q_fold_e3, `URGENCY.e3_valid_q == `URGENCY.u_order.fold_valid_q)
  `SOFT_CHECK(q_leave_stage, `URGENCY.p1_valid_q == fire_last_q)
  `SOFT_CHECK(q_leave_gap, !(fire_last_q && rel_valid))
  `SOFT_CHECK(q_pub_gap, !(`URGENCY.p1_valid_q && `URGENCY.p2_valid_q))
  `SOFT_CHECK(q_pub_held,
              !(`URGENCY.p2_valid_q && `URGENCY.u_order.pub_valid_q && !`URGENCY.u_order.pub_take))
  `SOFT_CHECK(q_held,
              (`SCHED.rel_held_q == hold_q) && (!hold_q || (`SCHED.rel_prev_q == hold_rel_q)))

  // Admission pipeline: a word judged d cycles ago sits in stage d
  logic         [DECIDE_AGE:1] stage_valid;
  brc_job_tag_t                stage_job   [1:DECIDE_AGE];
  logic         [DECIDE_AGE:1] stage_cand;

  always_comb begin
    stage_valid = '0;
    stage_cand  = '0;
    for (int d = 1; d <= DECIDE_AGE; d++) begin
      stage_job[d] = '0;
    end
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      if (state_q[i] == SHADOW_JUDGED) begin
        stage_valid[age_q[i]] = 1'b1;
        stage_job[age_q[i]]   = job_q[i];
        stage_cand[age_q[i]]  = cand_q[i];
      end
    end
  end

  `SOFT_CHECK(q_verdict_gap, verdict_gap_q == {stage_valid[3], stage_valid[2], stage_valid[1]})
  `SOFT_CHECK(
      q_cand_stage,
      (`CAND.cand_valid_q == (stage_valid[1] && stage_cand[1])) && (`CAND.pass_valid_q == (stage_valid[1] && !stage_cand[1])) && (!stage_valid[1] || (`CAND.cand_job_q == stage_job[1])))
  `SOFT_CHECK(
      q_a2_stage,
      (`ADMIT.a2_valid_q == stage_valid[2]) && (`ADMIT.a2_pass_q == (stage_valid[2] && !stage_cand[2])) && (!stage_valid[2] || (`ADMIT.a2_q.info.job == stage_job[2])))
  `SOFT_CHECK(
      q_a3_stage,
      (`ADMIT.a3_valid_q == stage_valid[3]) && (`ADMIT.a3_pass_q == (stage_valid[3] && !stage_cand[3])) && (!stage_valid[3] || (`ADMIT.a3_q.info.job == stage_job[3])))
  `SOFT_CHECK(
      q_a4_stage,
      (`ADMIT.a4_valid_q == stage_valid[4]) && (`ADMIT.a4_pass_q == (stage_valid[4] && !stage_cand[4])) && (!stage_valid[4] || (`ADMIT.a4_q.info.job == stage_job[4])))
  `SOFT_CHECK(
      q_a5_stage,
      (`ADMIT.a5_valid_q == stage_valid[5]) && (`ADMIT.a5_pass_q == (stage_valid[5] && !stage_cand[5])) && (!stage_valid[5] || (`ADMIT.a5_q.info.job == stage_job[5])))
  `SOFT_CHECK(
      q_decide_stage,
      (`ADMIT.admit_valid_q == (stage_valid[6] && stage_cand[6])) && (`ADMIT.pass_valid_q == (stage_valid[6] && !stage_cand[6])) && (!stage_valid[6] || (`ADMIT.pass_job_q == stage_job[6])))

  for (genvar d = 2; d <= DECIDE_AGE; d++) begin : g_delay
    `SOFT_CHECK(q_cand_delay, `ADMIT.cand_delay_q[d-2] == (stage_valid[d] && stage_cand[d]))
    `SOFT_CHECK(q_pass_delay, `ADMIT.pass_delay_q[d-2] == (stage_valid[d] && !stage_cand[d]))
  end

  // Soft job entries: each live entry holds a live job, every live job has one entry or
  // is leaving, and the units hold what the entry state says
  entries_t entry_live;
  entries_t entry_final;
  entries_t entry_deciding;
  slot_t    entry_slot[ENTRIES];
  slots_t   job_entries;
  slots_t   job_leaving;

  always_comb begin
    job_entries = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_live[e] = (`SOFT.state_q[e] != JOB_FREE);
      entry_final[e] = (`SOFT.state_q[e] == JOB_FINAL);
      entry_slot[e] = `SOFT.info_q[e].job.id[SLOT_W-1:0];
      entry_deciding[e] = `ADMIT.admit_valid_q && `ADMIT.admit_q.admitted
                          && (`ADMIT.admit_q.info.job == `SOFT.info_q[e].job);
      if (entry_live[e]) begin
        job_entries[entry_slot[e]] = 1'b1;
      end
    end
    job_leaving = '0;
    if (`SOFT.done_valid_q) begin
      job_leaving[`SOFT.done_job_q.id[SLOT_W-1:0]] = 1'b1;
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    brc_job_state_e entry_state;
    slot_t          slot;
    logic           deciding;

    assign entry_state = `SOFT.state_q[e];
    assign slot = entry_slot[e];
    assign deciding = entry_deciding[e];

    `SOFT_CHECK(q_entry_state, entry_state <= JOB_FINAL)
    `SOFT_CHECK(q_entry_engine_range, !entry_live[e] || (int'(`SOFT.engine_q[e]) < SOFT_ENGINES))
    `SOFT_CHECK(q_entry_engine, !entry_live[e] || deciding || (`SOFT.engine_q[e] == bound_q[slot]))
    `SOFT_CHECK(q_entry_hard, entry_state != JOB_HARD)
    `SOFT_CHECK(q_entry_job,
                !entry_live[e] || ((`SOFT.info_q[e].job.id < JOB_W'(OBUF_SLOTS)) && (job_q[slot] == `SOFT.info_q[e].job) && (live[slot] || ((state_q[slot] == SHADOW_JUDGED) && deciding))))
    `SOFT_CHECK(
        q_entry_fresh,
        !(entry_live[e] && deciding) || ((entry_state == JOB_QUEUED) && !`SOFT.rec_done_q[e]))
    `SOFT_CHECK(q_entry_alone, !entry_live[e] || !job_leaving[slot])
    `SOFT_CHECK(q_entry_final, !entry_final[e] || (leave_q[slot] != '0))
    `SOFT_CHECK(q_entry_pending,
                !entry_live[e] || entry_final[e]
                || ((leave_q[slot] == '0) && !failed_q[slot] && !expired_q[slot]
                    && (committed_q[slot] == ((entry_state == JOB_COMMIT) && commit_all[slot]))))

    // Units that hold the job of each state
    `SOFT_CHECK(q_sel,
                !(entry_live[e] && sel_q[slot])
                || ((entry_state == JOB_QUEUED) && !`SOFT.rec_done_q[e])
                || (entry_final[e] && `SOFT.abort_need_q[e]))
    `SOFT_CHECK(q_sel_owed,
                !((entry_state == JOB_QUEUED) && !`SOFT.rec_done_q[e]) || sel_q[slot] || deciding)
    `SOFT_CHECK(q_reenc,
                !(entry_live[e] && reenc_all[slot]) || (entry_state == JOB_REENC)
                || (entry_final[e] && `SOFT.abort_need_q[e]))
    `SOFT_CHECK(q_reenc_owed, (entry_state != JOB_REENC) || reenc_all[slot])
    `SOFT_CHECK(q_psel,
                !(entry_live[e] && psel_all[slot]) || (entry_state == JOB_INTERP)
                || (entry_final[e] && `SOFT.abort_need_q[e]))
    `SOFT_CHECK(q_psel_owed, (entry_state != JOB_INTERP) || psel_all[slot])
    `SOFT_CHECK(q_corr,
                !(entry_live[e] && corr_all[slot]) || (entry_state == JOB_CORR)
                || (entry_final[e] && `SOFT.abort_need_q[e]))
    `SOFT_CHECK(q_corr_owed, (entry_state != JOB_CORR) || corr_all[slot])
    `SOFT_CHECK(q_corr_go,
                !(entry_live[e] && corr_go_all[slot])
                || ((entry_state == JOB_COMMIT) && commit_go[bound_q[slot]])
                || (entry_final[e] && `SOFT.abort_need_q[e]))
    `SOFT_CHECK(q_commit,
                (entry_state != JOB_COMMIT) || commit_all[slot]
                || (corr_go_all[slot] && commit_go[bound_q[slot]]))
    `SOFT_CHECK(q_commit_held, !(entry_live[e] && commit_all[slot]) || (entry_state == JOB_COMMIT))
    `SOFT_CHECK(q_committed,
                !entry_live[e] || (committed_q[slot] == (commit_all[slot] || (entry_final[e]
                                                          && commit_ended_q[slot]))))
    `SOFT_CHECK(q_queued_free,
                !((entry_state == JOB_QUEUED) || (entry_state == JOB_READY))
                || !(reenc_all[slot] || psel_all[slot] || corr_all[slot] || corr_go_all[slot]
                     || commit_all[slot]))
    `SOFT_CHECK(q_final_expired, !(entry_final[e] && `SOFT.abort_need_q[e]) || expired_q[slot])
    `SOFT_CHECK(q_final_reason,
                !entry_final[e] || (((`SOFT.reason_q[e] == REASON_EXPIRED) && expired_q[slot])
                                    || ((`SOFT.reason_q[e] == REASON_SOFT_FAILED) && failed_q[slot]
                                        && !`SOFT.abort_need_q[e])
                                    || (committed_q[slot] && commit_ended_q[slot]
                                        && !`SOFT.abort_need_q[e])))
    `SOFT_CHECK(q_final_outcome,
                !entry_final[e] || !committed_q[slot]
                || ((`SOFT.outcome_q[e] == (integrity_q[slot] ? OUTCOME_CORRECTED
                                                                : OUTCOME_UNCORRECTABLE))
                    && (`SOFT.reason_q[e] == (integrity_q[slot] ? REASON_NONE
                                                                : REASON_INTEGRITY))))
    `SOFT_CHECK(
        q_final_failed,
        !entry_final[e] || committed_q[slot] || (`SOFT.outcome_q[e] == OUTCOME_UNCORRECTABLE))
    `SOFT_CHECK(
        q_entry_count,
        !(entry_live[e] && committed_q[slot]) || (`SOFT.err_count_q[e] == result_count_q[slot]))
    `SOFT_CHECK(q_entry_grant,
                !(entry_live[e] && corr_go_all[slot] && commit_go[bound_q[slot]])
                || (`SOFT.err_count_q[e] == result_count_q[slot]))

    `SOFT_CHECK(q_entry_unused, (e < OBUF_SLOTS) || !entry_live[e])
    `SOFT_CHECK(q_expire_wait,
                (`SOFT.expire_wait_q[e] == '0)
                || (entry_final[e] && ((`SOFT.expire_wait_q[e] == 4'(leave_q[slot]))
                                       || ((leave_q[slot] == LEAVE_LIMIT)
                                           && (`SOFT.expire_wait_q[e] >= 4'(LEAVE_LIMIT))))))
    `SOFT_CHECK(q_age_self, !`SOFT.age_q[e][e])

    for (genvar f = 0; f < ENTRIES; f++) begin : g_order
      if (f != e) begin : g_other
        logic same_engine;

        assign same_engine = (`SOFT.engine_q[f] == `SOFT.engine_q[e]);

        `SOFT_CHECK(q_queue_order,
                    !(((entry_state == JOB_REENC) || (entry_state == JOB_READY))
                      && (`SOFT.state_q[f] == JOB_QUEUED) && same_engine)
                    || `SOFT.age_q[f][e])
        `SOFT_CHECK(q_engine_order,
                    !((entry_state == JOB_INTERP)
                      && ((`SOFT.state_q[f] == JOB_QUEUED) || (`SOFT.state_q[f] == JOB_REENC)
                          || (`SOFT.state_q[f] == JOB_READY)) && same_engine)
                    || `SOFT.age_q[f][e])
        `SOFT_CHECK(q_interp_order,
                    !((entry_state == JOB_INTERP) && (`SOFT.state_q[f] == JOB_INTERP) && same_engine)
                    || (`SOFT.age_q[f][e] == before_q[entry_slot[f]][slot]))

        // The age matrix follows the admission order
        `SOFT_CHECK(q_age_first,
                    !(entry_live[e] && entry_live[f]) || deciding || entry_deciding[f]
                    || (`SOFT.age_q[e][f] == first_q[slot][entry_slot[f]]))
      end
    end

    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      `SOFT_CHECK(q_entry_unique,
                  !(entry_live[e] && entry_live[f]) || (entry_slot[e] != entry_slot[f]))
    end
  end

  // Every live job has an entry unless it is leaving, and the units hold live jobs only
  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_job
    `SOFT_CHECK(q_job_entry, !live[i] || (job_entries[i] != job_leaving[i]))
    `SOFT_CHECK(q_job_leaving, !job_leaving[i] || (live[i] && (`SOFT.done_job_q == job_q[i])))
    `SOFT_CHECK(q_units_live,
                live[i] || !(sel_q[i] || reenc_all[i] || psel_all[i] || corr_all[i] || corr_go_all[i]
                             || commit_all[i]))
    `SOFT_CHECK(q_units_entry,
                !(sel_q[i] || reenc_all[i] || psel_all[i] || corr_all[i] || corr_go_all[i] || commit_all[i])
                || job_entries[i] || aborting[i])
    `SOFT_CHECK(q_stale_live,
                !(sel_stale_q[i] || reenc_stale_all[i] || psel_stale_all[i]
                                || corr_stale_all[i]) || !live[i] || !job_entries[i])
    `SOFT_CHECK(q_leave_count, !job_leaving[i] || (leave_q[i] != '0))
  end

  // Each engine's start estimate, one job at a time in its re-encoder and corrector, its
  // decisions in start order, its queue head, and each start taking the oldest job of the
  // engine that may take it
  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_engine
    entries_t own;
    entries_t next_pick;

    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        own[e] = (`SOFT.state_q[e] != JOB_FREE) && (`SOFT.engine_q[e] == soft_engine_t'(k));
        next_pick[e] = own[e] && ((`SOFT.state_q[e] == JOB_REENC)
                                  || (`SOFT.state_q[e] == JOB_READY));
      end
    end

    `SOFT_CHECK(q_go_gap, `ENGINE(k).u_load.since_go_q == go_gap_q[k])
    for (genvar e = 0; e < ENTRIES; e++) begin : g_reenc_age
      `SOFT_CHECK(q_reenc_age,
                  !own[e] || (((`SOFT.state_q[e] != JOB_REENC) || (reenc_age_q[k] != '0))
                  && ((`SOFT.state_q[e] != JOB_READY) || (reenc_age_q[k] > 3'(REENC_MIN)))))
    end
    `SOFT_CHECK(q_next_age, (next_pick == '0) || ((`ENGINE(k).u_load.next_age_q
                == ((reenc_age_q[k] < 3'd3) ?
                    2'd0 : (reenc_age_q[k] > 3'd4) ? 2'd3 : 2'(reenc_age_q[k] - 3'd2))) && (
                `ENGINE(k).u_load.next_last_q == ((reenc_age_q[k] < 3'd2) ? '0 : next_pick))))

    `SOFT_CHECK(q_reenc_one, $countones(reenc_q[k]) <= 1)
    `SOFT_CHECK(q_corr_one, $countones(corr_q[k] | corr_go_q[k] | commit_q[k]) <= 1)
    for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_psel
      for (genvar j = i + 1; j < OBUF_SLOTS; j++) begin : g_pair
        `SOFT_CHECK(q_before_pair,
                    !(psel_q[k][i] && psel_q[k][j]) || (before_q[i][j] != before_q[j][i]))
      end
    end
    `SOFT_CHECK(q_commit_go, !commit_go[k] || corr_go_q[k][commit_go_slot[k]])

    `SOFT_CHECK(p_head_one, $countones(`ENGINE(k).queue_head_q) <= 1)
    `SOFT_CHECK(p_head_own, (`ENGINE(k).queue_head_q & ~own) == '0)
    `SOFT_CHECK(p_reenc_one, !reenc_start_valid[k] || ($countones(`ENGINE(k).reenc_pick) == 1))
    `SOFT_CHECK(p_interp_one, !interp_start_valid[k] || ($countones(`ENGINE(k).interp_pick) == 1))
    `SOFT_CHECK(p_corr_one, !corr_start_valid[k] || ($countones(`ENGINE(k).match_dec) == 1))
    `SOFT_CHECK(p_reenc_engine,
                !reenc_start_valid[k] || (bound_q[reenc_start_slot[k]] == soft_engine_t'(k)))
    `SOFT_CHECK(p_interp_engine,
                !interp_start_valid[k] || (bound_q[interp_start_slot[k]] == soft_engine_t'(k)))
    `SOFT_CHECK(p_corr_engine,
                !corr_start_valid[k] || (bound_q[corr_start_slot[k]] == soft_engine_t'(k)))
    for (genvar f = 0; f < ENTRIES; f++) begin : g_start_order
      `SOFT_CHECK(p_reenc_oldest,
                  !(reenc_start_valid[k] && own[f] && (`SOFT.state_q[f] == JOB_QUEUED))
                  || !first_q[reenc_start_slot[k]][entry_slot[f]])
      `SOFT_CHECK(p_interp_oldest,
                  !(interp_start_valid[k] && own[f] && ((`SOFT.state_q[f] == JOB_QUEUED)
                                                        || (`SOFT.state_q[f] == JOB_REENC)
                                                        || (`SOFT.state_q[f] == JOB_READY)))
                  || !first_q[interp_start_slot[k]][entry_slot[f]])
    end
  end

  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_before
    `SOFT_CHECK(q_before_self, !before_q[i][i])
  end

  // Admission order: a strict total order over the live soft jobs
  function automatic slots_t first_column(input int j);
    slots_t column;
    for (int i = 0; i < OBUF_SLOTS; i++) begin
      column[i] = first_q[i][j];
    end
    return column;
  endfunction

  for (genvar i = 0; i < OBUF_SLOTS; i++) begin : g_first
    `SOFT_CHECK(q_first_self, !first_q[i][i])
    `SOFT_CHECK(q_first_fresh,
                !((state_q[i] == SHADOW_TAKEN) || (state_q[i] == SHADOW_ENDED)
                  || (state_q[i] == SHADOW_JUDGED)) || (first_column(
                i) == '0))
    for (genvar j = 0; j < OBUF_SLOTS; j++) begin : g_pair
      if (j != i) begin : g_other
        `SOFT_CHECK(q_first_pair, !(live[i] && live[j]) || (first_q[i][j] != first_q[j][i]))
        for (genvar k = 0; k < OBUF_SLOTS; k++) begin : g_third
          if ((k != i) && (k != j)) begin : g_other
            `SOFT_CHECK(
                q_first_chain,
                !(live[i] && live[j] && live[k] && first_q[i][j] && first_q[j][k]) || first_q[i][k])
          end
        end
      end
    end
  end

  `SOFT_CHECK(
      q_abort_done,
      !`SOFT.abort_valid_q || (`SOFT.done_valid_q && (`SOFT.abort_job_q == `SOFT.done_job_q)))
  `SOFT_CHECK(
      q_admit_entry,
      !(`ADMIT.admit_valid_q && `ADMIT.admit_q.admitted) || ((`SOFT.state_q[`ADMIT.admit_q.info.rec] == JOB_QUEUED) && (`SOFT.info_q[`ADMIT.admit_q.info.rec].job == `ADMIT.admit_q.info.job) && !`SOFT.rec_done_q[`ADMIT.admit_q.info.rec]))

  // A result of a job aborted in the last cycle
  logic late_result;

  always_comb begin
    late_result = 1'b0;
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      late_result |= corr_result_valid_i[k] && holds(corr_stale_q[k], corr_result_i[k].job, job_q);
    end
  end

  // -------------------------------------------------------------------------
  // Reachability

  `SOFT_COVER(c_soft_corrected,
              rel_fire && admitted_q[offer_slot] && (rel.side.outcome == OUTCOME_CORRECTED))
  `SOFT_COVER(c_integrity, rel_fire && (rel.side.reason == REASON_INTEGRITY))
  `SOFT_COVER(c_soft_failed, rel_fire && (rel.side.reason == REASON_SOFT_FAILED))
  `SOFT_COVER(c_expired, rel_fire && (rel.side.reason == REASON_EXPIRED))
  `SOFT_COVER(c_refused, rel_fire && (rel.side.reason == REASON_NOT_ADMITTED))
  `SOFT_COVER(c_abort_sel, (abort_valid != '0) && sel_q[final_slot])
  `SOFT_COVER(c_abort_reenc, (abort_valid != '0) && reenc_all[final_slot])
  `SOFT_COVER(c_abort_psel, (abort_valid != '0) && psel_all[final_slot])
  `SOFT_COVER(c_abort_corr, (abort_valid != '0) && corr_all[final_slot])
  `SOFT_COVER(c_abort_grant, (abort_valid != '0) && corr_go_all[final_slot])
  `SOFT_COVER(c_late_message, (rec_done_valid_i && holds(sel_stale_q, rec_done_job_i, job_q
              )) || late_result)
  if (WORDS_MAX != 1) begin : g_cover_words
    `SOFT_COVER(c_two_live, $countones(live) >= 2)
    `SOFT_COVER(c_slot_reuse_soft, admit_valid && admit.admitted && used_q[take_slot])
  end

  // Both engines at once. A job bound to engine 0 while engine 0 holds a job and engine 1 none
  // is a tie, because the estimate of an idle engine is E_prep, which no engine goes below. At
  // four slots at most four jobs are pending, so four expiries in one cycle is the most.
  if (SOFT_ENGINES > 1) begin : g_cover_engines
    slots_t on_engine0;
    slots_t on_engine1;

    always_comb begin
      for (int i = 0; i < OBUF_SLOTS; i++) begin
        on_engine0[i] = live[i] && (bound_q[i] == soft_engine_t'(0));
        on_engine1[i] = live[i] && (bound_q[i] == soft_engine_t'(1));
      end
    end

    `SOFT_COVER(c_bind_engine1,
                admit_valid && admit.admitted && (admit.engine == soft_engine_t'(1)))
    `SOFT_COVER(c_tie_engine0,
                admit_valid && admit.admitted && (admit.engine == soft_engine_t'(0))
                && ((on_engine0 & ~(slots_t'(1) << admit_slot)) != '0) && (on_engine1 == '0))
    `SOFT_COVER(c_both_decisions, &(dec_valid_i & dec_ready))
    `SOFT_COVER(c_both_grants, &commit_go)
    `SOFT_COVER(c_both_commit_ends, &answer_commit)
    `SOFT_COVER(c_expire_four, $countones(expiring & live) >= 4)
  end

endmodule : brc_sched_soft_formal

`undef SOFT_CHECK
`undef SOFT_ASSUME
`undef SOFT_COVER
`undef SCHED
`undef SOFT
`undef URGENCY
`undef TABLE
`undef FREE
`undef CAND
`undef ADMIT
`undef ENGINE
