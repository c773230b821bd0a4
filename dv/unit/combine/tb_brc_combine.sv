// Combine unit testbench

module tb_brc_combine #(
    parameter bit SOFT_EN = 1'b1
);
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_combine_pkg::*;

  localparam int SLOTS = COMBINE_SLOTS;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int READ_LIMIT = 2000;

  // Slot states as the testbench numbers them
  localparam int FREE = 0;
  localparam int BUSY = 1;
  localparam int PENDING = 2;
  localparam int ARMED = 3;

  // Word as the input unit hands it over at its take
  typedef struct {
    brc_job_tag_t job;
    bit           retain;
    int           profile_id;
    int           stream;
    int           tag;
    int           n;
  } word_t;

  // Slot as the testbench models it
  typedef struct {
    int    state;
    bit    refused;
    bit    filling;
    bit    wait_admit;
    bit    soft_open;
    bit    reading;
    bit    free_after;
    word_t word;
    int    arm_stream;
    int    arm_tag;
  } slot_t;

  // Message due at a later cycle
  typedef struct {
    int unsigned  due;
    brc_job_tag_t job;
    bit           flag;
  } event_t;

  logic                            clk;
  logic                            rst_n;

  // Ports
  logic                            take;
  brc_comb_word_t                  word;
  logic                            hit;
  logic                            rd_valid;
  logic             [   ROW_W-1:0] rd_row;
  brc_llr_row_t                    rd_data;
  logic                            done;
  logic                            verdict_valid;
  brc_verdict_t                    verdict;
  logic                            p2_valid;
  brc_p2_beat_t                    p2;
  logic                            admit_valid;
  brc_admit_t                      admit;
  logic                            final_valid;
  brc_job_tag_t                    final_job;
  logic                            final_corrected;
  logic                            retain_valid;
  brc_job_tag_t                    retain_job;
  logic             [RETAIN_W-1:0] retain_slot;
  brc_slot_cmd_t                   cmd;
  brc_slot_status_t [   SLOTS-1:0] status;
  logic                            mismatch;

  // Run state
  int unsigned                     seed;
  int unsigned                     cycle;
  int unsigned                     errors;
  int unsigned                     checks;
  int unsigned                     job_count;

  // Model
  slot_t                           slot                 [SLOTS];
  brc_llr_row_t                    rows                 [SLOTS] [ROWS_MAX];
  bit                              fill_valid;
  int                              fill_slot;
  brc_job_tag_t                    fill_job;
  bit                              exp_retain_valid;
  brc_job_tag_t                    exp_retain_job;
  int                              exp_retain_slot;
  bit                              exp_mismatch;

  // Words between take and verdict, pass-2 rows to send, messages to send
  word_t                           inflight_q           [    $];
  brc_p2_beat_t                    p2_q                 [    $];
  brc_p2_beat_t                    p2_next_q            [    $];
  event_t                          admit_q              [    $];
  event_t                          final_q              [    $];

  // One-shot inputs of the next cycle
  bit                              do_take;
  word_t                           take_word;
  bit                              do_verdict;
  brc_verdict_t                    verdict_next;
  bit                              do_cmd;
  brc_slot_cmd_t                   cmd_next;
  bit                              do_final;
  brc_job_tag_t                    final_job_next;
  bit                              final_corrected_next;

  // Combine read sequencer, acting as the input unit
  bit                              read_active;
  int                              read_rows;
  int                              read_next;
  int                              read_slot;
  int                              done_wait;
  bit                              done_due;
  bit                              data_due;
  int unsigned                     gap_checks;
  brc_llr_row_t                    data_expect;
  int unsigned                     hold_pct;
  int unsigned                     words_combined;

  // Counts for the summary
  int unsigned                     retained;
  int unsigned                     combines;
  int unsigned                     mismatches;
  int unsigned                     refusals;
  int unsigned                     auto_frees;
  int unsigned                     stale_finals;

  brc_combine #(
      .SOFT_EN(SOFT_EN)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .take_i                (take),
      .word_i                (word),
      .hit_o                 (hit),
      .rd_valid_i            (rd_valid),
      .rd_row_i              (rd_row),
      .rd_data_o             (rd_data),
      .done_i                (done),
      .verdict_valid_i       (verdict_valid),
      .verdict_i             (verdict),
      .p2_valid_i            (p2_valid),
      .p2_i                  (p2),
      .admit_valid_i         (admit_valid),
      .admit_i               (admit),
      .soft_final_valid_i    (final_valid),
      .soft_final_job_i      (final_job),
      .soft_final_corrected_i(final_corrected),
      .retain_valid_o        (retain_valid),
      .retain_job_o          (retain_job),
      .retain_slot_o         (retain_slot),
      .cmd_i                 (cmd),
      .status_o              (status),
      .mismatch_o            (mismatch)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Random LLR with many extremes, so that sums saturate at both ends
  function automatic llr_t random_llr();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 25) return -16;
    if (pick < 50) return 15;
    return llr_t'($urandom_range(31));
  endfunction

  function automatic brc_llr_row_t random_row();
    brc_llr_row_t row;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < SYM_W; b++) row[lane][b] = random_llr();
    end
    return row;
  endfunction

  function automatic int rows_of(int n);
    return (n + LANES - 1) / LANES;
  endfunction

  // Make a word with a fresh job tag
  function automatic word_t make_word(int stream, int tag, int n, bit retain);
    word_t w;
    w.job        = brc_job_tag_t'(job_count);
    w.retain     = retain;
    w.profile_id = $urandom_range(PROFILES - 1);
    w.stream     = stream;
    w.tag        = tag;
    w.n          = n;
    job_count++;
    return w;
  endfunction

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      $display("ERROR cycle %0d: %s is 0x%0h, expected 0x%0h", cycle, what, got, want);
      errors++;
    end
  endtask

  // Status as the register block should read it
  function automatic brc_slot_status_t expected_status(int s);
    brc_slot_status_t st;
    st         = '0;
    st.refused = slot[s].refused;
    st.state   = brc_slot_state_e'(slot[s].state);
    if (slot[s].state != FREE) begin
      st.profile_id = PROF_W'(slot[s].word.profile_id);
      st.stream = STREAM_W'(slot[s].state == ARMED ? slot[s].arm_stream : slot[s].word.stream);
      st.tag = TAG_W'(slot[s].state == ARMED ? slot[s].arm_tag : slot[s].word.tag);
    end
    return st;
  endfunction

  // Lowest armed slot that names the word, or -1
  function automatic int armed_slot(word_t w);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot[s].state == ARMED && slot[s].arm_stream == w.stream && slot[s].arm_tag == w.tag) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic bit slot_held(slot_t sl);
    return sl.filling || sl.wait_admit || sl.soft_open || sl.reading;
  endfunction

  // Drive the inputs of one cycle from the one-shots and the background sequencers
  task automatic drive();
    int claim;
    take = 1'b0;
    word = brc_comb_word_t'({$urandom, $urandom});
    rd_valid = 1'b0;
    rd_row = ROW_W'($urandom);
    done = 1'b0;
    verdict_valid = 1'b0;
    verdict = brc_verdict_t'({$urandom, $urandom});
    p2_valid = 1'b0;
    p2 = brc_p2_beat_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    admit_valid = 1'b0;
    admit = brc_admit_t'({$urandom, $urandom, $urandom});
    final_valid = 1'b0;
    final_job = brc_job_tag_t'($urandom);
    final_corrected = 1'($urandom);
    cmd = brc_slot_cmd_t'({$urandom, $urandom});
    cmd.valid = 1'b0;

    // Finish a read: the last row leaves the input unit's staged stage
    if (done_due) begin
      if (done_wait == 0) begin
        done     = 1'b1;
        done_due = 1'b0;
      end else begin
        done_wait--;
      end
    end

    // Take a word, with the first row read in the same cycle when it combines
    if (do_take) begin
      take            = 1'b1;
      word.job        = take_word.job;
      word.retain     = take_word.retain;
      word.profile_id = PROF_W'(take_word.profile_id);
      word.key.stream = STREAM_W'(take_word.stream);
      word.key.tag    = TAG_W'(take_word.tag);
      word.key.n      = N_W'(take_word.n);
      inflight_q.push_back(take_word);
      claim = armed_slot(take_word);
      if (claim >= 0 && slot[claim].word.n == take_word.n) begin
        if (read_active || done_due) begin
          $display("ERROR cycle %0d: testbench took a combined word during a read", cycle);
          errors++;
        end
        read_active = 1'b1;
        read_slot   = claim;
        read_rows   = rows_of(take_word.n);
        read_next   = 0;
        words_combined++;
      end
    end

    // Read the next row, or hold the pipeline
    if (read_active && (take ? 1'b1 : ($urandom_range(99) >= hold_pct))) begin
      rd_valid = 1'b1;
      rd_row   = ROW_W'(read_next);
      read_next++;
      if (read_next == read_rows) begin
        read_active = 1'b0;
        done_due    = 1'b1;
        done_wait   = $urandom_range(99) < hold_pct ? $urandom_range(3) : 0;
      end
    end

    if (do_verdict) begin
      verdict_valid = 1'b1;
      verdict       = verdict_next;
    end

    if (p2_q.size() > 0) begin
      p2_valid = 1'b1;
      p2       = p2_q.pop_front();
    end
    while (p2_next_q.size() > 0) p2_q.push_back(p2_next_q.pop_front());

    if (SOFT_EN && admit_q.size() > 0 && admit_q[0].due <= cycle) begin
      event_t e;
      e = admit_q.pop_front();
      admit_valid = 1'b1;
      admit.admitted = e.flag;
      admit.info.job = e.job;
    end

    if (do_final) begin
      final_valid     = 1'b1;
      final_job       = final_job_next;
      final_corrected = final_corrected_next;
    end else if (SOFT_EN && final_q.size() > 0 && final_q[0].due <= cycle) begin
      event_t e;
      e               = final_q.pop_front();
      final_valid     = 1'b1;
      final_job       = e.job;
      final_corrected = e.flag;
    end

    if (do_cmd) begin
      cmd = cmd_next;
    end
  endtask

  // Compare the outputs with the model, then advance the model over the clock edge
  task automatic check_and_update();
    slot_t next[SLOTS];
    int claim;
    bit claim_hit;
    int alloc;
    word_t head;
    bit retain_now;

    // Outputs of the last edge
    for (int s = 0; s < SLOTS; s++) begin
      check($sformatf("slot %0d status", s), 64'(status[s]), 64'(expected_status(s)));
    end
    check("retain_valid", 64'(retain_valid), 64'(exp_retain_valid));
    if (exp_retain_valid) begin
      check("retain_job", 64'(retain_job), 64'(exp_retain_job));
      check("retain_slot", 64'(retain_slot), 64'(exp_retain_slot));
    end
    check("mismatch", 64'(mismatch), 64'(exp_mismatch));
    if (data_due) checks++;
    if (data_due && rd_data !== data_expect) begin
      $display("ERROR cycle %0d: rd_data %h, expected %h", cycle, rd_data, data_expect);
      errors++;
    end

    // Match at a take
    claim = -1;
    claim_hit = 1'b0;
    if (take) begin
      claim = armed_slot(take_word);
      claim_hit = claim >= 0 && slot[claim].word.n == take_word.n;
      check("hit", 64'(hit), 64'(claim_hit));
    end

    next = slot;

    // Commands see the state at the start of the cycle; a claim in the same cycle wins
    if (cmd.valid) begin
      int s;
      bit ok;
      s = int'(cmd.slot);
      ok = slot[s].state != PENDING && !(cmd.op == SLOT_CMD_ARM && slot[s].state == FREE)
          && s != claim;
      if (ok) begin
        next[s].refused = 1'b0;
        if (cmd.op == SLOT_CMD_ARM) begin
          next[s].state      = ARMED;
          next[s].arm_stream = int'(cmd.stream);
          next[s].arm_tag    = int'(cmd.tag);
        end else begin
          next[s].state = FREE;
        end
      end else begin
        next[s].refused = 1'b1;
        refusals++;
      end
    end

    // Retention into the lowest slot free at the start of the cycle
    alloc = -1;
    retain_now = 1'b0;
    if (verdict_valid) begin
      if (inflight_q.size() == 0) begin
        $display("ERROR cycle %0d: testbench verdict without a word", cycle);
        errors++;
      end else begin
        head = inflight_q.pop_front();
        if (!verdict.ok && head.retain && verdict.reason != REASON_LENGTH
            && verdict.reason != REASON_PROFILE) begin
          for (int s = SLOTS - 1; s >= 0; s--) if (slot[s].state == FREE) alloc = s;
        end
      end
      if (alloc >= 0) begin
        retain_now             = 1'b1;
        next[alloc].state      = PENDING;
        next[alloc].filling    = 1'b1;
        next[alloc].wait_admit = SOFT_EN && verdict.reason == REASON_NONE;
        next[alloc].soft_open  = 1'b0;
        next[alloc].free_after = 1'b0;
        next[alloc].word       = head;
        retained++;
      end
    end

    // Pass-2 rows land in the slot being filled
    if (p2_valid && fill_valid) begin
      rows[fill_slot][p2.row] = p2.llr;
      if (p2.eop) next[fill_slot].filling = 1'b0;
    end

    // Soft outcome
    if (admit_valid) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot[s].wait_admit && slot[s].word.job == admit.info.job) begin
          next[s].wait_admit = 1'b0;
          next[s].soft_open  = admit.admitted;
        end
      end
    end
    if (final_valid) begin
      bit matched;
      matched = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot[s].soft_open && slot[s].word.job == final_job) begin
          next[s].soft_open  = 1'b0;
          next[s].free_after = final_corrected;
          matched            = 1'b1;
          if (final_corrected) auto_frees++;
        end
      end
      if (!matched) stale_finals++;
    end

    // Combine or length mismatch
    exp_mismatch = 1'b0;
    if (claim >= 0) begin
      if (claim_hit) begin
        next[claim].state      = PENDING;
        next[claim].reading    = 1'b1;
        next[claim].free_after = 1'b1;
        combines++;
      end else begin
        next[claim].state = BUSY;
        exp_mismatch      = 1'b1;
        mismatches++;
      end
    end
    if (done) begin
      for (int s = 0; s < SLOTS; s++) if (slot[s].reading) next[s].reading = 1'b0;
    end

    // A pending slot leaves once nothing holds it
    for (int s = 0; s < SLOTS; s++) begin
      if (slot[s].state == PENDING && !slot_held(next[s])) begin
        next[s].state = next[s].free_after ? FREE : BUSY;
      end
    end

    // Data read this cycle shows next cycle, and a cycle without a read gives zero
    if (!rd_valid && data_due && data_expect != '0) gap_checks++;
    data_due    = 1'b1;
    data_expect = rd_valid ? rows[read_slot][rd_row] : '0;

    // Registered outputs and the fill context
    exp_retain_valid = retain_now;
    if (retain_now) begin
      exp_retain_job  = verdict.job;
      exp_retain_slot = alloc;
    end
    if (verdict_valid) begin
      fill_valid = retain_now;
      fill_slot  = alloc;
      fill_job   = verdict.job;
    end else if (p2_valid && p2.eop) begin
      fill_valid = 1'b0;
    end
    slot = next;
  endtask

  // One cycle
  task automatic tick();
    @(negedge clk);
    drive();
    #4;
    check_and_update();
    do_take    = 1'b0;
    do_verdict = 1'b0;
    do_cmd     = 1'b0;
    do_final   = 1'b0;
  endtask

  task automatic ticks(int count);
    repeat (count) tick();
  endtask

  // Wait until no read, pass-2 row or message is outstanding
  task automatic settle();
    int unsigned limit;
    limit = 0;
    while ((read_active || done_due || p2_q.size() > 0 || admit_q.size() > 0
            || final_q.size() > 0) && limit < READ_LIMIT) begin
      tick();
      limit++;
    end
    if (limit == READ_LIMIT) begin
      $display("ERROR cycle %0d: activity did not settle", cycle);
      errors++;
    end
    tick();
  endtask

  // Take a word; a combined word's read runs in the background
  task automatic take_word_now(word_t w);
    while (read_active || (done_due && done_wait > 0)) tick();
    do_take   = 1'b1;
    take_word = w;
    tick();
  endtask

  // Send the verdict of the oldest taken word and queue its pass-2 rows
  task automatic verdict_now(bit ok, brc_reason_e reason, bit admitted);
    word_t w;
    while (p2_q.size() > 1) tick();
    w                   = inflight_q[0];
    do_verdict          = 1'b1;
    verdict_next        = brc_verdict_t'({$urandom, $urandom});
    verdict_next.job    = w.job;
    verdict_next.ok     = ok;
    verdict_next.reason = reason;
    for (int r = 0; r < rows_of(w.n); r++) begin
      brc_p2_beat_t beat;
      beat = brc_p2_beat_t'({
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      });
      beat.job = w.job;
      beat.row = ROW_W'(r);
      beat.sop = r == 0;
      beat.eop = r == rows_of(w.n) - 1;
      beat.llr = random_row();
      p2_next_q.push_back(beat);
    end
    if (SOFT_EN && !ok && reason == REASON_NONE) begin
      event_t e;
      e.due  = cycle + 2 + $urandom_range(6);
      e.job  = w.job;
      e.flag = admitted;
      admit_q.push_back(e);
    end
    tick();
  endtask

  // Firmware command in one cycle
  task automatic command(brc_slot_op_e op, int s, int stream, int tag);
    do_cmd          = 1'b1;
    cmd_next        = '0;
    cmd_next.valid  = 1'b1;
    cmd_next.op     = op;
    cmd_next.slot   = COMBINE_SLOT_W'(s);
    cmd_next.stream = STREAM_W'(stream);
    cmd_next.tag    = TAG_W'(tag);
    tick();
  endtask

  task automatic soft_final_now(brc_job_tag_t job, bit corrected);
    do_final             = 1'b1;
    final_job_next       = job;
    final_corrected_next = corrected;
    tick();
  endtask

  function automatic void expect_refused(int s, bit refused, string what);
    checks++;
    if (slot[s].refused != refused) begin
      $display("ERROR cycle %0d: %s: model slot %0d REFUSED %0d", cycle, what, s, slot[s].refused);
      errors++;
    end
  endfunction

  // Let the oldest taken word pass its verdict
  task automatic pass_oldest();
    verdict_now(1'b1, REASON_NONE, 1'b0);
  endtask

  function automatic void expect_state(int s, int state, string what);
    checks++;
    if (slot[s].state != state) begin
      $display("ERROR cycle %0d: %s: model slot %0d in state %0d, expected %0d", cycle, what, s,
               slot[s].state, state);
      errors++;
    end
  endfunction

  // Retain one failed word and leave its slot BUSY
  task automatic retain_busy(int stream, int tag, int n, output word_t w);
    w = make_word(stream, tag, n, 1'b1);
    take_word_now(w);
    ticks(2);
    verdict_now(1'b0, REASON_ERASURES, 1'b0);
    settle();
  endtask

  // Clear the model and the sequencers for a reset
  task automatic model_reset();
    for (int s = 0; s < SLOTS; s++) begin
      slot[s].state      = FREE;
      slot[s].refused    = 1'b0;
      slot[s].filling    = 1'b0;
      slot[s].wait_admit = 1'b0;
      slot[s].soft_open  = 1'b0;
      slot[s].reading    = 1'b0;
      slot[s].free_after = 1'b0;
      slot[s].arm_stream = 0;
      slot[s].arm_tag    = 0;
      slot[s].word       = make_word(0, 0, 0, 1'b0);
    end
    inflight_q.delete();
    p2_q.delete();
    p2_next_q.delete();
    admit_q.delete();
    final_q.delete();
    fill_valid       = 1'b0;
    exp_retain_valid = 1'b0;
    exp_mismatch     = 1'b0;
    read_active      = 1'b0;
    done_due         = 1'b0;
    data_due         = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n         = 1'b0;
    take          = 1'b0;
    rd_valid      = 1'b0;
    done          = 1'b0;
    verdict_valid = 1'b0;
    p2_valid      = 1'b0;
    admit_valid   = 1'b0;
    final_valid   = 1'b0;
    cmd.valid     = 1'b0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // Directed: retention rules
  task automatic test_retention();
    word_t w;
    $display("test: retention");
    for (int s = 0; s < SLOTS; s++) expect_state(s, FREE, "start");

    // Not retained: passing, RETAIN clear, length, profile
    w = make_word(1, 100, 20, 1'b1);
    take_word_now(w);
    verdict_now(1'b1, REASON_NONE, 1'b0);
    w = make_word(1, 101, 20, 1'b0);
    take_word_now(w);
    verdict_now(1'b0, REASON_NONE, 1'b0);
    w = make_word(1, 102, 20, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_LENGTH, 1'b0);
    w = make_word(1, 103, 20, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_PROFILE, 1'b0);
    settle();
    for (int s = 0; s < SLOTS; s++) expect_state(s, FREE, "after words that are never retained");

    // Retained and not admitted, then retained with too many erasures
    w = make_word(2, 200, 36, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_NONE, 1'b0);
    w = make_word(2, 201, 458, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_ERASURES, 1'b0);
    settle();
    expect_state(0, BUSY, "not admitted");
    expect_state(1, BUSY, "erasures");

    // Admitted: PENDING until the soft outcome, firmware refused meanwhile
    w = make_word(3, 300, 512, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_NONE, 1'b1);
    settle();
    expect_state(2, SOFT_EN ? PENDING : BUSY, "admitted");
    if (SOFT_EN) begin
      command(SLOT_CMD_FREE, 2, 0, 0);
      command(SLOT_CMD_ARM, 2, 3, 300);
      tick();
      expect_state(2, PENDING, "commands while pending");
      expect_refused(2, 1'b1, "commands while pending");

      // Stale final changes nothing, the matching one frees the slot
      soft_final_now(brc_job_tag_t'(w.job + 1), 1'b1);
      tick();
      expect_state(2, PENDING, "stale final");
      soft_final_now(w.job, 1'b1);
      tick();
      expect_state(2, FREE, "corrected final");
    end else begin
      command(SLOT_CMD_FREE, 2, 0, 0);
      tick();
    end

    // Firmware frees the rest; an accepted command clears REFUSED
    command(SLOT_CMD_ARM, 2, 0, 0);
    expect_refused(2, 1'b1, "ARM on FREE");
    command(SLOT_CMD_FREE, 2, 0, 0);
    expect_refused(2, 1'b0, "accepted FREE");
    command(SLOT_CMD_FREE, 0, 0, 0);
    command(SLOT_CMD_FREE, 1, 0, 0);
    tick();
    for (int s = 0; s < SLOTS; s++) expect_state(s, FREE, "after FREE");
  endtask

  // Directed: soft outcome not corrected, and a final that comes while the slot still fills
  task automatic test_soft_outcomes();
    word_t w;
    if (!SOFT_EN) return;
    $display("test: soft outcomes");
    w = make_word(4, 400, 200, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_NONE, 1'b1);
    settle();
    soft_final_now(w.job, 1'b0);
    tick();
    expect_state(0, BUSY, "final not corrected");

    // Corrected before the last pass-2 row: the slot frees after the row
    w = make_word(4, 401, 512, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_NONE, 1'b1);
    ticks(12);
    expect_state(1, PENDING, "filling and admitted");
    soft_final_now(w.job, 1'b1);
    ticks(5);
    expect_state(1, PENDING, "corrected while filling");
    settle();
    expect_state(1, FREE, "corrected, then filled");
    command(SLOT_CMD_FREE, 0, 0, 0);
    tick();
  endtask

  // Directed: arm, combine, mismatch and the lowest of two armed slots
  task automatic test_combine();
    word_t w[SLOTS];
    word_t re;
    int unsigned retained_before;
    $display("test: arm and combine");
    for (int s = 0; s < SLOTS; s++) retain_busy(5, 500 + s, (s == 3) ? 512 : 36, w[s]);
    for (int s = 0; s < SLOTS; s++) expect_state(s, BUSY, "retained");

    // All four slots busy: a fifth failed word is not retained
    retained_before = retained;
    re = make_word(6, 600, 20, 1'b1);
    take_word_now(re);
    verdict_now(1'b0, REASON_ERASURES, 1'b0);
    settle();
    check("no slot for a fifth word", 64'(retained), 64'(retained_before));

    // Combine a 512-symbol word into slot 3 with the pipeline held at random
    hold_pct = 30;
    command(SLOT_CMD_ARM, 3, 7, 700);
    expect_state(3, ARMED, "armed");
    re = make_word(7, 700, 512, 1'b1);
    take_word_now(re);
    expect_state(3, PENDING, "combine reading");
    command(SLOT_CMD_FREE, 3, 0, 0);
    command(SLOT_CMD_ARM, 3, 7, 700);
    expect_state(3, PENDING, "commands while reading");
    settle();
    expect_state(3, FREE, "after combine");
    pass_oldest();

    // Length mismatch returns the slot to BUSY
    command(SLOT_CMD_ARM, 0, 8, 800);
    re = make_word(8, 800, 40, 1'b1);
    take_word_now(re);
    tick();
    expect_state(0, BUSY, "mismatch");
    pass_oldest();

    // Two slots armed with one key: the lowest combines, the other stays armed
    command(SLOT_CMD_ARM, 2, 9, 900);
    command(SLOT_CMD_ARM, 1, 9, 900);
    re = make_word(9, 900, 36, 1'b1);
    take_word_now(re);
    settle();
    expect_state(1, FREE, "lowest combined");
    expect_state(2, ARMED, "higher kept armed");
    pass_oldest();

    // Re-arm an armed slot with a new key: the old key no longer matches
    command(SLOT_CMD_ARM, 2, 10, 1000);
    re = make_word(9, 900, 36, 1'b1);
    take_word_now(re);
    expect_state(2, ARMED, "old key after re-arm");
    re = make_word(10, 1000, 36, 1'b1);
    take_word_now(re);
    settle();
    expect_state(2, FREE, "new key combined");
    repeat (2) pass_oldest();
    command(SLOT_CMD_FREE, 0, 0, 0);
    hold_pct = 0;
    tick();
  endtask

  // Directed: requests that meet in one cycle
  task automatic test_same_cycle();
    word_t w;
    word_t re;
    $display("test: requests in one cycle");

    // Command in the cycle a slot leaves PENDING after its fill: refused
    w = make_word(11, 1100, 8, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_ERASURES, 1'b0);
    tick();
    command(SLOT_CMD_FREE, 0, 0, 0);
    expect_refused(0, 1'b1, "command as the fill ends");
    expect_state(0, BUSY, "after the fill");

    // Command in the cycle a combine read ends: refused
    command(SLOT_CMD_ARM, 0, 12, 1200);
    re = make_word(12, 1200, 8, 1'b1);
    take_word_now(re);
    tick();
    command(SLOT_CMD_FREE, 0, 0, 0);
    expect_refused(0, 1'b1, "command as the read ends");
    expect_state(0, FREE, "read ended");
    pass_oldest();

    // Command in the cycle a take claims the slot: the take wins
    retain_busy(13, 1300, 8, w);
    command(SLOT_CMD_ARM, 0, 13, 1301);
    re = make_word(13, 1301, 8, 1'b1);
    do_cmd = 1'b1;
    cmd_next = '{valid: 1'b1, op: SLOT_CMD_FREE, slot: 2'd0, stream: '0, tag: '0};
    take_word_now(re);
    expect_refused(0, 1'b1, "command at the claim");
    expect_state(0, PENDING, "claimed");
    settle();
    pass_oldest();

    // Automatic free in the cycle a retention allocates: the freed slot is not given out
    if (SOFT_EN) begin
      word_t a;
      word_t b;
      a = make_word(14, 1400, 8, 1'b1);
      take_word_now(a);
      verdict_now(1'b0, REASON_NONE, 1'b1);
      settle();
      expect_state(0, PENDING, "admitted");
      b = make_word(14, 1401, 8, 1'b1);
      take_word_now(b);
      do_final             = 1'b1;
      final_job_next       = a.job;
      final_corrected_next = 1'b1;
      verdict_now(1'b0, REASON_ERASURES, 1'b0);
      settle();
      expect_state(0, FREE, "freed slot");
      expect_state(1, BUSY, "retained in the next slot");
      command(SLOT_CMD_FREE, 1, 0, 0);
    end

    // Firmware FREE in the cycle a retention allocates
    retain_busy(15, 1500, 8, w);
    w = make_word(15, 1501, 8, 1'b1);
    take_word_now(w);
    do_cmd   = 1'b1;
    cmd_next = '{valid: 1'b1, op: SLOT_CMD_FREE, slot: 2'd0, stream: '0, tag: '0};
    verdict_now(1'b0, REASON_ERASURES, 1'b0);
    settle();
    expect_state(0, FREE, "freed by firmware");
    expect_state(1, BUSY, "retained past the freed slot");
    command(SLOT_CMD_FREE, 1, 0, 0);

    // A combined word taken in the cycle the previous combine ends
    retain_busy(16, 1600, 8, w);
    retain_busy(16, 1601, 8, w);
    command(SLOT_CMD_ARM, 0, 17, 1700);
    command(SLOT_CMD_ARM, 1, 17, 1701);
    re = make_word(17, 1700, 8, 1'b1);
    take_word_now(re);
    while (read_active) tick();
    done_wait = 0;
    re = make_word(17, 1701, 8, 1'b1);
    do_take = 1'b1;
    take_word = re;
    tick();
    settle();
    expect_state(0, FREE, "first combine");
    expect_state(1, FREE, "second combine");
    repeat (2) pass_oldest();
  endtask

  // Reset with slots in every state, then act in the first cycle after it
  task automatic test_reset();
    word_t w;
    $display("test: reset with slots in use");
    retain_busy(18, 1800, 36, w);
    retain_busy(18, 1801, 36, w);
    command(SLOT_CMD_ARM, 1, 19, 1900);
    w = make_word(19, 1900, 36, 1'b1);
    take_word_now(w);
    w = make_word(18, 1802, 458, 1'b1);
    take_word_now(w);
    pass_oldest();
    verdict_now(1'b0, REASON_NONE, 1'b1);
    ticks(5);
    apply_reset(3);
    for (int s = 0; s < SLOTS; s++) expect_state(s, FREE, "after reset");
    command(SLOT_CMD_ARM, 0, 1, 1);
    expect_refused(0, 1'b1, "ARM after reset");
    w = make_word(18, 1803, 20, 1'b1);
    take_word_now(w);
    verdict_now(1'b0, REASON_ERASURES, 1'b0);
    settle();
    expect_state(0, BUSY, "retained after reset");
    command(SLOT_CMD_FREE, 0, 0, 0);
    tick();
  endtask

  // Random traffic against the model
  task automatic test_random(int unsigned words);
    int unsigned done_words;
    int unsigned next_report;
    $display("test: random traffic, %0d words", words);
    hold_pct = 20;
    done_words = 0;
    next_report = 100;
    while (done_words < words) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 30 && inflight_q.size() < 6) begin
        word_t w;
        w = make_word(
            $urandom_range(
                3
            ),
            $urandom_range(
                3
            ),
            $urandom_range(
                1
            ) ? 24 : 13,
            $urandom_range(
                99) < 80
        );
        take_word_now(w);
      end else if (pick < 55 && inflight_q.size() > 0) begin
        int unsigned kind;
        kind = $urandom_range(99);
        verdict_now(kind < 20,
                    kind < 70 ? REASON_NONE : (kind < 85 ? REASON_ERASURES :
                    (kind < 92 ? REASON_LENGTH : REASON_PROFILE)),
                    $urandom_range(1));
        done_words++;
      end else if (pick < 75) begin
        command($urandom_range(3) == 0 ? SLOT_CMD_FREE : SLOT_CMD_ARM, $urandom_range(SLOTS - 1),
                $urandom_range(3), $urandom_range(3));
      end else if (pick < 85 && SOFT_EN) begin
        int s;
        s = $urandom_range(SLOTS - 1);
        if (slot[s].soft_open && $urandom_range(3) != 0) begin
          soft_final_now(slot[s].word.job, $urandom_range(1));
        end else begin
          soft_final_now(brc_job_tag_t'($urandom), $urandom_range(1));
        end
      end else begin
        ticks($urandom_range(4));
      end
      if (done_words >= next_report) begin
        $display("tb_brc_combine: %0d random words, %0d retained, %0d combined at cycle %0d",
                 done_words, retained, combines, cycle);
        next_report += 100;
      end
    end
    while (inflight_q.size() > 0) begin
      verdict_now(1'b0, REASON_ERASURES, 1'b0);
    end
    settle();
    hold_pct = 0;

    // Reset in the middle of random traffic
    for (int i = 0; i < 40; i++) begin
      if ($urandom_range(1) && inflight_q.size() < 6) begin
        word_t w;
        w = make_word($urandom_range(3), $urandom_range(3), 24, 1'b1);
        take_word_now(w);
      end else if (inflight_q.size() > 0) begin
        verdict_now(1'b0, REASON_NONE, 1'b1);
      end
      command(SLOT_CMD_ARM, $urandom_range(SLOTS - 1), $urandom_range(3), $urandom_range(3));
    end
    apply_reset(2);
    for (int s = 0; s < SLOTS; s++) expect_state(s, FREE, "after reset in traffic");
    ticks(3);
  endtask

  initial begin
    int unsigned words;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 2000;
    void'($urandom(seed));
    $display("tb_brc_combine: seed %0d, SOFT_EN %0d", seed, SOFT_EN);
    errors         = 0;
    checks         = 0;
    gap_checks     = 0;
    cycle          = 0;
    job_count      = 1;
    hold_pct       = 0;
    words_combined = 0;
    retained       = 0;
    combines       = 0;
    mismatches     = 0;
    refusals       = 0;
    auto_frees     = 0;
    stale_finals   = 0;
    do_take        = 1'b0;
    do_verdict     = 1'b0;
    do_cmd         = 1'b0;
    do_final       = 1'b0;
    model_reset();
    rst_n = 1'b0;
    drive();
    apply_reset(3);

    test_retention();
    test_soft_outcomes();
    test_combine();
    test_same_cycle();
    test_reset();
    test_random(words);

    $display("tb_brc_combine: %0d retained, %0d combined, %0d mismatches, %0d refused", retained,
             combines, mismatches, refusals);
    $display("tb_brc_combine: %0d automatic frees, %0d finals with no pending match", auto_frees,
             stale_finals);
    $display("tb_brc_combine: %0d rows checked after a cycle without a read", gap_checks);
    if (combines == 0 || mismatches == 0 || refusals == 0 || gap_checks == 0
        || (SOFT_EN && auto_frees == 0)) begin
      $display("ERROR traffic missed a case");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $display("FAIL %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_combine
