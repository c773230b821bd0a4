// Deadline, record, interrupt and counter scenarios

// One seeded run over 32 evenly interleaved streams with about 5% hard failures
task automatic deadline_run(string name, int count, bit check_deadline, brc_ready_e ready,
                            int ready_percent);
  brc_word words[$];
  brc_word round[$];
  longint stalls_before;
  longint start;
  int failed;
  int late;
  int guard;
  int deadline;

  // Guard covers the commit, one word of another stream and the abort; the deadline adds the
  // hard-path latency bound on top of it
  guard = ceil4(458) + 169;
  deadline = check_deadline ? HARD_LATENCY_MAX + guard : 12000;
  hard_profile(0, 458, 410, deadline, guard, 0);

  failed = 0;
  while (words.size() < count) begin
    round.delete();
    for (int s = 0; s < STREAMS; s++) begin
      brc_word w;
      int kind;
      kind = rng.range(0, 99);
      if (kind < 4) begin
        w = make_word(s, 0, rng.range(26, 48), rng.range(0, 2));
      end else if (kind < 5) begin
        w = stim.new_word(s, 0);
        stim.channel(w, MODEL_CHANNEL_BURST, 600, rng.range(300, 500));
        stim.predict(w);
      end else if (kind < 10) begin
        w = stim.new_word(s, 0);
        stim.channel(w, MODEL_CHANNEL_AWGN, 650, 100);
        stim.predict(w);
      end else begin
        w = passing_word(s, 0);
      end
      if (w.exp_outcome == OUTCOME_UNCORRECTABLE) failed++;
      round.push_back(w);
    end
    shuffle_words(round);
    foreach (round[i]) if (words.size() < count) words.push_back(round[i]);
  end
  $display("[%0d] %s: %0d words over 32 streams, %0d fail hard decoding (%0.1f%%), DEADLINE %0d",
           tb_cycle, name, words.size(), failed, 100.0 * failed / words.size(), deadline);

  sb.check_deadline = check_deadline;
  det.gap_percent = 0;
  det.random_tail_user = 1;
  out.set_mode(ready, ready_percent);
  wait_input_ready();
  stalls_before = det.stall_cycles;
  start = tb_cycle;
  send_all(words);
  $display("[%0d] %s: input done after %0d cycles", tb_cycle, name, tb_cycle - start);
  out.set_mode(READY_ALWAYS);
  drain(100000);

  late = 0;
  foreach (words[i])
    if (words[i].t_last_out >= 0 && words[i].latency > words[i].prof.deadline) late++;
  report_distribution(name, words);
  $display("%s: input stall cycles %0d, words past their deadline %0d, output stall cycles %0d",
           name, det.stall_cycles - stalls_before, late, out.stalled_cycles);
  sb.check_deadline = 1;
endtask

task automatic test_deadline5();
  int count;
  count = 2000;
  void'($value$plusargs("words=%d", count));
  max_cycles = 2000000;
  deadline_run("deadline5", count, 1, READY_ALWAYS, 100);
endtask

task automatic test_deadline5_ready70();
  int count;
  count = 2000;
  void'($value$plusargs("words=%d", count));
  max_cycles = 2000000;
  deadline_run("deadline5_ready70", count, 0, READY_RANDOM, 70);
endtask

// Completion records: fill, drop, pop, then pops that meet pushes
task automatic test_records();
  brc_word words[$];
  brc_word calibration;
  int status;
  int latency;
  int fills[3] = '{0, 1, REC_DEPTH};

  // Parity output frees a slot exactly one cycle after the last output beat
  hard_profile(0, 458, 410, 12000, 600, 1);
  hard_profile(1, 458, 410, 12000, 600, 1, 0);
  det.gap_percent = 10;
  out.set_mode(READY_ALWAYS);

  // Twenty failed words among passing ones, nothing popped
  for (int i = 0; i < 13; i++) words.push_back(failing_word(rng.range(0, 31), 0));
  for (int i = 0; i < 2; i++)
    words.push_back(early_last_word(rng.range(0, 31), 0, rng.range(1, 100)));
  words.push_back(missing_last_word(rng.range(0, 31), 0, 2));
  for (int i = 0; i < 2; i++) words.push_back(make_word(rng.range(0, 31), 0, 0, rng.range(49, 60)));
  for (int i = 0; i < 2; i++) words.push_back(make_word(rng.range(0, 31), 1, 0, 0));
  for (int i = 0; i < 10; i++) words.push_back(passing_word(rng.range(0, 31), 0));
  shuffle_words(words);
  $display("[%0d] records: %0d words, 20 of them failing, no pops", tb_cycle, words.size());
  run_words(words);
  cov.sample_records(rec_model_dropped > 0);
  apb.read(REG_IRQ_STATUS, status);
  if (!status[IRQ_REC_AVAIL] || status[IRQ_REC_DROP] != (rec_model_dropped > 0))
    sb.fail($sformatf(
            "IRQ_STATUS 0x%02h with %0d records held and %0d dropped",
            status,
            rec_model.size(),
            rec_model_dropped
            ));

  // REC_AVAIL is a level and ignores W1C
  apb.write(REG_IRQ_STATUS, (1 << IRQ_REC_DROP) | (1 << IRQ_REC_AVAIL));
  apb.read(REG_IRQ_STATUS, status);
  if (!status[IRQ_REC_AVAIL] || status[IRQ_REC_DROP])
    sb.fail($sformatf("IRQ_STATUS 0x%02h after W1C of REC_DROP and REC_AVAIL", status));
  $display("[%0d] records: %0d held, %0d dropped, popping", tb_cycle, rec_model.size(),
           rec_model_dropped);
  pop_all_records("after fill");

  // Empty FIFO reads zero and ignores a pop
  begin
    int data;
    for (int j = 0; j < 3; j++) begin
      apb.read(REG_REC_DATA0 + 4 * j, data);
      if (data != 0) sb.fail($sformatf("REC_DATA%0d reads 0x%08h with the FIFO empty", j, data));
    end
    apb.write(REG_REC_POP, 32'hFFFF_FFFF);
    apb.read(REG_REC_STATUS, status);
    if (status != rec_model_dropped << 16)
      sb.fail($sformatf("REC_STATUS 0x%08h after a pop of the empty FIFO", status));
    apb.read(REG_IRQ_STATUS, status);
    if (status[IRQ_REC_AVAIL]) sb.fail("REC_AVAIL set with the FIFO empty");
  end

  // Push edge from the level interrupt: the slot is freed one cycle after the last output
  // beat, the record lands two cycles later and irq_o follows one cycle after that
  det.gap_percent = 0;
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_REC_AVAIL);
  irq_rose_at = -1;
  calibration = failing_word(3, 0);
  run_words('{calibration});
  latency = calibration.latency;
  if (irq_rose_at != calibration.t_last_out + 2 + REC_PUSH_AFTER_FREE)
    sb.fail($sformatf(
            "record push: irq_o rose at %0d, expected %0d (last output beat %0d)",
            irq_rose_at,
            calibration.t_last_out + 2 + REC_PUSH_AFTER_FREE,
            calibration.t_last_out
            ));
  $display("[%0d] records: latency %0d, last output beat %0d, irq_o rose at %0d", tb_cycle,
           latency, calibration.t_last_out, irq_rose_at);
  pop_all_records("calibration");
  apb.write(REG_IRQ_ENABLE, 0);

  // A pop placed around the push of one failing word, with the FIFO empty, partly filled
  // and full
  foreach (fills[f]) begin
    for (int offset = -2; offset <= 2; offset++) begin
      brc_word fill_words[$];
      brc_word race;
      longint  push_edge;
      longint  pop_edge;
      int      dropped_before;
      dropped_before = rec_model_dropped;
      for (int i = 0; i < fills[f]; i++) fill_words.push_back(failing_word(rng.range(0, 31), 0));
      if (fill_words.size() > 0) run_words(fill_words);
      race = failing_word(rng.range(0, 31), 0);
      fork
        det.send(race);
        begin
          while (race.t_last_in < 0) @(posedge clk);
          write_at(race.t_last_in + latency + 1 + REC_PUSH_AFTER_FREE + offset, REG_REC_POP, 1);
        end
      join
      wait_idle();
      pop_edge  = apb.last_access;
      push_edge = race.t_last_out + 1 + REC_PUSH_AFTER_FREE;
      if (pop_edge < push_edge) begin
        model_pop();
        model_push(race);
      end else if (pop_edge == push_edge) begin
        model_push_pop(race);
        cov.sample_race(
            fills[f] == 0 ? RACE_POP_PUSH_EMPTY :
                          (fills[f] == REC_DEPTH ? RACE_POP_PUSH_FULL : RACE_POP_PUSH));
      end else begin
        model_push(race);
        model_pop();
      end
      $display("[%0d] records: %0d held, pop at %0d, push at %0d: model holds %0d, %0d dropped",
               tb_cycle, fills[f], pop_edge, push_edge, rec_model.size(), rec_model_dropped);

      // Sample whether this round dropped a record, so that rounds below the depth count as held
      cov.sample_records(rec_model_dropped > dropped_before);
      pop_all_records($sformatf(
                      "pop %0d cycles from a push into %0d held", pop_edge - push_edge, fills[f]));
    end
  end
  cov.sample_records(rec_model_dropped > 0);
endtask

// Reset, with an APB transfer whose setup phase is the first cycle after reset. The reset
// synchronizer holds pready low until the transfer's fourth edge.
task automatic reset_with_access(bit write, int addr, int wdata, output int rdata);
  int waited;
  @(negedge clk);
  rst_n = 1'b0;
  det.abort = 1;
  wait_cycles(8);
  void'(sb.flush());
  stim.reset_profiles();
  rec_model.delete();
  rec_model_dropped = 0;
  @(negedge clk);
  rst_n = 1'b1;
  det.abort = 0;
  apb_if.psel = 1'b1;
  apb_if.penable = 1'b0;
  apb_if.pwrite = write;
  apb_if.paddr = APB_ADDR_W'(addr);
  apb_if.pwdata = write ? wdata : 0;
  apb_if.pstrb = write ? 4'hF : 4'h0;
  @(negedge clk);
  apb_if.penable = 1'b1;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!apb_if.pready && waited < 50);
  rdata = int'(apb_if.prdata);
  if (!apb_if.pready || waited + 1 != RESET_APB_DONE_EDGE)
    sb.fail($sformatf(
            "apb: first access after reset completed at edge %0d, expected %0d",
            waited + 1,
            RESET_APB_DONE_EDGE
            ));
  if (apb_if.pslverr) sb.fail("apb: first access after reset got pslverr");
  @(negedge clk);
  apb.idle();
  $display("[%0d] reset released with a %s of 0x%03h in its first cycle", tb_cycle,
           write ? "write" : "read", addr);
endtask

// Check irq_o against IRQ_STATUS and IRQ_ENABLE
task automatic check_irq_level(string where);
  int status;
  int enable;
  apb.read(REG_IRQ_STATUS, status);
  apb.read(REG_IRQ_ENABLE, enable);
  wait_cycles(2);
  if (irq !== ((status & enable & 'hFF) != 0))
    sb.fail($sformatf(
            "%s: irq_o %b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", where, irq, status, enable
            ));
endtask

task automatic expect_status(int expected, string where);
  int status;
  apb.read(REG_IRQ_STATUS, status);
  if (status != expected)
    sb.fail($sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h", where, status, expected));
endtask

// W1C of one source placed around its set; the set edge comes from irq_o
task automatic w1c_race(int source, brc_word race, int set_delay, int offset,
                        output longint set_edge);
  longint clear_edge;
  int status;
  bit expected;
  apb.write(REG_IRQ_ENABLE, 1 << source);
  apb.write(REG_IRQ_STATUS, 1 << source);
  wait_cycles(3);
  irq_rose_at = -1;
  irq_fell_at = -1;
  fork
    det.send(race);
    begin
      while (race.t_last_in < 0) @(posedge clk);
      write_at(race.t_last_in + set_delay + offset, REG_IRQ_STATUS, 1 << source);
    end
  join
  wait_idle();
  clear_edge = apb.last_access;
  set_edge   = irq_rose_at - 1;
  expected   = clear_edge <= set_edge;
  apb.read(REG_IRQ_STATUS, status);
  if (irq_rose_at < 0) sb.fail($sformatf("irq source %0d: irq_o never rose", source));
  else if (status[source] != expected)
    sb.fail($sformatf(
            "irq source %0d: set at %0d, W1C at %0d: bit reads %0d, expected %0d",
            source,
            set_edge,
            clear_edge,
            status[source],
            expected
            ));
  if (irq_rose_at >= 0 && clear_edge == set_edge) cov.sample_race(RACE_W1C_SET);
  $display("[%0d] irq source %0d: set at %0d, W1C at %0d, bit %0d", tb_cycle, source, set_edge,
           clear_edge, status[source]);
endtask

task automatic test_irq();
  int value;
  longint target;
  longint set_edge;
  brc_word w;
  brc_word words[$];
  int latency;
  int set_delay;
  int pending_sources[3] = '{IRQ_REC_AVAIL, IRQ_LENGTH, IRQ_UNCORRECTABLE};
  int race_sources[2] = '{IRQ_UNCORRECTABLE, IRQ_LENGTH};

  // APPLIED set, then a reset with a read of IRQ_STATUS in its first cycle
  apb.write(REG_CTRL, 1);
  wait_apply();
  expect_status(1 << IRQ_APPLIED, "after APPLY");
  reset_with_access(0, REG_IRQ_STATUS, 0, value);
  if (value != 0)
    sb.fail($sformatf("IRQ_STATUS reads 0x%02h in the first cycle after reset", value));
  reset_with_access(1, REG_IRQ_ENABLE, 1 << IRQ_APPLIED, value);
  apb.read(REG_IRQ_ENABLE, value);
  if (value != 1 << IRQ_APPLIED)
    sb.fail($sformatf("IRQ_ENABLE written in the first cycle after reset reads 0x%02h", value));
  expect_status(0, "after reset");
  check_irq_level("after reset");
  show_identity();
  check_reset_profiles();

  // APPLIED with idle inputs takes effect the cycle after the write, irq_o one cycle later
  irq_rose_at = -1;
  apb.write(REG_CTRL, 1);
  target = apb.last_access;
  wait_cycles(6);
  if (irq_rose_at != target + 2)
    sb.fail($sformatf(
            "APPLIED: CTRL written at %0d, irq_o rose at %0d, expected %0d",
            target,
            irq_rose_at,
            target + 2
            ));
  cov.sample_irq(IRQ_APPLIED);

  // Masking and W1C move irq_o one cycle after the write
  irq_fell_at = -1;
  apb.write(REG_IRQ_ENABLE, 0);
  target = apb.last_access;
  wait_cycles(3);
  if (irq_fell_at != target + 1)
    sb.fail($sformatf("IRQ_ENABLE cleared at %0d, irq_o fell at %0d", target, irq_fell_at));
  irq_rose_at = -1;
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  target = apb.last_access;
  wait_cycles(3);
  if (irq_rose_at != target + 1)
    sb.fail($sformatf("IRQ_ENABLE set at %0d, irq_o rose at %0d", target, irq_rose_at));
  apb.write(REG_IRQ_STATUS, 0);
  expect_status(1 << IRQ_APPLIED, "after writing 0 to IRQ_STATUS");
  irq_fell_at = -1;
  apb.write(REG_IRQ_STATUS, 1 << IRQ_APPLIED);
  target = apb.last_access;
  wait_cycles(3);
  if (irq_fell_at != target + 1)
    sb.fail($sformatf("APPLIED cleared at %0d, irq_o fell at %0d", target, irq_fell_at));
  expect_status(0, "after W1C of APPLIED");

  hard_profile(0, 458, 410, 12000, 600, 1);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // Passing words raise nothing
  words.delete();
  for (int i = 0; i < 4; i++) words.push_back(passing_word(rng.range(0, 31), 0));
  run_words(words);
  expect_status(0, "after passing words");

  // A short word: LENGTH, UNCORRECTABLE and the record level
  w = early_last_word(7, 0, 60);
  run_words('{w});
  expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_LENGTH) | (1 << IRQ_UNCORRECTABLE),
                "after a short word");
  check_irq_level("short word, all masked");
  foreach (pending_sources[i]) begin
    apb.write(REG_IRQ_ENABLE, 1 << pending_sources[i]);
    wait_cycles(2);
    if (irq !== 1'b1)
      sb.fail($sformatf("irq_o low with source %0d pending and enabled", pending_sources[i]));
    cov.sample_irq(pending_sources[i]);
  end
  apb.write(REG_IRQ_ENABLE, (1 << IRQ_APPLIED) | (1 << IRQ_REC_DROP));
  check_irq_level("short word, other sources enabled");
  apb.write(REG_IRQ_STATUS, 32'hFF);
  expect_status(1 << IRQ_REC_AVAIL, "after W1C of every bit");

  // Popping the last record drops the level, and irq_o one cycle later
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_REC_AVAIL);
  begin
    brc_record_t record;
    read_record(record);
    check_record(record, rec_model[0]);
    irq_fell_at = -1;
    apb.write(REG_REC_POP, 1);
    model_pop();
    target = apb.last_access;
    wait_cycles(3);
    if (irq_fell_at != target + 1)
      sb.fail($sformatf("last record popped at %0d, irq_o fell at %0d", target, irq_fell_at));
  end
  expect_status(0, "after popping");

  // A failed word of full length: UNCORRECTABLE without LENGTH
  w = failing_word(8, 0);
  run_words('{w});
  latency = w.latency;
  expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE), "after a failed word");

  // Drops
  words.delete();
  for (int i = 0; i < REC_DEPTH; i++) words.push_back(failing_word(rng.range(0, 31), 0));
  run_words(words);
  expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE) | (1 << IRQ_REC_DROP),
                "after a drop");
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_REC_DROP);
  wait_cycles(2);
  if (irq !== 1'b1) sb.fail("irq_o low with REC_DROP pending and enabled");
  cov.sample_irq(IRQ_REC_DROP);

  // Set and W1C in one cycle: set wins. REC_DROP is set at the push, with the FIFO still
  // full.
  for (int offset = -2; offset <= 2; offset++) begin
    w = failing_word(rng.range(0, 31), 0);
    w1c_race(IRQ_REC_DROP, w, latency + 1 + REC_PUSH_AFTER_FREE, offset, set_edge);
    if (set_edge != w.t_last_out + 1 + REC_PUSH_AFTER_FREE)
      sb.fail($sformatf(
              "REC_DROP set at %0d, expected %0d", set_edge, w.t_last_out + 1 + REC_PUSH_AFTER_FREE
              ));
    model_push(w);
  end

  // UNCORRECTABLE and LENGTH: their set cycle is measured once, then the W1C sweeps it
  foreach (race_sources[i]) begin
    w = early_last_word(9, 0, 40);
    w1c_race(race_sources[i], w, 40, 0, set_edge);
    model_push(w);
    set_delay = int'(set_edge - w.t_last_in);
    for (int offset = -2; offset <= 2; offset++) begin
      w = early_last_word(9, 0, 40);
      w1c_race(race_sources[i], w, set_delay, offset, set_edge);
      if (set_edge - w.t_last_in != set_delay)
        sb.fail($sformatf(
                "irq source %0d: set %0d cycles after the last input, not %0d",
                race_sources[i],
                set_edge - w.t_last_in,
                set_delay
                ));
      model_push(w);
    end
  end
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  pop_all_records("end of irq");
endtask

// Outcome counters over a mixed run, clear on write, and a clear meeting an increment
task automatic test_counters();
  brc_word words[$];
  brc_word w;
  int value;
  int kinds[6];
  int first_one;
  int increment_delay;
  longint increment_edge;
  longint clear_edge;

  hard_profile(0, 458, 410, 12000, 600, 0);
  for (int i = 0; i < 150; i++) begin
    int stream;
    stream = rng.range(0, 31);
    case (i % 10)
      0, 1: w = make_word(stream, 0, 0, 0);
      2, 3, 4: w = passing_word(stream, 0);
      5: w = early_last_word(stream, 0, rng.range(1, 114));
      6: w = missing_last_word(stream, 0, rng.range(1, 4));
      7: w = make_word(stream, 1, 2, 0);
      8: w = make_word(stream, 0, rng.range(0, 3), rng.range(49, 80));
      default: w = failing_word(stream, 0);
    endcase
    words.push_back(w);
  end
  shuffle_words(words);
  det.gap_percent = 0;
  det.random_tail_user = 1;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] counters: %0d mixed words", tb_cycle, words.size());
  send_all(words);
  drain(30000);

  // Every counter against the scoreboard
  for (int i = 0; i < COUNTERS; i++) begin
    apb.read(REG_COUNTER + 4 * i, value);
    if (value != sb.tally[i])
      sb.fail($sformatf("counter %0d reads %0d, expected %0d", i, value, sb.tally[i]));
  end
  foreach (kinds[i]) kinds[i] = 0;
  kinds[0] = sb.tally[CNT_HARD_CLEAN];
  kinds[1] = sb.tally[CNT_HARD_CORRECTED];
  kinds[2] = sb.tally[CNT_UNC_LENGTH];
  kinds[3] = sb.tally[CNT_UNC_PROFILE];
  kinds[4] = sb.tally[CNT_UNC_ERASURES];
  kinds[5] = sb.tally[CNT_UNC_NOT_ADMITTED];
  foreach (kinds[i])
    if (kinds[i] == 0) sb.fail($sformatf("counters: outcome kind %0d never occurred", i));
  $display(
      "[%0d] counters: clean %0d corrected %0d length %0d profile %0d erasures %0d not admitted %0d",
      tb_cycle, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5]);

  // No strobes, no clear; any other write clears
  apb.strobe = '0;
  apb.write(REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
  apb.strobe = '1;
  apb.read(REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
  if (value != sb.tally[CNT_HARD_CLEAN])
    sb.fail($sformatf("HARD_CLEAN reads %0d after a write with no strobes", value));
  for (int i = 0; i < COUNTERS; i++) begin
    apb.write(REG_COUNTER + 4 * i, (i % 2) ? 32'hFFFF_FFFF : 32'h0);
    apb.read(REG_COUNTER + 4 * i, value);
    if (value != 0) sb.fail($sformatf("counter %0d reads %0d after a write", i, value));
    sb.tally[i] = 0;
  end

  // Find the increment edge of HARD_CLEAN: a read returns the count as it was during its
  // setup cycle
  w = make_word(2, 0, 0, 0);
  fork
    send_all('{w});
    begin
      while (w.t_last_in < 0) @(posedge clk);
      do
      apb.read(REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
      while (value == 0 && tb_cycle < w.t_last_in + 2000);
    end
  join
  wait_idle();
  first_one = int'(apb.last_access - 1 - w.t_last_in);
  increment_delay = -1;
  for (int r = first_one - 4; r <= first_one; r++) begin
    apb.write(REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
    w = make_word(2, 0, 0, 0);
    fork
      send_all('{w});
      begin
        while (w.t_last_in < 0) @(posedge clk);
        read_at(w.t_last_in + r, REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
      end
    join
    wait_idle();
    if (value != 0 && increment_delay < 0) increment_delay = r - 1;
  end
  $display("[%0d] counters: HARD_CLEAN counts %0d cycles after the last input beat", tb_cycle,
           increment_delay);
  if (increment_delay < 0) sb.fail("counters: increment edge not found");

  // Clear placed around the increment; a clear in the same cycle leaves 1
  for (int offset = -2; offset <= 2 && increment_delay >= 0; offset++) begin
    apb.write(REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
    w = make_word(2, 0, 0, 0);
    fork
      send_all('{w});
      begin
        while (w.t_last_in < 0) @(posedge clk);
        write_at(w.t_last_in + increment_delay + offset, REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
      end
    join
    wait_idle();
    clear_edge = apb.last_access;
    increment_edge = w.t_last_in + increment_delay;
    apb.read(REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
    if (value != ((clear_edge <= increment_edge) ? 1 : 0))
      sb.fail($sformatf(
              "counters: clear at %0d, increment at %0d: HARD_CLEAN reads %0d, expected %0d",
              clear_edge,
              increment_edge,
              value,
              (clear_edge <= increment_edge) ? 1 : 0
              ));
    if (clear_edge == increment_edge) cov.sample_race(RACE_CLEAR_INCREMENT);
    $display("[%0d] counters: clear %0d cycles from the increment, HARD_CLEAN %0d", tb_cycle,
             clear_edge - increment_edge, value);
  end
  for (int i = 0; i < COUNTERS; i++) begin
    apb.write(REG_COUNTER + 4 * i, 0);
    sb.tally[i] = 0;
  end
endtask

// Streams that queue long-deadline words ahead of a short-deadline one, among busy streams
task automatic test_mixed_deadline();
  brc_word words[$];
  brc_word w;
  int target;
  int profile;
  longint stalls_before;

  // Set long and short deadlines at two code sizes, the short ones at the hard-path latency
  // plus the guard
  hard_profile(0, 458, 410, 12000, 600, 0);
  hard_profile(1, 458, 410, HARD_LATENCY_MAX + ceil4(458) + 169, ceil4(458) + 169, 0);
  hard_profile(2, 200, 152, 9000, 600, 0);
  hard_profile(3, 200, 152, HARD_LATENCY_MAX + ceil4(200) + 169, ceil4(200) + 169, 0);

  // Each target stream sends a burst of long-deadline words and then a short-deadline one,
  // back to back, so that the short word joins while the long ones are still inside
  target = 0;
  while (words.size() < 600) begin
    int run;
    run = rng.range(1, 4);
    for (int j = 0; j <= run; j++) begin
      if (j < run) profile = rng.chance(70) ? 0 : 2;
      else profile = rng.chance(60) ? 1 : 3;
      w = rng.chance(5) ? failing_word(target, profile) : passing_word(target, profile);
      words.push_back(w);
    end
    target = (target + 1) % 4;

    // Busy streams in between
    for (int j = rng.range(1, 6); j > 0; j--) begin
      profile = rng.chance(85) ? (rng.chance(60) ? 0 : 2) : (rng.chance(50) ? 1 : 3);
      w = rng.chance(5) ? failing_word(rng.range(4, 31), profile) :
          passing_word(rng.range(4, 31), profile);
      words.push_back(w);
    end
  end
  det.gap_percent = 0;
  det.random_tail_user = 1;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  stalls_before = det.stall_cycles;
  $display("[%0d] mixed_deadline: %0d words, streams 0 to 3 put short deadlines behind long ones",
           tb_cycle, words.size());
  send_all(words);
  drain(30000);
  sample_urgency(words);
  report_distribution("mixed_deadline", words);
  for (int p = 0; p < PROFILES; p++) begin
    brc_word of_profile[$];
    foreach (words[i]) if (words[i].profile == p) of_profile.push_back(words[i]);
    report_distribution($sformatf(
                        "mixed_deadline profile %0d (deadline %0d)", p, stim.prof[p].deadline),
                        of_profile);
  end
  $display("mixed_deadline: input stall cycles %0d", det.stall_cycles - stalls_before);
endtask

// A one-word stream gets its next word while the first is released and freed
task automatic test_same_cycle_release();
  int sizes[2][2] = '{'{458, 410}, '{40, 20}};
  brc_word first;
  brc_word second;
  brc_word words[$];
  int latency;
  int beats;
  int delta;
  int hit_before;
  int hit_leave;
  int hit_free;
  int hit_after;

  hard_profile(0, 458, 410, 12000, 600, 0);
  hard_profile(1, 40, 20, 12000, 600, 0);
  det.gap_percent = 0;
  det.random_tail_user = 1;
  out.set_mode(READY_ALWAYS);
  hit_before = 0;
  hit_leave  = 0;
  hit_free   = 0;
  hit_after  = 0;
  for (int p = 0; p < 2; p++) begin
    first = passing_word(5, p);
    send_all('{first});
    wait_idle();
    latency = first.latency;
    beats   = ceil4(sizes[p][0]);
    $display("[%0d] same_cycle_release: (%0d,%0d) latency %0d, %0d input beats", tb_cycle,
             sizes[p][0], sizes[p][1], latency, beats);

    // The second word's last beat sweeps from well before the first word's last output beat
    // to after its slot is freed
    for (int gap = latency - beats - 8; gap <= latency + 4; gap++) begin
      if (gap < 0) continue;
      first  = rng.chance(20) ? failing_word(5, p) : passing_word(5, p);
      second = rng.chance(20) ? failing_word(5, p) : passing_word(5, p);
      send_all('{first});
      wait_cycles(gap);
      send_all('{second});
      wait_idle(2);
      words.push_back(first);
      words.push_back(second);
      delta = int'(second.t_last_in - first.t_last_out);
      if (delta < 0) hit_before++;
      else if (delta == 0) hit_leave++;
      else if (delta == 1) hit_free++;
      else hit_after++;
    end
  end
  sample_urgency(words);
  $display(
      "same_cycle_release: %0d pairs, second word joined before the first left %0d, at its last beat %0d, at its free %0d, later %0d",
      words.size() / 2, hit_before, hit_leave, hit_free, hit_after);
  if (hit_leave == 0 || hit_free == 0)
    sb.fail("same_cycle_release: the sweep missed the release or the free cycle");
endtask

