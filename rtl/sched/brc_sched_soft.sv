// Soft job control

`include "brc_assert.svh"

module brc_sched_soft
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS   = 64,
    parameter int P            = 8,
    parameter int SOFT_ENGINES = 2
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Candidate, one cycle after its verdict
    input logic                         cand_valid_i,
    input brc_job_tag_t                 cand_job_i,
    input logic         [ STREAM_W-1:0] cand_stream_i,
    input brc_geom_t                    cand_geom_i,
    input logic         [ERASCNT_W-1:0] cand_rho_i,
    input logic                         cand_soft_en_i,
    input logic         [    ETA_W-1:0] cand_eta_i,
    input logic         [ BUDGET_W-1:0] cand_budget_i,
    input rel_t                         cand_rel_keep_i,
    input rel_t                         cand_rel_fix_i,

    // Verdict that needs no admission decision, in the slot a candidate would take
    input logic         pass_valid_i,
    input brc_job_tag_t pass_job_i,

    // Guarded urgency of every stream, the output order and the beats each stream holds
    input time_t                  ug_i    [STREAMS],
    input logic     [STREAMS-1:0] before_i[STREAMS],
    input backlog_t               rem_i   [STREAMS],

    // Total backlog test against the shortest deadline
    input  logic     backlog_long_i,
    input  logic     backlog_wait_i,
    input  backlog_t backlog_limit_i,
    output logic     backlog_fits_o,

    // Store level
    input logic             reserve_low_i,
    input logic             slot_freed_i,
    input logic [JOB_W-1:0] slot_freed_slot_i,

    // Admission decision
    output logic       admit_valid_o,
    output brc_admit_t admit_o,

    // Verdict passed through, in the cycle its admission decision would come out
    output logic         pass_valid_o,
    output brc_job_tag_t pass_job_o,

    // End of a soft job
    output logic                        done_valid_o,
    output brc_job_tag_t                done_job_o,
    output soft_engine_t                done_engine_o,
    output brc_outcome_e                done_outcome_o,
    output brc_reason_e                 done_reason_o,
    output logic         [ERRCNT_W-1:0] done_err_count_o,
    output logic         [    TV_W-1:0] done_tv_index_o,

    // Record written
    input logic         rec_done_valid_i,
    input brc_job_tag_t rec_done_job_i,

    // Soft engines
    output logic             [SOFT_ENGINES-1:0] reenc_start_valid_o,
    output brc_soft_job_t    [SOFT_ENGINES-1:0] reenc_start_o,
    input  logic             [SOFT_ENGINES-1:0] reenc_start_ready_i,
    input  logic             [SOFT_ENGINES-1:0] reenc_done_valid_i,
    input  brc_job_tag_t     [SOFT_ENGINES-1:0] reenc_done_job_i,
    input  logic             [SOFT_ENGINES-1:0] interp_load_free_i,
    output logic             [SOFT_ENGINES-1:0] interp_start_valid_o,
    output brc_soft_job_t    [SOFT_ENGINES-1:0] interp_start_o,
    input  logic             [SOFT_ENGINES-1:0] interp_start_ready_i,
    input  logic             [SOFT_ENGINES-1:0] interp_done_valid_i,
    input  brc_job_tag_t     [SOFT_ENGINES-1:0] interp_done_job_i,
    input  logic             [SOFT_ENGINES-1:0] dec_valid_i,
    input  brc_decision_t    [SOFT_ENGINES-1:0] dec_i,
    output logic             [SOFT_ENGINES-1:0] dec_ready_o,
    output logic             [SOFT_ENGINES-1:0] corr_start_valid_o,
    output brc_soft_job_t    [SOFT_ENGINES-1:0] corr_start_o,
    input  logic             [SOFT_ENGINES-1:0] corr_start_ready_i,
    input  logic             [SOFT_ENGINES-1:0] corr_result_valid_i,
    input  brc_corr_result_t [SOFT_ENGINES-1:0] corr_result_i,
    output logic             [SOFT_ENGINES-1:0] commit_go_o,
    output brc_job_tag_t     [SOFT_ENGINES-1:0] commit_job_o,
    input  logic             [SOFT_ENGINES-1:0] commit_done_valid_i,
    input  brc_commit_done_t [SOFT_ENGINES-1:0] commit_done_i,
    output logic             [SOFT_ENGINES-1:0] abort_valid_o,
    output brc_job_tag_t     [SOFT_ENGINES-1:0] abort_job_o,

    // Engines holding a job past its queue
    output logic [SOFT_ENGINES_MAX-1:0] engine_busy_o
);

  localparam int ENTRIES = soft_entries(SOFT_ENGINES);
  localparam int SUM_W = JOB_SPAN_W + REC_W;
  localparam int WAIT_MAX = 4;
  localparam int COUNT_W = REC_W + 1;

  typedef logic [REC_W-1:0] entry_t;
  typedef logic [ENTRIES-1:0] mask_t;

  if (SOFT_ENGINES < 1 || SOFT_ENGINES > SOFT_ENGINES_MAX) begin : g_bad_engines
    $error("SOFT_ENGINES must be from 1 to %0d", SOFT_ENGINES_MAX);
  end

  function automatic logic [COUNT_W-1:0] popcount(input mask_t mask);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      count = count + COUNT_W'(mask[e]);
    end
    return count;
  endfunction

  // -------------------------------------------------------------------------
  // Job entries

  brc_job_state_e                state_q      [     ENTRIES];
  brc_job_state_e                state_d      [     ENTRIES];
  brc_soft_job_t                 info_q       [     ENTRIES];
  soft_engine_t                  engine_q     [     ENTRIES];
  logic           [STREAM_W-1:0] stream_q     [     ENTRIES];
  logic           [BUDGET_W-1:0] budget_q     [     ENTRIES];
  job_span_t                     charge_q     [SOFT_ENGINES] [ENTRIES];
  job_span_t                     decide_q     [     ENTRIES];
  job_span_t                     corr_q       [     ENTRIES];
  time_t                         prep_end_q   [     ENTRIES];
  brc_job_tag_t                  job_q        [     ENTRIES];
  mask_t                         rec_done_q;
  mask_t                         rec_done_d;
  mask_t                         abort_need_q;
  mask_t                         abort_need_d;
  brc_outcome_e                  outcome_q    [     ENTRIES];
  brc_outcome_e                  outcome_d    [     ENTRIES];
  brc_reason_e                   reason_q     [     ENTRIES];
  brc_reason_e                   reason_d     [     ENTRIES];
  logic           [ERRCNT_W-1:0] err_count_q  [     ENTRIES];
  logic           [    TV_W-1:0] tv_index_q   [     ENTRIES];

  mask_t                         is_free;
  mask_t                         is_queued;
  mask_t                         is_reenc;
  mask_t                         is_ready;
  mask_t                         is_interp;
  mask_t                         is_corr;
  mask_t                         is_commit;
  mask_t                         is_final;
  mask_t                         waiting;
  mask_t                         pending;
  mask_t                         own_q        [SOFT_ENGINES];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      is_free[e]   = (state_q[e] == JOB_FREE);
      is_queued[e] = (state_q[e] == JOB_QUEUED);
      is_reenc[e]  = (state_q[e] == JOB_REENC);
      is_ready[e]  = (state_q[e] == JOB_READY);
      is_interp[e] = (state_q[e] == JOB_INTERP);
      is_corr[e]   = (state_q[e] == JOB_CORR);
      is_commit[e] = (state_q[e] == JOB_COMMIT);
      is_final[e]  = (state_q[e] == JOB_FINAL);
    end
    waiting = is_queued | is_reenc | is_ready;
    pending = waiting | is_interp | is_corr;
    for (int e = 0; e < ENTRIES; e++) begin
      job_q[e] = info_q[e].job;
    end
  end

  // Age matrix: bit f of row e is set while entry f is older than entry e. A new entry
  // takes every live entry as older and is cleared from every other row.
  mask_t age_q[ENTRIES];

  // Set when any entry of a state mask is older than the entry
  function automatic mask_t older_any(input mask_t states, input mask_t age[ENTRIES]);
    mask_t found;
    for (int e = 0; e < ENTRIES; e++) begin
      found[e] = ((states & age[e]) != '0);
    end
    return found;
  endfunction

  // Oldest pending job, a cycle behind
  mask_t                               oldest_q;

  // -------------------------------------------------------------------------
  // Admission

  time_t                               start_base      [SOFT_ENGINES];
  time_t                               start_hold      [SOFT_ENGINES];
  logic             [       SUM_W-1:0] waiting_charge  [SOFT_ENGINES];
  job_span_t                           decide_max      [SOFT_ENGINES];
  job_span_t                           corr_max        [SOFT_ENGINES];
  job_span_t                           charge_min      [SOFT_ENGINES];
  time_t                               corr_free       [SOFT_ENGINES];
  logic             [SOFT_ENGINES-1:0] interp_busy;
  logic                                admit_room;
  mask_t                               alloc_pick;
  brc_sched_entry_t                    new_entry;
  job_span_t                           new_charge      [SOFT_ENGINES];
  time_t                               new_estimate;
  logic             [    STREAM_W-1:0] cand_query;
  backlog_t                            cand_backlog;

  // The queue holds four waiting jobs, whatever their engines. No job is taken while the total
  // backlog test drains the soft path.
  logic                                backlog_drain_q;

  assign admit_room = (popcount(waiting) < COUNT_W'(WAIT_MAX)) && !backlog_drain_q;

  brc_sched_admit #(
      .P           (P),
      .SOFT_ENGINES(SOFT_ENGINES),
      .ENTRIES     (ENTRIES)
  ) u_admit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .cand_valid_i    (cand_valid_i),
      .cand_job_i      (cand_job_i),
      .cand_stream_i   (cand_stream_i),
      .cand_geom_i     (cand_geom_i),
      .cand_rho_i      (cand_rho_i),
      .cand_soft_en_i  (cand_soft_en_i),
      .cand_eta_i      (cand_eta_i),
      .cand_budget_i   (cand_budget_i),
      .cand_rel_keep_i (cand_rel_keep_i),
      .cand_rel_fix_i  (cand_rel_fix_i),
      .pass_valid_i    (pass_valid_i),
      .pass_job_i      (pass_job_i),
      .ug_i            (ug_i),
      .query_stream_o  (cand_query),
      .backlog_i       (cand_backlog),
      .start_base_i    (start_base),
      .start_hold_i    (start_hold),
      .waiting_charge_i(waiting_charge),
      .decide_max_i    (decide_max),
      .corr_max_i      (corr_max),
      .charge_min_i    (charge_min),
      .corr_free_i     (corr_free),
      .room_i          (admit_room),
      .free_i          (is_free),
      .ahead_i         ((pending | is_commit) != '0),
      .alloc_o         (alloc_pick),
      .entry_o         (new_entry),
      .charge_o        (new_charge),
      .estimate_o      (new_estimate),
      .admit_valid_o   (admit_valid_o),
      .admit_o         (admit_o),
      .pass_valid_o    (pass_valid_o),
      .pass_job_o      (pass_job_o)
  );

  // -------------------------------------------------------------------------
  // Output backlog ahead of each job's stream

  localparam int QUERIES = ENTRIES + 1;

  logic     [STREAM_W-1:0] query_stream [QUERIES];
  backlog_t                backlog      [QUERIES];
  backlog_t                entry_backlog[ENTRIES];

  // A free entry asks for the stream of the job being decided. The entry that takes the job then
  // has its sum in time for the first expiry test that reads its own urgency. The streams are
  // registered, because the state decode in front of the row select is too slow otherwise.
  logic     [STREAM_W-1:0] entry_query_q[ENTRIES];

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_query_q[e] <= is_free[e] ? new_entry.stream : stream_q[e];
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      query_stream[e] = entry_query_q[e];
    end
    query_stream[ENTRIES] = cand_query;
  end

  logic     backlog_fits;
  backlog_t backlog_total;

  brc_sched_backlog #(
      .QUERIES(QUERIES)
  ) u_backlog (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .before_i      (before_i),
      .rem_i         (rem_i),
      .query_stream_i(query_stream),
      .backlog_o     (backlog),
      .limit_i       (backlog_limit_i),
      .total_o       (backlog_total),
      .fits_o        (backlog_fits)
  );

  assign backlog_fits_o = backlog_fits;

  // Drain the soft path while a long word is in the block, or a lower shortest deadline waits,
  // and the total backlog is over its limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_drain_q <= 1'b0;
    end else begin
      backlog_drain_q <= (backlog_long_i || backlog_wait_i) && !backlog_fits;
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_backlog[e] = backlog[e];
    end
  end

  assign cand_backlog = backlog[ENTRIES];

  // -------------------------------------------------------------------------
  // Expiry

  mask_t expire;
  mask_t dispatch_try;

  brc_sched_expiry #(
      .OBUF_SLOTS  (OBUF_SLOTS),
      .SOFT_ENGINES(SOFT_ENGINES),
      .ENTRIES     (ENTRIES)
  ) u_expiry (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_i),
      .ug_i             (ug_i),
      .alloc_i          (alloc_pick),
      .pending_i        (pending),
      .waiting_i        (waiting),
      .oldest_i         (oldest_q),
      .dispatch_try_i   (dispatch_try),
      .stream_i         (stream_q),
      .engine_i         (engine_q),
      .budget_i         (budget_q),
      .corr_i           (corr_q),
      .job_i            (job_q),
      .backlog_i        (entry_backlog),
      .interp_busy_i    (interp_busy),
      .corr_free_i      (corr_free),
      .reserve_low_i    (reserve_low_i),
      .slot_freed_i     (slot_freed_i),
      .slot_freed_slot_i(slot_freed_slot_i),
      .drain_i          (backlog_drain_q),
      .expire_o         (expire)
  );

  // -------------------------------------------------------------------------
  // Engines

  mask_t          match_rec;
  mask_t          retire_pick;
  brc_job_tag_t   retire_job;
  mask_t          retire_abort;

  mask_t          move         [SOFT_ENGINES];
  brc_job_state_e move_state   [SOFT_ENGINES] [ENTRIES];
  brc_outcome_e   move_outcome [SOFT_ENGINES] [ENTRIES];
  brc_reason_e    move_reason  [SOFT_ENGINES] [ENTRIES];
  mask_t          commit_take  [SOFT_ENGINES];
  mask_t          engine_try   [SOFT_ENGINES];

  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_engine
    brc_sched_engine #(
        .ENTRIES(ENTRIES)
    ) u_engine (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .time_i              (time_i),
        .own_i               (own_q[k]),
        .queued_i            (is_queued),
        .reenc_i             (is_reenc),
        .ready_i             (is_ready),
        .interp_i            (is_interp),
        .corr_i              (is_corr),
        .commit_i            (is_commit),
        .final_i             (is_final),
        .rec_done_i          (rec_done_q),
        .expire_i            (expire),
        .age_i               (age_q),
        .info_i              (info_q),
        .charge_i            (charge_q[k]),
        .decide_i            (decide_q),
        .corr_span_i         (corr_q),
        .prep_end_i          (prep_end_q),
        .abort_i             ((retire_abort & own_q[k]) != '0),
        .abort_job_i         (retire_job),
        .reenc_start_valid_o (reenc_start_valid_o[k]),
        .reenc_start_o       (reenc_start_o[k]),
        .reenc_start_ready_i (reenc_start_ready_i[k]),
        .reenc_done_valid_i  (reenc_done_valid_i[k]),
        .reenc_done_job_i    (reenc_done_job_i[k]),
        .interp_load_free_i  (interp_load_free_i[k]),
        .interp_start_valid_o(interp_start_valid_o[k]),
        .interp_start_o      (interp_start_o[k]),
        .interp_start_ready_i(interp_start_ready_i[k]),
        .interp_done_valid_i (interp_done_valid_i[k]),
        .interp_done_job_i   (interp_done_job_i[k]),
        .dec_valid_i         (dec_valid_i[k]),
        .dec_i               (dec_i[k]),
        .dec_ready_o         (dec_ready_o[k]),
        .corr_start_valid_o  (corr_start_valid_o[k]),
        .corr_start_o        (corr_start_o[k]),
        .corr_start_ready_i  (corr_start_ready_i[k]),
        .corr_result_valid_i (corr_result_valid_i[k]),
        .corr_result_i       (corr_result_i[k]),
        .commit_go_o         (commit_go_o[k]),
        .commit_job_o        (commit_job_o[k]),
        .commit_done_valid_i (commit_done_valid_i[k]),
        .commit_done_i       (commit_done_i[k]),
        .move_o              (move[k]),
        .move_state_o        (move_state[k]),
        .move_outcome_o      (move_outcome[k]),
        .move_reason_o       (move_reason[k]),
        .commit_take_o       (commit_take[k]),
        .dispatch_try_o      (engine_try[k]),
        .interp_busy_o       (interp_busy[k]),
        .start_base_o        (start_base[k]),
        .start_hold_o        (start_hold[k]),
        .waiting_charge_o    (waiting_charge[k]),
        .decide_max_o        (decide_max[k]),
        .corr_max_o          (corr_max[k]),
        .charge_min_o        (charge_min[k]),
        .corr_free_o         (corr_free[k])
    );
  end

  // Gather the dispatch attempts and the completions, each engine naming only its own entries
  mask_t finish;

  always_comb begin
    dispatch_try = '0;
    finish       = '0;
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      dispatch_try = dispatch_try | engine_try[k];
      for (int e = 0; e < ENTRIES; e++) begin
        finish[e] = finish[e] || (move[k][e] && (move_state[k][e] == JOB_FINAL));
      end
    end
  end

  // The record of a queued job is written once
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match_rec[e] = rec_done_valid_i && is_queued[e] && !rec_done_q[e]
                     && (info_q[e].job == rec_done_job_i);
    end
  end

  // -------------------------------------------------------------------------
  // Entry update

  // Retire the oldest final entry, so that a later job never delays an earlier one
  assign retire_pick  = is_final & ~older_any(is_final, age_q);
  assign retire_abort = retire_pick & abort_need_q;

  always_comb begin
    retire_job = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (retire_pick[e]) begin
        retire_job = retire_job | job_q[e];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      state_d[e]      = state_q[e];
      outcome_d[e]    = outcome_q[e];
      reason_d[e]     = reason_q[e];
      rec_done_d[e]   = rec_done_q[e] || match_rec[e];
      abort_need_d[e] = abort_need_q[e];

      if (is_free[e]) begin
        if (alloc_pick[e]) begin
          state_d[e]    = JOB_QUEUED;
          rec_done_d[e] = 1'b0;
        end
      end else if (is_final[e]) begin
        if (retire_pick[e]) begin
          state_d[e] = JOB_FREE;
        end
      end else if (expire[e]) begin
        state_d[e]      = JOB_FINAL;
        outcome_d[e]    = OUTCOME_UNCORRECTABLE;
        reason_d[e]     = REASON_EXPIRED;
        abort_need_d[e] = !(is_queued[e] && rec_done_q[e]);
      end else begin
        for (int k = 0; k < SOFT_ENGINES; k++) begin
          if (move[k][e]) begin
            state_d[e] = move_state[k][e];
          end
        end
        if (finish[e]) begin
          abort_need_d[e] = 1'b0;
          for (int k = 0; k < SOFT_ENGINES; k++) begin
            if (move[k][e]) begin
              outcome_d[e] = move_outcome[k][e];
              reason_d[e]  = move_reason[k][e];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        state_q[e] <= JOB_FREE;
      end
      rec_done_q   <= '0;
      abort_need_q <= '0;
    end else begin
      state_q      <= state_d;
      rec_done_q   <= rec_done_d;
      abort_need_q <= abort_need_d;
    end
  end

  // Update the age matrix on allocation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        age_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_pick[e]) begin
          age_q[e] <= ~is_free;
        end else begin
          age_q[e] <= age_q[e] & ~alloc_pick;
        end
      end
    end
  end

  // Entry data
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      outcome_q[e] <= outcome_d[e];
      reason_q[e]  <= reason_d[e];
      if (alloc_pick[e]) begin
        info_q[e]     <= new_entry.info;
        info_q[e].rec <= entry_t'(e);
        stream_q[e]   <= new_entry.stream;
        budget_q[e]   <= new_entry.budget;
        decide_q[e]   <= new_entry.decide;
        corr_q[e]     <= new_entry.corr;
        prep_end_q[e] <= new_entry.prep_end;
        for (int k = 0; k < SOFT_ENGINES; k++) begin
          charge_q[k][e] <= new_charge[k];
        end
        err_count_q[e] <= '0;
        tv_index_q[e]  <= '0;
      end
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        if (commit_take[k][e]) begin
          err_count_q[e] <= corr_result_i[k].err_count;
          tv_index_q[e]  <= corr_result_i[k].tv_index;
        end
      end
    end
  end

  // Bind the entry to its engine. Each engine's live entries are registered beside it, to keep
  // the engine compare off the handoff paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        engine_q[e] <= '0;
      end
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        own_q[k] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_pick[e]) begin
          engine_q[e] <= new_entry.engine;
        end
      end
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        for (int e = 0; e < ENTRIES; e++) begin
          own_q[k][e] <= (state_d[e] != JOB_FREE)
                       && ((alloc_pick[e] ? new_entry.engine : engine_q[e]) == soft_engine_t'(k));
        end
      end
    end
  end

  // Find the oldest pending job a cycle ahead of the reserve rule
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oldest_q <= '0;
    end else begin
      oldest_q <= pending & ~older_any(pending, age_q);
    end
  end

  // -------------------------------------------------------------------------
  // Engine busy states

  logic  [SOFT_ENGINES_MAX-1:0] engine_busy_q;
  mask_t                        held_d;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      held_d[e] = (state_d[e] == JOB_REENC) || (state_d[e] == JOB_READY)
                  || (state_d[e] == JOB_INTERP) || (state_d[e] == JOB_CORR)
                  || (state_d[e] == JOB_COMMIT);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_busy_q <= '0;
    end else begin
      engine_busy_q <= '0;
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        engine_busy_q[k] <= (held_d & own_q[k]) != '0;
      end
    end
  end

  assign engine_busy_o = engine_busy_q;

  // -------------------------------------------------------------------------
  // Outputs

  logic                            done_valid_q;
  brc_job_tag_t                    done_job_q;
  soft_engine_t                    done_engine_q;
  brc_outcome_e                    done_outcome_q;
  brc_reason_e                     done_reason_q;
  logic         [    ERRCNT_W-1:0] done_err_count_q;
  logic         [        TV_W-1:0] done_tv_index_q;
  logic         [SOFT_ENGINES-1:0] abort_valid_q;
  brc_job_tag_t                    abort_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      abort_valid_q <= '0;
    end else begin
      done_valid_q <= (retire_pick != '0);
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        abort_valid_q[k] <= ((retire_abort & own_q[k]) != '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (retire_pick[e]) begin
        done_job_q       <= job_q[e];
        done_engine_q    <= engine_q[e];
        done_outcome_q   <= outcome_q[e];
        done_reason_q    <= reason_q[e];
        done_err_count_q <= (outcome_q[e] == OUTCOME_CORRECTED) ? err_count_q[e] : '0;
        done_tv_index_q  <= (outcome_q[e] == OUTCOME_CORRECTED) ? tv_index_q[e] : '0;
        abort_job_q      <= job_q[e];
      end
    end
  end

  assign done_valid_o     = done_valid_q;
  assign done_job_o       = done_job_q;
  assign done_engine_o    = done_engine_q;
  assign done_outcome_o   = done_outcome_q;
  assign done_reason_o    = done_reason_q;
  assign done_err_count_o = done_err_count_q;
  assign done_tv_index_o  = done_tv_index_q;
  assign abort_valid_o    = abort_valid_q;

  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_abort
    assign abort_job_o[k] = abort_job_q;
  end

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  // Tags aborted in this and the last cycle, whose late messages are dropped
  logic         abort_any;
  brc_job_tag_t abort_last_q;
  logic         abort_last_valid_q;

  assign abort_any = (abort_valid_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_last_valid_q <= 1'b0;
      abort_last_q       <= '0;
    end else begin
      abort_last_valid_q <= abort_any;
      abort_last_q       <= abort_job_q;
    end
  end

  // Admission estimate of every entry: the job's finish bound
  time_t estimate_q[ENTRIES];

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (alloc_pick[e]) begin
        estimate_q[e] <= new_estimate;
      end
    end
  end

  function automatic logic one_hot(input mask_t mask);
    return (mask != '0) && ((mask & (mask - 1'b1)) == '0);
  endfunction

  function automatic logic known_tag(input brc_job_tag_t tag, input mask_t expected,
                                     input mask_t states, input brc_soft_job_t info[ENTRIES],
                                     input logic aborted, input brc_job_tag_t abort_tag,
                                     input logic last, input brc_job_tag_t last_tag);
    logic found;
    found = (aborted && (abort_tag == tag)) || (last && (last_tag == tag));
    for (int e = 0; e < ENTRIES; e++) begin
      if ((expected[e] || states[e]) && (info[e].job == tag)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic rec_done_known;

  assign rec_done_known = known_tag(
      rec_done_job_i,
      is_queued,
      is_final,
      info_q,
      abort_any,
      abort_job_q,
      abort_last_valid_q,
      abort_last_q
  );

  // Every admitted job that completes does so by its admission estimate on its own engine. A job
  // that expires does not complete, and an expiry ahead only brings the others forward.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_finish
    time_t estimate;

    // Read the entry through a net, because the proof front end takes no array operand here
    assign estimate = estimate_q[e];

    `BRC_ASSERT(a_finish_bound, !finish[e] || !earlier(estimate, time_i), clk_i, rst_ni)
  end

  `BRC_ASSERT(a_retire_one, (is_final == '0) || one_hot(retire_pick), clk_i, rst_ni)

  // The drain follows the test and the total two cycles late, and no job is admitted during it
  logic backlog_on_last_q;
  logic backlog_over_last_q;
  logic backlog_over_prev_q;
  logic backlog_drain_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_on_last_q    <= 1'b0;
      backlog_over_last_q  <= 1'b0;
      backlog_over_prev_q  <= 1'b0;
      backlog_drain_last_q <= 1'b0;
    end else begin
      backlog_on_last_q    <= backlog_long_i || backlog_wait_i;
      backlog_over_last_q  <= backlog_total > backlog_limit_i;
      backlog_over_prev_q  <= backlog_over_last_q;
      backlog_drain_last_q <= backlog_drain_q;
    end
  end

`ifndef FORMAL
  `BRC_ASSERT(a_drain_test, backlog_drain_q == (backlog_on_last_q && backlog_over_prev_q), clk_i,
              rst_ni)
`endif
  `BRC_ASSERT(a_drain_refused, !(admit_valid_o && admit_o.admitted && backlog_drain_last_q), clk_i,
              rst_ni)
  `BRC_COVER(c_drain_refused, admit_valid_o && !admit_o.admitted && backlog_drain_last_q, clk_i,
             rst_ni)

  // The age matrix orders every pair of live entries one way, and no entry against itself
  for (genvar e = 0; e < ENTRIES; e++) begin : g_age
    `BRC_ASSERT(a_age_self, !age_q[e][e], clk_i, rst_ni)
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      `BRC_ASSERT(a_age_order, is_free[e] || is_free[f] || (age_q[e][f] != age_q[f][e]), clk_i,
                  rst_ni)
    end
  end

  // An expired job ends within EXPIRE_END cycles, whatever the number of jobs expiring with it.
  // At most four waiting jobs and three of each engine are pending or final when the expiry
  // fires. Entries retire one a cycle, oldest first, and the end and the abort come out one cycle
  // after the retirement.
  localparam int PENDING_MAX = WAIT_MAX + 3 * SOFT_ENGINES;
  localparam int EXPIRE_END = PENDING_MAX + 1;
  localparam int WAIT_W = 4;

  logic [WAIT_W-1:0] expire_wait_q[ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        expire_wait_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (expire[e] && !is_free[e] && !is_final[e]) begin
          expire_wait_q[e] <= WAIT_W'(1);
        end else if (!is_final[e] || retire_pick[e]) begin
          expire_wait_q[e] <= '0;
        end else if ((expire_wait_q[e] != '0) && (expire_wait_q[e] != '1)) begin
          expire_wait_q[e] <= expire_wait_q[e] + 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_expire_end
    logic [WAIT_W-1:0] expire_wait;

    assign expire_wait = expire_wait_q[e];

    `BRC_ASSERT(a_expire_end, expire_wait < WAIT_W'(EXPIRE_END), clk_i, rst_ni)
  end

  // Queue occupancy
  `BRC_ASSERT(a_waiting_max, popcount(waiting) <= COUNT_W'(WAIT_MAX), clk_i, rst_ni)

  // A job in COMMIT never ends as expired
  mask_t commit_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_last_q <= '0;
    end else begin
      commit_last_q <= is_commit;
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_commit_kept
    brc_reason_e reason;

    assign reason = reason_q[e];

    `BRC_ASSERT(a_commit_kept, !(commit_last_q[e] && is_final[e]) || (reason != REASON_EXPIRED),
                clk_i, rst_ni)
  end

  // Each admission leaves its job queued a cycle later, on the engine that the decision names
  localparam int ENTRY_W = $clog2(ENTRIES);

  logic [ENTRY_W-1:0] admit_entry;

  assign admit_entry = admit_o.info.rec[ENTRY_W-1:0];

  `BRC_ASSERT(
      a_admit_entry,
      !(admit_valid_o && admit_o.admitted) || ((int'(admit_o.info.rec) < ENTRIES) && is_queued[admit_entry] && !rec_done_q[admit_entry] && (job_q[admit_entry] == admit_o.info.job) && (engine_q[admit_entry] == admit_o.engine)),
      clk_i, rst_ni)

  // At most PENDING_MAX entries are live. That many jobs at most are pending or in COMMIT, and
  // while an entry is final one entry retires in every cycle, also in one that admits a job.
  `BRC_ASSERT(a_entry_spare, is_free != '0, clk_i, rst_ni)
  `BRC_ASSERT(a_entry_live, popcount(~is_free) <= COUNT_W'(PENDING_MAX), clk_i, rst_ni)

  // An abort goes to the engine of the job that expired with it, and to no other
  `BRC_ASSERT(a_abort_one, (abort_valid_o & (abort_valid_o - 1'b1)) == '0, clk_i, rst_ni)
  for (genvar k = 0; k < SOFT_ENGINES; k++) begin : g_abort_check
    `BRC_ASSERT(a_abort_expired,
                !abort_valid_o[k] || (done_valid_o && (done_job_o == abort_job_o[k]) && (done_reason_o == REASON_EXPIRED) && (done_engine_o == soft_engine_t'(k))),
                clk_i, rst_ni)
  end

  // A written record names a queued job, or one that has just expired
  `BRC_ASSERT(a_rec_done_tag, !rec_done_valid_i || rec_done_known, clk_i, rst_ni)

  // Every live entry holds its own record entry and a distinct job
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      `BRC_ASSERT(a_job_unique, is_free[e] || is_free[f] || (info_q[e].job != info_q[f].job), clk_i,
                  rst_ni)
    end
    `BRC_ASSERT(a_rec_own, is_free[e] || (info_q[e].rec == entry_t'(e)), clk_i, rst_ni)
  end

  `BRC_COVER(c_expire_interp, (expire & is_interp) != '0, clk_i, rst_ni)
  `BRC_COVER(c_expire_corr, (expire & is_corr) != '0, clk_i, rst_ni)
  `BRC_COVER(c_dispatch_refused, (dispatch_try & expire) != '0, clk_i, rst_ni)
  `BRC_COVER(c_two_retire, popcount(is_final) > COUNT_W'(1), clk_i, rst_ni)

  // Both engines moving in one cycle
  if (SOFT_ENGINES > 1) begin : g_pair_cover
    `BRC_COVER(c_both_busy, engine_busy_o[1:0] == 2'b11, clk_i, rst_ni)
    `BRC_COVER(c_two_reenc_starts, reenc_start_valid_o[1:0] == 2'b11, clk_i, rst_ni)
    `BRC_COVER(c_two_decisions, (dec_valid_i[1:0] & dec_ready_o[1:0]) == 2'b11, clk_i, rst_ni)
    `BRC_COVER(c_two_commits, commit_done_valid_i[1:0] == 2'b11, clk_i, rst_ni)
    `BRC_COVER(c_expire_ten, popcount(expire & pending) == COUNT_W'(PENDING_MAX), clk_i, rst_ni)
  end
`endif

endmodule : brc_sched_soft
