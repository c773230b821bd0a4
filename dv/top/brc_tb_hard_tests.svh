// Hard-path scenarios

// Back-to-back (458, 410): latency and input stalls. With parity output the input leaves
// one cycle in ten idle, as the output port needs.
task automatic test_hard_b2b(bit parity);
  localparam int HOLD_GAP = 4;
  brc_word words[$];
  int mixes[$][2];
  brc_word by_out[$];
  int latency;
  int first_latency;
  int soft_words;
  int held_words;
  int worst;
  bit differs;
  bit off_path;
  bit prev_off_path;
  longint prev_last_out;
  longint stalls_before;

  soft_words = 0;
  held_words = 0;
  if (parity) begin
    brc_tb_profile_t prof;
    prof = stim.prof[0];
    prof.out_parity = 1;
    program_profile(0, prof);
  end
  for (int e = 0; e <= 24; e++) mixes.push_back('{e, 0});
  mixes.push_back('{0, 48});
  mixes.push_back('{0, 47});
  mixes.push_back('{1, 46});
  mixes.push_back('{2, 44});
  mixes.push_back('{5, 38});
  mixes.push_back('{12, 24});
  mixes.push_back('{16, 16});
  mixes.push_back('{20, 8});
  mixes.push_back('{23, 2});
  mixes.push_back('{0, 1});
  mixes.push_back('{25, 0});
  mixes.push_back('{26, 0});
  mixes.push_back('{40, 0});
  mixes.push_back('{0, 49});
  mixes.push_back('{1, 47});
  mixes.push_back('{24, 1});
  mixes.push_back('{10, 30});
  mixes.push_back('{0, 120});
  foreach (mixes[i]) words.push_back(make_word(rng.range(0, 31), 0, mixes[i][0], mixes[i][1]));

  // Channel words and ties
  for (int i = 0; i < 6; i++) begin
    brc_word w;
    w = stim.new_word(rng.range(0, 31), 0);
    stim.channel(w, (i < 3) ? MODEL_CHANNEL_AWGN : MODEL_CHANNEL_BURST, 550 + 50 * i, 100);
    stim.predict(w);
    words.push_back(w);
  end
  for (int i = 0; i < 2; i++) begin
    brc_word w;
    w = stim.new_word(rng.range(0, 31), 0);
    stim.make_ties(w, 60, 2);
    stim.inject(w, 3, 4);
    stim.predict(w);
    words.push_back(w);
  end

  det.gap_percent = parity ? 10 : 0;
  out.set_mode(READY_ALWAYS);
  wait_input_ready();
  stalls_before = det.stall_cycles;
  $display("[%0d] hard_b2b: sending %0d words, %0d%% input gaps, parity output %0d", tb_cycle,
           words.size(), det.gap_percent, parity);
  send_all(words);
  $display("[%0d] hard_b2b: input done, %0d stall cycles", tb_cycle,
           det.stall_cycles - stalls_before);
  drain(20000);

  // Print each word's timing in input order
  foreach (words[i]) begin
    $display(
        "latency: word %0d stream %0d errors %0d erasures %0d %s %s: in %0d..%0d, out %0d..%0d, %0d cycles",
        words[i].id, words[i].stream, words[i].inj_errors, words[i].inj_erasures,
        words[i].exp_outcome.name(), words[i].exp_reason.name(), words[i].t_first_in,
        words[i].t_last_in, (words[i].out != null) ? words[i].out.t_first : -1,
        words[i].t_last_out, words[i].latency);
    if (words[i].stall_cycles > 0)
      $display(
          "stall: word %0d waited %0d cycles, first at beat %0d (first beat accepted at %0d)",
          words[i].id,
          words[i].stall_cycles,
          words[i].first_stall_beat,
          words[i].t_first_in
      );
    if (words[i].t_last_out >= 0) by_out.push_back(words[i]);
  end

  // Check the latency of every word on the hard path, in output order. A soft result is off
  // the hard path, and so is a word that started on the output within HOLD_GAP cycles of an
  // off-path word's last beat, because it was released and waiting behind it.
  by_out.sort(w) with (w.t_last_out);
  first_latency = -1;
  worst = 0;
  differs = 0;
  prev_off_path = 0;
  prev_last_out = -1;
  foreach (by_out[i]) begin
    latency = by_out[i].latency;
    off_path = by_out[i].exp_soft ||
        (prev_off_path && by_out[i].out.t_first - prev_last_out <= HOLD_GAP);
    prev_off_path = off_path;
    prev_last_out = by_out[i].t_last_out;
    if (by_out[i].exp_soft) begin
      soft_words++;
      continue;
    end
    if (off_path) begin
      $display("held: word %0d stream %0d waited behind the word before it, %0d cycles",
               by_out[i].id, by_out[i].stream, latency);
      held_words++;
      continue;
    end
    if (first_latency < 0) first_latency = latency;
    if (latency != first_latency) differs = 1;
    if (latency > worst) worst = latency;
    if (latency > HARD_LATENCY_MAX)
      sb.fail($sformatf(
              "word %0d: hard latency %0d above %0d", by_out[i].id, latency, HARD_LATENCY_MAX));
  end
  if (differs) sb.fail("hard latency is not constant over the back-to-back run");
  if (det.stall_cycles != stalls_before)
    sb.fail($sformatf(
            "s_dec_tready dropped for %0d cycles during back-to-back traffic",
            det.stall_cycles - stalls_before
            ));
  $display("hard_b2b: latency %0d cycles (worst %0d, constant %0d), input stall cycles %0d",
           first_latency, worst, !differs, det.stall_cycles - stalls_before);
  $display("hard_b2b: %0d words on the soft path, %0d held behind them, %s", soft_words,
           held_words, sb.soft_summary());
endtask

// Three more profiles over APB, long and short words mixed back to back
task automatic test_hard_mix();
  brc_tb_profile_t prof;
  brc_word words[$];
  int profile;
  int value;
  int unmapped[$];
  int time_before;
  int time_after;
  bit same;
  longint stalls_before;

  unmapped = '{'h01C, 'h034, 'h060, 'h0FC, 'h230, 'h2FC, 'h340, 'hFFC};

  prof = stim.prof[0];
  prof.enable = 1;
  prof.n = 200;
  prof.k = 152;
  prof.thresh = 3;
  program_profile(1, prof);
  prof.n = 512;
  prof.k = 464;
  prof.thresh = 2;
  prof.deadline = 15000;
  program_profile(2, prof);

  // (60, 12) breaks k >= n - k, so APPLY copies it with ENABLE cleared
  prof.n = 60;
  prof.k = 12;
  prof.thresh = 1;
  prof.deadline = 8000;
  program_profile(3, prof);

  // Unmapped addresses answer with pslverr and read 0
  foreach (unmapped[i]) begin
    apb.read(unmapped[i], value, 1);
    if (value != 0) sb.fail($sformatf("unmapped 0x%03h reads 0x%08h", unmapped[i], value));
    apb.write(unmapped[i], 32'hFFFF_FFFF, 1);
  end
  if (!COMBINE_EN) apb.read('h300, value, 1);

  // Low address bits are ignored, and writes to read-only registers are dropped quietly
  apb.read(REG_ID + 2, value);
  if (value != TB_ID_VALUE) sb.fail($sformatf("ID read at offset 2 gives 0x%08h", value));
  apb.write(REG_ID, 0);
  apb.write(REG_BUILD, 0);
  apb.read(REG_ID, value);
  if (value != TB_ID_VALUE) sb.fail($sformatf("ID reads 0x%08h after a write", value));

  // TIME counts cycles
  apb.read(REG_TIME, time_before);
  wait_cycles(100);
  apb.read(REG_TIME, time_after);
  if (time_after - time_before < 100 || time_after - time_before > 110)
    sb.fail($sformatf("TIME advanced by %0d over about 103 cycles", time_after - time_before));

  // A write with every strobe low has no effect
  apb.strobe = '0;
  apb.write(REG_SHADOW + PROF_DEADLINE, 1234);
  apb.strobe = '1;
  apb.read(REG_SHADOW + PROF_DEADLINE, value);
  if (value != stim.prof[0].deadline)
    sb.fail($sformatf("write with no strobes changed PROF_DEADLINE to %0d", value));

  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) begin
      // Fill values 3 and 1, and a legal short code with n - k above n/4 and parity output
      prof.n = 201;
      prof.k = 153;
      prof.thresh = 3;
      prof.deadline = 12000;
      write_shadow(1, prof);
      prof.n = 512;
      prof.k = 464;
      prof.thresh = 0;
      prof.deadline = 15000;
      write_shadow(2, prof);
      prof.n = 99;
      prof.k = 51;
      prof.thresh = 2;
      prof.out_parity = 1;
      program_profile(3, prof);
      stim.prof[1].n = 201;
      stim.prof[1].k = 153;
      stim.prof[1].thresh = 3;
      stim.prof[2].thresh = 0;
      check_profile_regs(REG_ACTIVE + REG_PROFILE_STRIDE * 1, stim.prof[1], "active", same);
      if (!same) sb.fail("profile 1 active copy not updated by the shared APPLY");
    end
    words.delete();
    for (int i = 0; i < 60; i++) begin
      if (i % 3 == 0) profile = (rng.range(0, 1) == 0) ? 0 : 2;
      else profile = (rng.range(0, 1) == 0) ? 1 : 3;
      words.push_back(random_word(rng.range(0, 31), profile));
    end
    det.gap_percent = 0;
    out.set_mode(READY_ALWAYS);
    stalls_before = det.stall_cycles;
    $display("[%0d] hard_mix: sending %0d words back to back, profile 3 (%0d,%0d) enable %0d",
             tb_cycle, words.size(), stim.prof[3].n, stim.prof[3].k, stim.prof[3].enable);
    send_all(words);
    drain(30000);
    report_latency(words);
    $display("hard_mix: input stall cycles %0d", det.stall_cycles - stalls_before);
  end
endtask

task automatic report_latency(brc_word words[$]);
  int lat_min [PROFILES];
  int lat_max [PROFILES];
  int profile;

  foreach (lat_min[p]) begin
    lat_min[p] = 1 << 30;
    lat_max[p] = -1;
  end
  foreach (words[i]) begin
    if (words[i].t_last_out < 0) continue;
    profile = words[i].profile;
    if (words[i].latency < lat_min[profile]) lat_min[profile] = words[i].latency;
    if (words[i].latency > lat_max[profile]) lat_max[profile] = words[i].latency;
  end
  for (int p = 0; p < PROFILES; p++)
    if (lat_max[p] >= 0)
      $display(
          "hard_mix: profile %0d (%0d,%0d) latency %0d..%0d cycles",
          p,
          stim.prof[p].n,
          stim.prof[p].k,
          lat_min[p],
          lat_max[p]
      );
endtask

// 32 interleaved streams with random gaps and random tready
task automatic test_streams32();
  brc_word words[$];
  int per_stream[STREAMS];
  foreach (per_stream[s]) per_stream[s] = 0;
  for (int i = 0; i < 256; i++) begin
    int stream;
    stream = (i < 32) ? i : rng.range(0, 31);
    per_stream[stream]++;
    words.push_back(random_word(stream, 0));
  end
  sb.check_deadline = 0;
  det.gap_percent = 10;
  det.random_tail_user = 1;
  out.set_mode(READY_RANDOM, 70);
  $display("[%0d] streams32: %0d words over 32 streams, 10%% input gaps, 70%% tready", tb_cycle,
           words.size());
  send_all(words);
  drain(100000);

  // Back to back with tready high, deadlines checked again
  words.delete();
  for (int i = 0; i < 64; i++) words.push_back(random_word(i % 32, 0));
  wait_cycles(10);
  sb.check_deadline = 1;
  det.gap_percent   = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] streams32: %0d words round robin, back to back", tb_cycle, words.size());
  send_all(words);
  drain(30000);
endtask

// Early and missing tlast, disabled profile, then normal traffic
task automatic test_malformed();
  brc_word words[$];
  brc_word w;
  int value;
  int kind;

  for (int i = 0; i < 48; i++) begin
    kind = i % 4;
    w = stim.new_word(rng.range(0, 31), (kind == 3) ? 1 : 0);
    if (kind == 1) begin
      w.shape = SHAPE_EARLY_LAST;
      w.shape_beats = (i == 1) ? ceil4(w.n) - 1 : ((i == 5) ? 1 : rng.range(1, ceil4(w.n) - 1));
    end else if (kind == 2) begin
      w.shape = SHAPE_MISSING_LAST;
      w.shape_beats = (i == 2) ? 1 : rng.range(1, 6);
    end
    stim.inject(w, rng.range(0, 10), rng.range(0, 10));
    stim.predict(w);
    words.push_back(w);
  end
  for (int i = 0; i < 8; i++) words.push_back(random_word(rng.range(0, 31), 0));

  apb.write(REG_IRQ_ENABLE, 1 << IRQ_LENGTH);
  det.gap_percent = 5;
  det.random_tail_user = 1;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] malformed: %0d words, early tlast, missing tlast and disabled profile", tb_cycle,
           words.size());
  send_all(words);
  drain(30000);
  check_records();

  // Length faults raise their interrupt, which clears on write
  apb.read(REG_IRQ_STATUS, value);
  if (!value[IRQ_LENGTH]) sb.fail("IRQ_STATUS length bit not set after length faults");
  if (!value[IRQ_UNCORRECTABLE]) sb.fail("IRQ_STATUS uncorrectable bit not set");
  if (!irq) sb.fail("irq_o low with the length interrupt enabled and pending");
  apb.write(REG_IRQ_STATUS, 1 << IRQ_LENGTH);
  apb.read(REG_IRQ_STATUS, value);
  if (value[IRQ_LENGTH]) sb.fail("IRQ_STATUS length bit still set after write-one-to-clear");
  apb.write(REG_IRQ_ENABLE, 0);
endtask

// 47 erasures and one error at (458, 410) over many words
task automatic test_verdict_hole();
  brc_word words[$];
  brc_word w;
  int mix;
  int corrected_wrong;
  for (int i = 0; i < 160; i++) begin
    mix = i % 8;
    case (mix)
      5: w = make_word(rng.range(0, 31), 0, 1, 46);
      6: w = make_word(rng.range(0, 31), 0, 0, 48);
      7: w = make_word(rng.range(0, 31), 0, 1, 48);
      default: w = make_word(rng.range(0, 31), 0, 1, 47);
    endcase
    if (w.inj_erasures == 47 && w.exp_outcome == OUTCOME_CORRECTED)
      sb.fail($sformatf("%s: model corrects 47 erasures and one error", w.describe()));
    words.push_back(w);
  end
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] verdict_hole: %0d words with 46 to 48 erasures and one error", tb_cycle,
           words.size());
  send_all(words);
  drain(30000);
  corrected_wrong = 0;
  foreach (words[i]) begin
    if (words[i].inj_erasures == 47 && words[i].t_last_out >= 0 &&
          words[i].exp_outcome != OUTCOME_UNCORRECTABLE)
      corrected_wrong++;
  end
  $display("verdict_hole: %0d words, %0d expected corrected with 47 erasures", words.size(),
           corrected_wrong);
  check_records();
endtask

// Errors at fill positions and above n: a locator root there must fail the verdict
task automatic test_fill_root();
  brc_tb_profile_t prof;
  brc_word words[$];
  brc_word w;
  int profile;
  int fill;
  int extra;
  int failed;

  prof   = stim.prof[0];
  prof.n = 201;
  prof.k = 153;
  program_profile(1, prof);
  prof.n = 99;
  prof.k = 51;
  program_profile(3, prof);

  failed = 0;
  for (int i = 0; i < 120; i++) begin
    profile = (i % 3 == 0) ? 0 : ((i % 3 == 1) ? 1 : 3);
    fill = (4 - stim.prof[profile].n % 4) % 4;
    extra = (i % 4 == 3) ? fill + rng.range(1, 3) : rng.range(1, fill);
    w = stim.new_word_from_longer(rng.range(0, 31), profile, extra);
    stim.inject(w, rng.range(0, 8), (i % 5 == 0) ? rng.range(1, 10) : 0);
    stim.predict(w);
    if (w.exp_outcome == OUTCOME_UNCORRECTABLE) failed++;
    words.push_back(w);
  end
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] fill_root: %0d words with errors at or above n, %0d expected to fail", tb_cycle,
           words.size(), failed);
  send_all(words);
  drain(30000);
endtask

// APPLY while words of the old profile are in flight
task automatic test_profile_rewrite();
  brc_tb_profile_t old_prof;
  brc_tb_profile_t new_prof;
  brc_word words[$];
  brc_word first;
  brc_word second;
  longint apply_done;
  longint beats_before;
  longint applied_at;
  int value;

  old_prof = stim.prof[0];
  new_prof = old_prof;
  new_prof.n = 200;
  new_prof.k = 152;
  new_prof.thresh = 4;
  new_prof.deadline = 9000;
  new_prof.out_parity = 1;

  // Old words in flight while the shadow is written and applied
  for (int i = 0; i < 6; i++) words.push_back(random_word(rng.range(0, 3), 0));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] profile_rewrite: 6 old words, then APPLY", tb_cycle);
  send_all(words);
  program_profile(0, new_prof);
  words.delete();
  for (int i = 0; i < 6; i++) words.push_back(random_word(rng.range(0, 3), 0));
  send_all(words);
  drain(20000);

  // APPLY written during a word stays pending until the input is between words. The word
  // that follows back to back has its first beat in that cycle, so it keeps the old set.
  first = random_word(5, 0);
  second = random_word(5, 0);
  apply_done = -1;
  applied_at = -1;
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  beats_before = det.beats;
  fork
    begin
      longint start;
      start = tb_cycle;
      while (!irq && tb_cycle - start < 2000) @(posedge clk);
      applied_at = tb_cycle;
    end
  join_none
  $display("[%0d] profile_rewrite: APPLY during a (%0d,%0d) word", tb_cycle, first.n, first.k);
  fork
    begin
      det.send(first);
      det.send(second);
    end
    begin
      while (det.beats < beats_before + 5) @(posedge clk);
      write_shadow(0, old_prof);
      apb.write(REG_CTRL, 1);
      apb.read(REG_CTRL, value);
      apply_done = tb_cycle;
      if (!value[0] && apply_done < first.t_last_in)
        sb.fail("CTRL.APPLY not pending while a word is open");
    end
  join
  if (apply_done >= first.t_last_in)
    sb.fail(
        $sformatf(
        "APPLY finished at %0d, not before the word's last beat at %0d", apply_done, first.t_last_in
        ));
  if (second.t_first_in != first.t_last_in + 1) begin
    // A stall between the words lets the APPLY land first: the second word is then a
    // short word of the new profile
    $display(
        "[%0d] profile_rewrite: input stalled between the words, second word takes the new set",
        tb_cycle);
    begin
      int moved[5120];
      foreach (moved[i]) moved[i] = 0;
      for (int j = 0; j < second.n; j++)
      for (int b = 0; b < 10; b++) moved[10*(old_prof.n-1-j)+b] = second.llr[10*(second.n-1-j)+b];
      second.llr = moved;
    end
    second.prof = old_prof;
    second.shape = SHAPE_EARLY_LAST;
    second.shape_beats = ceil4(second.n);
    second.n = old_prof.n;
    second.k = old_prof.k;
    stim.predict(second);
  end
  wait_apply();
  $display(
      "[%0d] profile_rewrite: first word last beat %0d, second word first beat %0d, irq for APPLIED at %0d",
      tb_cycle, first.t_last_in, second.t_first_in, applied_at);
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  stim.prof[0] = old_prof;
  drain(20000);

  // Old profile back, threshold check on fresh words
  words.delete();
  for (int i = 0; i < 4; i++) words.push_back(random_word(rng.range(0, 3), 0));
  send_all(words);
  drain(20000);
endtask

// Reset in mid-traffic, then an access on every port in the first cycle after it
task automatic reset_in_traffic(int reset_after, brc_ready_e ready_mode);
  brc_word words[$];
  brc_word first;
  int lost;
  int value;
  bit error;

  for (int i = 0; i < 24; i++) words.push_back(random_word(rng.range(0, 31), 0));
  out.set_mode(ready_mode, 60);
  det.gap_percent = 0;
  sending = 1;
  fork
    begin
      send_all(words);
      sending = 0;
    end
    begin
      wait_cycles(reset_after);
      @(posedge clk);
      #(HALF_PERIOD / 2);
      rst_n = 1'b0;
      det.abort = 1;
    end
  join_any
  wait (rst_n == 1'b0);
  wait_cycles(4);
  wait (sending == 0);
  lost = sb.flush();
  stim.reset_profiles();
  $display("[%0d] reset asserted in traffic; %0d accepted words dropped", tb_cycle, lost);

  // Release at a falling edge with every port busy
  first = random_word(rng.range(0, 31), 0);
  @(negedge clk);
  rst_n = 1'b1;
  det.abort = 0;
  out.set_mode(READY_TOGGLE);

  // Let the interfaces see the release before offering, still inside the first cycle
  #1;
  fork
    det.send(first, 1);
    begin
      apb_if.psel = 1'b1;
      apb_if.penable = 1'b0;
      apb_if.pwrite = 1'b1;
      apb_if.paddr = APB_ADDR_W'(REG_SHADOW + REG_PROFILE_STRIDE * 1 + PROF_DEADLINE);
      apb_if.pwdata = 32'd7777;
      apb_if.pstrb = 4'hF;
      @(negedge clk);
      apb_if.penable = 1'b1;
      do @(posedge clk); while (!apb_if.pready);
      if (apb_if.pslverr) sb.fail("apb: write in the first cycle after reset got pslverr");
      @(negedge clk);
      apb.idle();
      apb.read(REG_SHADOW + REG_PROFILE_STRIDE * 1 + PROF_DEADLINE, value);
      if (value != 7777) sb.fail($sformatf("shadow written after reset reads %0d", value));
      apb.write(REG_SHADOW + REG_PROFILE_STRIDE * 1 + PROF_DEADLINE, stim.prof[1].deadline);
      check_reset_profiles();
    end
  join
  $display("[%0d] first word after reset accepted at cycle %0d", tb_cycle, first.t_first_in);
  if (first.t_first_in < 0) sb.fail("the word offered in the first cycle after reset was not sent");
endtask

task automatic test_reset_mid();
  brc_word words[$];
  reset_in_traffic(rng.range(300, 900), READY_ALWAYS);
  drain(20000);
  reset_in_traffic(rng.range(1500, 2500), READY_RANDOM);
  drain(20000);

  // Traffic again
  for (int i = 0; i < 24; i++) words.push_back(random_word(rng.range(0, 31), 0));
  out.set_mode(READY_ALWAYS);
  $display("[%0d] reset_mid: traffic after the resets", tb_cycle);
  send_all(words);
  drain(20000);
endtask

// Output stalls fill the store and hold the input
task automatic test_backpressure();
  brc_word words[$];
  longint stalls_before;
  for (int i = 0; i < 150; i++) words.push_back(random_word(rng.range(0, 7), 0));
  sb.check_deadline = 0;
  det.gap_percent = 0;
  stalls_before = det.stall_cycles;
  fork
    send_all(words);
    begin
      out.set_mode(READY_STALLS, 200, 1500);
      wait_cycles(6000);
      $display("[%0d] backpressure: tready held low", tb_cycle);
      out.set_mode(READY_RANDOM, 0);
      wait_cycles(12000);
      $display("[%0d] backpressure: tready random", tb_cycle);
      out.set_mode(READY_RANDOM, 30);
      wait_cycles(6000);
      out.set_mode(READY_ALWAYS);
    end
  join
  drain(60000);
  $display("backpressure: input stall cycles %0d, output stall cycles %0d",
           det.stall_cycles - stalls_before, out.stalled_cycles);
  if (det.stall_cycles == stalls_before)
    sb.fail("store never filled: no input stall under a long output stall");
endtask

