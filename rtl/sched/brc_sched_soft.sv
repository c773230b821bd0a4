// Soft job control

`include "brc_assert.svh"

module brc_sched_soft
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS = 64,
    parameter int P          = 8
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

    // Guarded urgency of every stream
    input time_t ug_i[STREAMS],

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
    output brc_outcome_e                done_outcome_o,
    output brc_reason_e                 done_reason_o,
    output logic         [ERRCNT_W-1:0] done_err_count_o,
    output logic         [    TV_W-1:0] done_tv_index_o,

    // Soft units
    input  logic             rec_done_valid_i,
    input  brc_job_tag_t     rec_done_job_i,
    output logic             reenc_start_valid_o,
    output brc_soft_job_t    reenc_start_o,
    input  logic             reenc_start_ready_i,
    input  logic             reenc_done_valid_i,
    input  brc_job_tag_t     reenc_done_job_i,
    input  logic             interp_load_free_i,
    output logic             interp_start_valid_o,
    output brc_soft_job_t    interp_start_o,
    input  logic             interp_start_ready_i,
    input  logic             interp_done_valid_i,
    input  brc_job_tag_t     interp_done_job_i,
    input  logic             dec_valid_i,
    input  brc_decision_t    dec_i,
    output logic             dec_ready_o,
    output logic             corr_start_valid_o,
    output brc_soft_job_t    corr_start_o,
    input  logic             corr_start_ready_i,
    input  logic             corr_result_valid_i,
    input  brc_corr_result_t corr_result_i,
    output logic             commit_go_o,
    output brc_job_tag_t     commit_job_o,
    input  logic             commit_done_valid_i,
    input  brc_commit_done_t commit_done_i,
    output logic             abort_valid_o,
    output brc_job_tag_t     abort_job_o
);

  localparam int ENTRIES = REC_ENTRIES;
  localparam int SUM_W = JOB_SPAN_W + REC_W;
  localparam int WAIT_MAX = 4;
  localparam int COUNT_W = REC_W + 1;

  typedef logic [REC_W-1:0] entry_t;
  typedef logic [ENTRIES-1:0] mask_t;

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

  brc_job_state_e                state_q      [ENTRIES];
  brc_job_state_e                state_d      [ENTRIES];
  brc_soft_job_t                 info_q       [ENTRIES];
  logic           [STREAM_W-1:0] stream_q     [ENTRIES];
  logic           [BUDGET_W-1:0] budget_q     [ENTRIES];
  job_span_t                     charge_q     [ENTRIES];
  job_span_t                     decide_q     [ENTRIES];
  job_span_t                     corr_q       [ENTRIES];
  time_t                         prep_end_q   [ENTRIES];
  brc_job_tag_t                  job_q        [ENTRIES];
  mask_t                         rec_done_q;
  mask_t                         rec_done_d;
  mask_t                         abort_need_q;
  mask_t                         abort_need_d;
  brc_outcome_e                  outcome_q    [ENTRIES];
  brc_outcome_e                  outcome_d    [ENTRIES];
  brc_reason_e                   reason_q     [ENTRIES];
  brc_reason_e                   reason_d     [ENTRIES];
  logic           [ERRCNT_W-1:0] err_count_q  [ENTRIES];
  logic           [    TV_W-1:0] tv_index_q   [ENTRIES];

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
  mask_t                         started;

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
    started = is_interp | is_corr | is_commit;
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

  // Order of the jobs, a cycle behind, and the queue head of this cycle
  mask_t oldest_q;
  mask_t queue_head_q;
  mask_t queue_head;

  assign queue_head = is_queued & ~older_any(is_queued, age_q);

  // The engines take a job only while brc_psel can hold one more decision
  logic interp_room;

  assign interp_room = (popcount(is_interp) < COUNT_W'(2));

  // -------------------------------------------------------------------------
  // Admission

  logic                         engine_busy;
  time_t                        start_base;
  logic             [SUM_W-1:0] waiting_charge;
  time_t                        corr_free;
  logic                         admit_room;
  mask_t                        alloc_pick;
  brc_sched_entry_t             new_entry;
  time_t                        new_estimate;

  assign admit_room = (popcount(waiting) < COUNT_W'(WAIT_MAX));

  brc_sched_admit #(
      .P(P)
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
      .start_base_i    (start_base),
      .waiting_charge_i(waiting_charge),
      .corr_free_i     (corr_free),
      .room_i          (admit_room),
      .free_i          (is_free),
      .ahead_i         ((pending | is_commit) != '0),
      .alloc_o         (alloc_pick),
      .entry_o         (new_entry),
      .estimate_o      (new_estimate),
      .admit_valid_o   (admit_valid_o),
      .admit_o         (admit_o),
      .pass_valid_o    (pass_valid_o),
      .pass_job_o      (pass_job_o)
  );

  // -------------------------------------------------------------------------
  // Expiry

  mask_t expire;
  mask_t dispatch_try;

  assign dispatch_try = is_ready & {ENTRIES{interp_start_ready_i && interp_room}};

  brc_sched_expiry #(
      .OBUF_SLOTS(OBUF_SLOTS)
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
      .budget_i         (budget_q),
      .corr_i           (corr_q),
      .job_i            (job_q),
      .engine_busy_i    (engine_busy),
      .corr_free_i      (corr_free),
      .reserve_low_i    (reserve_low_i),
      .slot_freed_i     (slot_freed_i),
      .slot_freed_slot_i(slot_freed_slot_i),
      .expire_o         (expire)
  );

  // -------------------------------------------------------------------------
  // Stage handoffs

  function automatic brc_soft_job_t pick_info(input mask_t pick,
                                              input brc_soft_job_t info[ENTRIES]);
    brc_soft_job_t value;
    value = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick[e]) begin
        value = value | info[e];
      end
    end
    return value;
  endfunction

  mask_t match_rec;
  mask_t match_reenc;
  mask_t match_dec;
  mask_t match_result;
  mask_t match_commit;
  mask_t reenc_pick;
  mask_t interp_pick;
  logic  reenc_go;
  logic  interp_go;
  logic  dec_hit;
  logic  corr_go;
  logic  commit_grant;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match_rec[e]    = rec_done_valid_i && is_queued[e] && !rec_done_q[e]
                        && (info_q[e].job == rec_done_job_i);
      match_reenc[e] = reenc_done_valid_i && is_reenc[e] && (info_q[e].job == reenc_done_job_i);
      match_dec[e] = dec_valid_i && is_interp[e] && (info_q[e].job == dec_i.job);
      match_result[e] = corr_result_valid_i && is_corr[e] && (info_q[e].job == corr_result_i.job);
      match_commit[e] = commit_done_valid_i && is_commit[e] && (info_q[e].job == commit_done_i.job);
    end

    // Oldest queued job whose record is written, one job in REENC or READY at a time
    reenc_pick = queue_head_q & is_queued & rec_done_q & ~expire;
    reenc_go    = (reenc_pick != '0) && ((is_reenc | is_ready) == '0) && interp_load_free_i
                  && reenc_start_ready_i;

    // Ready job that passed the dispatch test, while brc_psel has room for its decision
    interp_pick = is_ready & ~expire;
    interp_go = (interp_pick != '0) && interp_start_ready_i && interp_room;

    // A passing decision moves on together with the corrector start
    dec_hit = (match_dec != '0);
    corr_go     = dec_hit && dec_i.pass && ((match_dec & expire) == '0) && corr_start_ready_i
                  && ((is_corr | is_commit) == '0);

    // Commit only a result that is still in time
    commit_grant = ((match_result & ~expire) != '0) && corr_result_i.ok;
  end

  assign reenc_start_valid_o  = reenc_go;
  assign reenc_start_o        = pick_info(reenc_pick, info_q);
  assign interp_start_valid_o = interp_go;
  assign interp_start_o       = pick_info(interp_pick, info_q);
  assign corr_start_valid_o   = corr_go;
  assign corr_start_o         = pick_info(match_dec, info_q);

  // A failing decision is taken at once. A stale one is left for the abort to clear, so
  // that a passing decision is only ever taken with the corrector start.
  assign dec_ready_o          = dec_hit && (!dec_i.pass || corr_go);

  // -------------------------------------------------------------------------
  // Entry update

  mask_t         retire_pick;
  brc_soft_job_t retire_info;
  brc_job_tag_t  retire_job;

  assign retire_info = pick_info(retire_pick, info_q);
  assign retire_job  = retire_info.job;

  // Retire the oldest final entry, so that a later job never delays an earlier one
  assign retire_pick = is_final & ~older_any(is_final, age_q);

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
        unique case (state_q[e])
          JOB_QUEUED: begin
            if (reenc_go && reenc_pick[e]) begin
              state_d[e] = JOB_REENC;
            end
          end
          JOB_REENC: begin
            if (match_reenc[e]) begin
              state_d[e] = JOB_READY;
            end
          end
          JOB_READY: begin
            if (interp_go) begin
              state_d[e] = JOB_INTERP;
            end
          end
          JOB_INTERP: begin
            if (match_dec[e] && !dec_i.pass) begin
              state_d[e]      = JOB_FINAL;
              outcome_d[e]    = OUTCOME_UNCORRECTABLE;
              reason_d[e]     = REASON_SOFT_FAILED;
              abort_need_d[e] = 1'b0;
            end else if (match_dec[e] && corr_go) begin
              state_d[e] = JOB_CORR;
            end
          end
          JOB_CORR: begin
            if (match_result[e] && !corr_result_i.ok) begin
              state_d[e]      = JOB_FINAL;
              outcome_d[e]    = OUTCOME_UNCORRECTABLE;
              reason_d[e]     = REASON_SOFT_FAILED;
              abort_need_d[e] = 1'b0;
            end else if (match_result[e]) begin
              state_d[e] = JOB_COMMIT;
            end
          end
          JOB_COMMIT: begin
            if (match_commit[e]) begin
              state_d[e] = JOB_FINAL;
              outcome_d[e] = commit_done_i.integrity_ok ? OUTCOME_CORRECTED : OUTCOME_UNCORRECTABLE;
              reason_d[e] = commit_done_i.integrity_ok ? REASON_NONE : REASON_INTEGRITY;
              abort_need_d[e] = 1'b0;
            end
          end
          default: begin
          end
        endcase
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
        info_q[e]      <= new_entry.info;
        info_q[e].rec  <= entry_t'(e);
        stream_q[e]    <= new_entry.stream;
        budget_q[e]    <= new_entry.budget;
        charge_q[e]    <= new_entry.charge;
        decide_q[e]    <= new_entry.decide;
        corr_q[e]      <= new_entry.corr;
        prep_end_q[e]  <= new_entry.prep_end;
        err_count_q[e] <= '0;
        tv_index_q[e]  <= '0;
      end
      if (match_result[e] && commit_grant) begin
        err_count_q[e] <= corr_result_i.err_count;
        tv_index_q[e]  <= corr_result_i.tv_index;
      end
    end
  end

  // Oldest queued job and oldest pending job, a cycle behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q <= '0;
      oldest_q     <= '0;
    end else begin
      queue_head_q <= queue_head;
      oldest_q     <= pending & ~older_any(pending, age_q);
    end
  end

  // -------------------------------------------------------------------------
  // Load of the soft units

  brc_sched_load u_load (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .time_i             (time_i),
      .waiting_i          (waiting),
      .queued_i           (is_queued),
      .reenc_i            (is_reenc),
      .ready_i            (is_ready),
      .interp_i           (is_interp),
      .started_i          (started),
      .queue_head_i       (queue_head),
      .charge_i           (charge_q),
      .decide_i           (decide_q),
      .corr_i             (corr_q),
      .prep_end_i         (prep_end_q),
      .interp_go_i        (interp_go),
      .interp_pick_i      (interp_pick),
      .interp_job_i       (interp_start_o.job),
      .interp_done_valid_i(interp_done_valid_i),
      .interp_done_job_i  (interp_done_job_i),
      .engine_abort_i     ((retire_pick & abort_need_q) != '0),
      .engine_abort_job_i (retire_job),
      .corr_go_i          (corr_go),
      .corr_pick_i        (match_dec),
      .engine_busy_o      (engine_busy),
      .start_base_o       (start_base),
      .waiting_charge_o   (waiting_charge),
      .corr_free_o        (corr_free)
  );

  // -------------------------------------------------------------------------
  // Outputs

  logic                        done_valid_q;
  brc_job_tag_t                done_job_q;
  brc_outcome_e                done_outcome_q;
  brc_reason_e                 done_reason_q;
  logic         [ERRCNT_W-1:0] done_err_count_q;
  logic         [    TV_W-1:0] done_tv_index_q;
  logic                        abort_valid_q;
  brc_job_tag_t                abort_job_q;
  logic                        commit_go_q;
  brc_job_tag_t                commit_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      abort_valid_q <= 1'b0;
      commit_go_q   <= 1'b0;
    end else begin
      done_valid_q  <= (retire_pick != '0);
      abort_valid_q <= ((retire_pick & abort_need_q) != '0);
      commit_go_q   <= commit_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (retire_pick[e]) begin
        done_job_q       <= info_q[e].job;
        done_outcome_q   <= outcome_q[e];
        done_reason_q    <= reason_q[e];
        done_err_count_q <= (outcome_q[e] == OUTCOME_CORRECTED) ? err_count_q[e] : '0;
        done_tv_index_q  <= (outcome_q[e] == OUTCOME_CORRECTED) ? tv_index_q[e] : '0;
        abort_job_q      <= info_q[e].job;
      end
    end
    if (commit_grant) begin
      commit_job_q <= corr_result_i.job;
    end
  end

  assign done_valid_o     = done_valid_q;
  assign done_job_o       = done_job_q;
  assign done_outcome_o   = done_outcome_q;
  assign done_reason_o    = done_reason_q;
  assign done_err_count_o = done_err_count_q;
  assign done_tv_index_o  = done_tv_index_q;
  assign abort_valid_o    = abort_valid_q;
  assign abort_job_o      = abort_job_q;
  assign commit_go_o      = commit_go_q;
  assign commit_job_o     = commit_job_q;

  // The decision's polynomials go to the corrector, not here
  logic unused_dec;
  assign unused_dec = ^{dec_i.index, dec_i.q1_deg, dec_i.q0, dec_i.q1, retire_info};

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  // Tags aborted in this and the last cycle, whose late messages are dropped
  brc_job_tag_t abort_last_q;
  logic         abort_last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_last_valid_q <= 1'b0;
      abort_last_q       <= '0;
    end else begin
      abort_last_valid_q <= abort_valid_o;
      abort_last_q       <= abort_job_o;
    end
  end

  // Admission estimate of every entry: the job's finish bound
  time_t estimate_q[ENTRIES];
  mask_t finish;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (alloc_pick[e]) begin
        estimate_q[e] <= new_estimate;
      end
    end
  end

  // A job completes with its commit, with a failing decision or with a failing correction
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      finish[e] = match_commit[e] || (match_dec[e] && !dec_i.pass)
                  || (match_result[e] && !corr_result_i.ok);
    end
  end

  // Jobs move through brc_interp and brc_psel in admission order
  function automatic logic older_in(input mask_t pick, input mask_t states,
                                    input mask_t age[ENTRIES]);
    return ((pick & older_any(states, age)) != '0);
  endfunction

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
  logic reenc_done_known;
  logic dec_known;
  logic result_known;
  logic commit_known;

  assign rec_done_known = known_tag(
      rec_done_job_i,
      is_queued,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign reenc_done_known = known_tag(
      reenc_done_job_i,
      is_reenc,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign dec_known = known_tag(
      dec_i.job,
      is_interp,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign result_known = known_tag(
      corr_result_i.job,
      is_corr,
      is_final,
      info_q,
      abort_valid_o,
      abort_job_o,
      abort_last_valid_q,
      abort_last_q
  );
  assign commit_known = known_tag(commit_done_i.job, is_commit, '0, info_q, 1'b0, '0, 1'b0, '0);

  // Every admitted job that completes does so by its admission estimate. A job that
  // expires does not complete, and an expiry ahead only brings the others forward.
  for (genvar e = 0; e < ENTRIES; e++) begin : g_finish
    time_t estimate;

    // Read the entry through a net, because the proof front end takes no array operand here
    assign estimate = estimate_q[e];

    `BRC_ASSERT(a_finish_bound, !finish[e] || !earlier(estimate, time_i), clk_i, rst_ni)
  end

  // Starts and decisions in admission order
  `BRC_ASSERT(a_start_order, !interp_go || !older_in(interp_pick, waiting, age_q), clk_i, rst_ni)
  `BRC_ASSERT(a_dec_order, !dec_hit || !older_in(match_dec, is_interp, age_q), clk_i, rst_ni)

  // One queue head, and one entry named by every start
  `BRC_ASSERT(a_head_one, (queue_head_q & (queue_head_q - 1'b1)) == '0, clk_i, rst_ni)
  `BRC_ASSERT(a_reenc_pick_one, !reenc_go || one_hot(reenc_pick), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_pick_one, !interp_go || one_hot(interp_pick), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_pick_one, !corr_go || one_hot(match_dec), clk_i, rst_ni)
  `BRC_ASSERT(a_retire_one, (is_final == '0) || one_hot(retire_pick), clk_i, rst_ni)

  // The age matrix orders every pair of live entries one way, and no entry against itself
  for (genvar e = 0; e < ENTRIES; e++) begin : g_age
    `BRC_ASSERT(a_age_self, !age_q[e][e], clk_i, rst_ni)
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      `BRC_ASSERT(a_age_order, is_free[e] || is_free[f] || (age_q[e][f] != age_q[f][e]), clk_i,
                  rst_ni)
    end
  end

  // An expired job ends within EXPIRE_END cycles, whatever the number of jobs expiring with it.
  // Its entry retires at most seven cycles after the expiry, and the end and the abort come
  // out one cycle later.
  localparam int EXPIRE_END = 8;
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

  // Stage occupancy
  `BRC_ASSERT(a_waiting_max, popcount(waiting) <= COUNT_W'(WAIT_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_reenc_one, popcount(is_reenc | is_ready) <= COUNT_W'(1), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_two, popcount(is_interp) <= COUNT_W'(2), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_one, popcount(is_corr | is_commit) <= COUNT_W'(1), clk_i, rst_ni)
  `BRC_ASSERT(a_one_match, popcount(match_dec) <= COUNT_W'(1), clk_i, rst_ni)

  // Each start and each admission leaves its job in the new state a cycle later, and a job in
  // COMMIT never ends as expired. The starts are registered here rather than checked with |=> and
  // $past, because the proof flow reads no next-cycle implication in these assertions.
  mask_t        reenc_go_q;
  mask_t        interp_go_q;
  mask_t        corr_go_q;
  mask_t        commit_last_q;
  brc_job_tag_t reenc_job_q;
  brc_job_tag_t interp_job_q;
  brc_job_tag_t corr_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_go_q    <= '0;
      interp_go_q   <= '0;
      corr_go_q     <= '0;
      commit_last_q <= '0;
      reenc_job_q   <= '0;
      interp_job_q  <= '0;
      corr_job_q    <= '0;
    end else begin
      reenc_go_q    <= reenc_pick & {ENTRIES{reenc_go}};
      interp_go_q   <= interp_pick & {ENTRIES{interp_go}};
      corr_go_q     <= match_dec & {ENTRIES{corr_go}};
      commit_last_q <= is_commit;
      reenc_job_q   <= reenc_start_o.job;
      interp_job_q  <= interp_start_o.job;
      corr_job_q    <= corr_start_o.job;
    end
  end

  `BRC_ASSERT(a_reenc_started, (reenc_go_q == '0) || known_tag(
              reenc_job_q, reenc_go_q & is_reenc, '0, info_q, 1'b0, '0, 1'b0, '0), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_started, (interp_go_q == '0) || known_tag(
              interp_job_q, interp_go_q & is_interp, '0, info_q, 1'b0, '0, 1'b0, '0), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_started, (corr_go_q == '0) || known_tag(
              corr_job_q, corr_go_q & is_corr, '0, info_q, 1'b0, '0, 1'b0, '0), clk_i, rst_ni)
  `BRC_ASSERT(a_commit_live, !commit_go_o || known_tag(commit_job_o, is_commit, '0, info_q, 1'b0,
                                                       '0, 1'b0, '0), clk_i, rst_ni)

  for (genvar e = 0; e < ENTRIES; e++) begin : g_commit_kept
    brc_reason_e reason;

    assign reason = reason_q[e];

    `BRC_ASSERT(a_commit_kept, !(commit_last_q[e] && is_final[e]) || (reason != REASON_EXPIRED),
                clk_i, rst_ni)
  end

  `BRC_ASSERT(
      a_admit_entry,
      !(admit_valid_o && admit_o.admitted) || (is_queued[admit_o.info.rec] && !rec_done_q[admit_o.info.rec] && (info_q[admit_o.info.rec].job == admit_o.info.job)),
      clk_i, rst_ni)

  // At most seven entries are live. Seven jobs at most are pending or in COMMIT, and while an
  // entry is final one entry retires in every cycle, also in one that admits a job.
  `BRC_ASSERT(a_entry_spare, is_free != '0, clk_i, rst_ni)

  // An abort names the job that expired with it
  `BRC_ASSERT(
      a_abort_expired,
      !abort_valid_o || (done_valid_o && (done_job_o == abort_job_o) && (done_reason_o == REASON_EXPIRED)),
      clk_i, rst_ni)

  // Messages name a job in the stage that sends them, or one that has just expired
  `BRC_ASSERT(a_rec_done_tag, !rec_done_valid_i || rec_done_known, clk_i, rst_ni)
  `BRC_ASSERT(a_reenc_done_tag, !reenc_done_valid_i || reenc_done_known, clk_i, rst_ni)
  `BRC_ASSERT(a_dec_tag, !dec_valid_i || dec_known, clk_i, rst_ni)
  `BRC_ASSERT(a_result_tag, !corr_result_valid_i || result_known, clk_i, rst_ni)
  `BRC_ASSERT(a_commit_tag, !commit_done_valid_i || commit_known, clk_i, rst_ni)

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
`endif

endmodule : brc_sched_soft
