// Soft-job property testbench

module tb_brc_sched_soft_formal;
  import brc_pkg::*;
  import brc_soft_pkg::*;

  parameter int SOFT_ENGINES = 2;

  localparam int SLOTS = 4;
  localparam int STREAMS_USED = 2;
  localparam int PHASE_CYCLES = 500;

  // Traffic of a phase: free, or with both engines' answers given together
  typedef enum int {
    PHASE_FREE,
    PHASE_TOGETHER
  } phase_e;

  logic                                clk;
  logic             [  DEADLINE_W-1:0] dl_min;
  backlog_t                            backlog_limit;
  logic                                backlog_wait;
  bit                                  backlog_test;
  logic                                rst_n;
  time_t                               now = '0;
  logic                                slot_take;
  brc_word_desc_t                      slot_desc;
  logic                                word_end;
  brc_job_tag_t                        word_end_job;
  logic                                verdict_valid;
  brc_verdict_t                        verdict;
  logic                                rel_ready;
  logic                                out_done;
  logic             [       JOB_W-1:0] out_done_slot;
  logic                                rec_done_valid;
  brc_job_tag_t                        rec_done_job;
  logic             [SOFT_ENGINES-1:0] reenc_start_ready;
  logic             [SOFT_ENGINES-1:0] reenc_done_valid;
  brc_job_tag_t     [SOFT_ENGINES-1:0] reenc_done_job;
  logic             [SOFT_ENGINES-1:0] interp_load_free;
  logic             [SOFT_ENGINES-1:0] interp_start_ready;
  logic             [SOFT_ENGINES-1:0] interp_done_valid;
  brc_job_tag_t     [SOFT_ENGINES-1:0] interp_done_job;
  logic             [SOFT_ENGINES-1:0] dec_valid;
  brc_decision_t    [SOFT_ENGINES-1:0] dec;
  logic             [SOFT_ENGINES-1:0] corr_start_ready;
  logic             [SOFT_ENGINES-1:0] corr_result_valid;
  brc_corr_result_t [SOFT_ENGINES-1:0] corr_result;
  logic             [SOFT_ENGINES-1:0] commit_done_valid;
  brc_commit_done_t [SOFT_ENGINES-1:0] commit_done;

  int                                  seed;
  int                                  total_cycles;
  int                                  cycles;
  int                                  released;
  int                                  soft_released;
  int                                  aborts;
  int                                  engine_jobs        [SOFT_ENGINES];
  int                                  both_decisions;
  int                                  expire_burst;
  int                                  resets;
  int                                  act_pct;
  phase_e                              phase;

  brc_sched_soft_formal #(
      .OBUF_SLOTS  (SLOTS),
      .STREAMS_USED(STREAMS_USED),
      .SOFT_ENGINES(SOFT_ENGINES),
      .WORDS_MAX   (0)
  ) u_harness (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .time_i              (now),
      .slot_take_i         (slot_take),
      .slot_desc_i         (slot_desc),
      .word_end_i          (word_end),
      .word_end_job_i      (word_end_job),
      .word_end_time_i     (now),
      .verdict_valid_i     (verdict_valid),
      .verdict_i           (verdict),
      .rel_ready_i         (rel_ready),
      .out_done_i          (out_done),
      .out_done_slot_i     (out_done_slot),
      .rec_done_valid_i    (rec_done_valid),
      .rec_done_job_i      (rec_done_job),
      .reenc_start_ready_i (reenc_start_ready),
      .reenc_done_valid_i  (reenc_done_valid),
      .reenc_done_job_i    (reenc_done_job),
      .interp_load_free_i  (interp_load_free),
      .interp_start_ready_i(interp_start_ready),
      .interp_done_valid_i (interp_done_valid),
      .interp_done_job_i   (interp_done_job),
      .dec_valid_i         (dec_valid),
      .dec_i               (dec),
      .corr_start_ready_i  (corr_start_ready),
      .corr_result_valid_i (corr_result_valid),
      .corr_result_i       (corr_result),
      .commit_done_valid_i (commit_done_valid),
      .commit_done_i       (commit_done),
      .dl_min_i            (dl_min),
      .backlog_limit_i     (backlog_limit),
      .backlog_wait_i      (backlog_wait)
  );

  // Step TIME by one every cycle, as the block's counter does
  always @(posedge clk) now <= now + 1'b1;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Random slot whose bit is set, or -1
  function automatic int pick(input logic [SLOTS-1:0] mask);
    int count;
    int choice;
    count = $countones(mask);
    if (count == 0) begin
      return -1;
    end
    choice = $urandom_range(count - 1);
    for (int i = 0; i < SLOTS; i++) begin
      if (mask[i]) begin
        if (choice == 0) begin
          return i;
        end
        choice--;
      end
    end
    return -1;
  endfunction

  function automatic logic [SLOTS-1:0] in_state(input int state);
    logic [SLOTS-1:0] mask;
    for (int i = 0; i < SLOTS; i++) begin
      mask[i] = (int'(u_harness.state_q[i]) == state);
    end
    return mask;
  endfunction

  // Soft profile with short deadlines, so that jobs expire at every stage
  function automatic brc_profile_t random_profile();
    brc_profile_t profile;
    profile              = PROFILE_RESET0;
    profile.n            = N_W'(64);
    profile.k            = N_W'(48);
    profile.eta          = ETA_W'(4);
    profile.soft_en      = chance(85);
    profile.deadline     = DEADLINE_W'(1300 + $urandom_range(1500));
    profile.expire_guard = GUARD_W'(20 + $urandom_range(60));
    profile.soft_budget  = BUDGET_W'(50 + $urandom_range(150));
    return profile;
  endfunction

  task automatic drive_inputs();
    int slot;

    slot_take = 1'b0;
    slot_desc = '0;
    if (u_harness.slot_avail && chance(act_pct)) begin
      slot_take         = 1'b1;
      slot_desc.job     = u_harness.slot_tag;
      slot_desc.stream  = STREAM_W'($urandom_range(STREAMS_USED - 1));
      slot_desc.tag     = TAG_W'($urandom);
      slot_desc.profile = random_profile();
      slot_desc.geom    = geom_of(slot_desc.profile);
    end

    slot = pick(in_state(1) & ~({SLOTS{u_harness.take_last_q}} &
                                (SLOTS'(1) << u_harness.take_last_slot_q)));
    word_end = 1'b0;
    if ((slot >= 0) && !u_harness.end_last_q && chance(act_pct)) begin
      word_end     = 1'b1;
      word_end_job = u_harness.job_q[slot];
    end

    slot          = pick(in_state(2));
    verdict_valid = 1'b0;
    verdict       = '0;
    if ((slot >= 0) && (u_harness.verdict_gap_q == '0) && chance(act_pct)) begin
      verdict_valid     = 1'b1;
      verdict.job       = u_harness.job_q[slot];
      verdict.ok        = chance(40);
      verdict.reason    = (verdict.ok || chance(85)) ? REASON_NONE : REASON_ERASURES;
      verdict.erasures  = ERASCNT_W'($urandom_range(16));
      verdict.err_count = verdict.ok ? ERRCNT_W'($urandom_range(24)) : '0;
    end

    // Backlog test inputs, which drain the soft path in some phases
    if (backlog_test && chance(2)) begin
      dl_min        = DEADLINE_W'(1300 + $urandom_range(1500));
      backlog_limit = backlog_t'($urandom_range(300));
      backlog_wait  = chance(20);
    end

    rel_ready = chance(70);
    slot      = pick(in_state(6));
    out_done  = 1'b0;
    if ((slot >= 0) && chance(act_pct)) begin
      out_done      = 1'b1;
      out_done_slot = JOB_W'(slot);
    end

    // Soft units, now and then with a late message of a job aborted in the last cycle
    slot           = pick(u_harness.sel_q | u_harness.sel_stale_q);
    rec_done_valid = (slot >= 0) && chance(act_pct);
    rec_done_job   = (slot >= 0) ? u_harness.job_q[slot] : '0;
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      drive_engine(k);
    end

    // Give decisions, results and commit ends only when every engine has one, keeping a held
    // decision on offer
    if (phase == PHASE_TOGETHER) begin
      for (int k = 0; k < SOFT_ENGINES; k++) begin
        if (!(&dec_valid) && !u_harness.dec_held_q[k]) begin
          dec_valid[k] = 1'b0;
        end
      end
      if (!(&corr_result_valid)) begin
        corr_result_valid = '0;
      end
      if (!(&commit_done_valid)) begin
        commit_done_valid = '0;
      end
    end
  endtask

  // One engine's units, answering only for the jobs that this engine holds
  task automatic drive_engine(input int k);
    int slot;

    reenc_start_ready[k] = (u_harness.reenc_q[k] == '0) && chance(60);
    slot = pick(u_harness.reenc_q[k] | u_harness.reenc_stale_q[k]);
    reenc_done_valid[k] = (slot >= 0) && (u_harness.reenc_age_q[k] >= 3'd4) && chance(act_pct);
    reenc_done_job[k] = (slot >= 0) ? u_harness.job_q[slot] : '0;

    interp_load_free[k] = chance(80);
    interp_start_ready[k] = (u_harness.go_gap_q[k] == 3'd4) && chance(60);
    slot = pick(u_harness.psel_q[k]);
    interp_done_valid[k] = chance(10);
    interp_done_job[k] = (slot >= 0) ? u_harness.job_q[slot] : brc_job_tag_t'($urandom);

    if (u_harness.dec_held_q[k]) begin
      dec_valid[k] = 1'b1;
      dec[k]       = u_harness.dec_prev_q[k];
    end else begin
      slot = pick((u_harness.psel_q[k] & ~u_harness.psel_older[k]) | u_harness.psel_stale_q[k]);
      dec_valid[k] = (slot >= 0) && chance(act_pct);
      dec[k] = '0;
      if (slot >= 0) begin
        dec[k].job  = u_harness.job_q[slot];
        dec[k].pass = chance(75);
      end
    end

    corr_start_ready[k] = ((u_harness.corr_q[k] | u_harness.corr_go_q[k] | u_harness.commit_q[k])
                           == '0) && chance(70);
    slot = pick(u_harness.corr_q[k] | u_harness.corr_stale_q[k]);
    corr_result_valid[k] = (slot >= 0) && chance(act_pct);
    corr_result[k] = '0;
    if (slot >= 0) begin
      corr_result[k].job       = u_harness.job_q[slot];
      corr_result[k].ok        = chance(85);
      corr_result[k].err_count = ERRCNT_W'($urandom_range(9));
      corr_result[k].tv_index  = TV_W'($urandom);
    end
    slot = pick(u_harness.commit_q[k]);
    commit_done_valid[k] = (slot >= 0) && chance(act_pct);
    commit_done[k].job = (slot >= 0) ? u_harness.job_q[slot] : '0;
    commit_done[k].integrity_ok = chance(90);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", total_cycles)) begin
      total_cycles = 40000;
    end
    void'($urandom(seed));
    $display("tb_brc_sched_soft_formal: seed %0d, %0d cycles", seed, total_cycles);

    rst_n              = 1'b0;
    dl_min             = '1;
    backlog_limit      = '1;
    backlog_wait       = 1'b0;
    backlog_test       = 1'b0;
    slot_take          = 1'b0;
    slot_desc          = '0;
    word_end           = 1'b0;
    word_end_job       = '0;
    verdict_valid      = 1'b0;
    verdict            = '0;
    rel_ready          = 1'b0;
    out_done           = 1'b0;
    out_done_slot      = '0;
    rec_done_valid     = 1'b0;
    rec_done_job       = '0;
    reenc_start_ready  = '0;
    reenc_done_valid   = '0;
    reenc_done_job     = '0;
    interp_load_free   = '0;
    interp_start_ready = '0;
    interp_done_valid  = '0;
    interp_done_job    = '0;
    dec_valid          = '0;
    dec                = '0;
    corr_start_ready   = '0;
    corr_result_valid  = '0;
    corr_result        = '0;
    commit_done_valid  = '0;
    commit_done        = '0;
    released           = 0;
    soft_released      = 0;
    aborts             = 0;
    engine_jobs        = '{default: 0};
    both_decisions     = 0;
    expire_burst       = 0;
    resets             = 0;
    act_pct            = 50;
    phase              = PHASE_FREE;

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycles = 0; cycles < total_cycles; cycles++) begin
      if ((cycles % PHASE_CYCLES) == 0) begin
        act_pct = $urandom_range(10, 90);
        phase = ((SOFT_ENGINES > 1) && chance(25)) ? PHASE_TOGETHER : PHASE_FREE;
        backlog_test = chance(40);
        if (!backlog_test) begin
          dl_min        = '1;
          backlog_limit = '1;
          backlog_wait  = 1'b0;
        end
        $display("cycle %0d: %0d words released, %0d of them soft, %0d aborts, activity %0d%%, %s",
                 cycles, released, soft_released, aborts, act_pct, phase.name());
      end
      // Reset now and then with jobs in flight
      if ((cycles % (PHASE_CYCLES * 3)) == (PHASE_CYCLES * 3 - 11)) begin
        @(negedge clk);
        rst_n              = 1'b0;
        slot_take          = 1'b0;
        word_end           = 1'b0;
        verdict_valid      = 1'b0;
        out_done           = 1'b0;
        rec_done_valid     = 1'b0;
        reenc_done_valid   = '0;
        interp_done_valid  = '0;
        dec_valid          = '0;
        corr_result_valid  = '0;
        commit_done_valid  = '0;
        interp_start_ready = '0;
        resets++;
        @(negedge clk);
        rst_n = 1'b1;
      end

      @(negedge clk);
      drive_inputs();
      @(posedge clk);
      if (u_harness.rel_valid && rel_ready) begin
        released++;
        soft_released += int'(u_harness.rel.side.path.soft_dec);
      end
      aborts += $countones(u_harness.abort_valid);
      if (u_harness.admit_valid && u_harness.admit.admitted) begin
        engine_jobs[u_harness.admit.engine]++;
      end
      both_decisions += int'((SOFT_ENGINES > 1) && (&(dec_valid & u_harness.dec_ready)));
      if ($countones(u_harness.expiring & u_harness.live) > expire_burst) begin
        expire_burst = $countones(u_harness.expiring & u_harness.live);
      end
    end

    if ((soft_released == 0) || (aborts == 0)) begin
      $error("no soft word released or no abort seen");
    end
    foreach (engine_jobs[k]) begin
      if (engine_jobs[k] == 0) begin
        $error("no job bound to engine %0d", k);
      end
    end
    $display("tb_brc_sched_soft_formal: jobs bound to each engine %p", engine_jobs);
    $display(
        "tb_brc_sched_soft_formal: %0d cycles with decisions of both engines, at most %0d jobs expired in one cycle",
        both_decisions, expire_burst);
    $display("PASS tb_brc_sched_soft_formal: %0d words released, %0d soft, %0d aborts, %0d resets",
             released, soft_released, aborts, resets);
    $finish;
  end

endmodule : tb_brc_sched_soft_formal
