// Combined re-reads behind a held input row

localparam int HELD_PROFILE = 0;
localparam int HELD_SLOT = 0;
localparam int HELD_ARM_IDLE = 10;
localparam int HELD_ATTEMPTS = 40;

// Round whose sum fails again and is retained with its sums
localparam int HELD_FAIL_ROUND = 6;

// Codes of the words sent just ahead of the re-read, on profiles 1 to 3
localparam int HELD_AHEAD_N[3] = '{20, 200, 458};
localparam int HELD_AHEAD_K[3] = '{10, 152, 410};

// Words ahead of the re-read in each round, as profiles; the rounds cycle through them
localparam int HELD_VARIANTS = 6;
localparam int HELD_AHEAD[HELD_VARIANTS][2] = '{
    '{0, -1},
    '{0, 0},
    '{1, -1},
    '{2, -1},
    '{3, -1},
    '{1, 0}
};

int held_saturated = 0;

function automatic int held_extreme(int bit_value);
  return bit_value ? -16 : 15;
endfunction

// Failed first read of the block, beyond the hard radius of (96, 48)
function automatic brc_word held_first_read(int stream, int errors);
  brc_word w;
  for (int attempt = 0; attempt < HELD_ATTEMPTS; attempt++) begin
    w = make_word(stream, HELD_PROFILE, errors, 0);
    if (comb_retains(w)) return w;
  end
  sb.fail($sformatf("testbench: no failing first read with %0d errors", errors));
  return w;
endfunction

// Re-read of the block on the first read's stream and tag. A quarter of its symbols carry the
// right bits at full scale, so that many sums clip. Where the first read is wrong the re-read
// sends the right bits at full scale when mend is set, so that the sum decodes, and faintly
// otherwise, so that the sum fails again.
function automatic brc_word held_reread(brc_word first, int errors, bit mend);
  brc_word w;
  int positions[$];
  bit boost[512];
  w = comb_block_read(first, first.stream, HELD_PROFILE);
  w.tag = first.tag;
  stim.inject(w, errors, 0);
  stim.predict(w);

  // Choose the symbols sent at full scale
  foreach (boost[i]) boost[i] = 0;
  stim.pick_positions(first.n, first.n / 4, positions);
  foreach (positions[j]) boost[positions[j]] = 1;
  for (int i = 0; i < first.n; i++) if (first.rx_hard[i] != first.cw[i]) boost[i] = mend;

  // Keep the re-read's own errors as they are
  for (int i = 0; i < first.n; i++) begin
    if (w.rx_hard[i] != w.cw[i]) continue;
    if (boost[i])
      for (int b = 0; b < 10; b++) w.llr[10*i+b] = held_extreme((w.cw[i] >> b) & 1);
    else if (first.rx_hard[i] != first.cw[i])
      for (int b = 0; b < 10; b++) w.llr[10*i+b] = stim.llr_for((w.cw[i] >> b) & 1, rng.range(2, 4));
  end
  stim.predict(w);
  return w;
endfunction

// Sums past the 5-bit range, which the decoder must clip
function automatic int held_clipped(brc_word first, brc_word reread);
  int count;
  int sum;
  count = 0;
  for (int t = 0; t < 10 * first.n; t++) begin
    sum = first.llr[t] + reread.llr[t];
    if (sum > 15 || sum < -16) count++;
  end
  return count;
endfunction

// Symbols of the sum whose hard decision is wrong and not erased
function automatic int held_sum_errors(brc_word probe);
  int count;
  count = 0;
  for (int i = 0; i < probe.n; i++)
  if (!probe.rx_erased[i] && probe.rx_hard[i] != probe.cw[i]) count++;
  return count;
endfunction

// Record of the re-read, if it makes one; a sum that fails again may take any free slot
task automatic held_settle_reread(brc_word w, string where);
  brc_record_t record;
  int status;
  int polls;
  int slot;
  if (!makes_record(w)) begin
    comb_expect_no_record(w);
    return;
  end
  polls = 0;
  do begin
    apb.read(REG_REC_STATUS, status);
    polls++;
  end while ((status & 'hFF) == 0 && polls < 200);
  if ((status & 'hFF) != 1) begin
    sb.fail($sformatf("%s: %0d records held, expected the re-read's only", where, status & 'hFF));
    if ((status & 'hFF) == 0) return;
  end
  read_record(record);
  apb.write(REG_REC_POP, 1);
  slot = record.retained ? int'(record.retain_slot) : COMB_NOT_RETAINED;
  if (comb_retains(w) && slot < 0)
    sb.fail($sformatf("%s: the sum failed again and was not retained", where));
  if (slot >= 0 && comb_slot_word[slot] != null)
    sb.fail($sformatf("%s: the sum was retained in slot %0d, which was not free", where, slot));
  comb_check_combine_record(record, w, slot);
  if (slot >= 0) comb_slot_word[slot] = w;
endtask

// Words of the round that go just ahead of the re-read
function automatic void held_ahead_words(int variant, int stream, ref brc_word ahead[$]);
  brc_word w;
  ahead.delete();
  for (int j = 0; j < 2; j++) begin
    if (HELD_AHEAD[variant][j] < 0) continue;
    w = make_word(stream + j, HELD_AHEAD[variant][j], rng.range(0, 3), 0);
    ahead.push_back(w);
  end
endfunction

// One round: retain the first read in slot 0, arm the slot, and after ten idle cycles send the
// words ahead and the re-read back to back
task automatic held_round(int round, int first_errors, int reread_errors, bit mend);
  brc_word first;
  brc_word reread;
  brc_word probe;
  brc_word ahead[$];
  brc_word sent[$];
  int slot;
  int variant;
  int clipped;
  int attempt;
  string name;
  string goal;

  variant = round % HELD_VARIANTS;
  name = $sformatf("combine_held_reread round %0d", round);
  goal = mend ? "decodes" : "fails again";

  // Retain the first read
  first = held_first_read(1 + round % 8, first_errors);
  comb_send_modeled(first, slot);
  if (slot != HELD_SLOT) sb.fail($sformatf("%s: first read retained in slot %0d", name, slot));

  // Pick a re-read whose sum decodes, or fails again, as the round asks
  attempt = 0;
  do begin
    reread = held_reread(first, reread_errors, mend);
    probe  = comb_sum_probe(first, reread);
    attempt++;
  end while (attempt < HELD_ATTEMPTS &&
             ((probe.exp_outcome == OUTCOME_UNCORRECTABLE) == mend || held_clipped(first, reread) == 0));
  if ((probe.exp_outcome == OUTCOME_UNCORRECTABLE) == mend)
    sb.fail($sformatf("testbench: %s: no re-read found whose sum %s", name, goal));
  clipped = held_clipped(first, reread);
  held_saturated += clipped;
  held_ahead_words(variant, 12 + round % 8, ahead);

  // Arm and wait
  comb_fw_arm(HELD_SLOT, reread.stream, reread.tag);
  wait_cycles(HELD_ARM_IDLE);

  // Send the words ahead and the re-read without a gap
  void'(comb_meet_armed(reread));
  foreach (ahead[i]) sent.push_back(ahead[i]);
  sent.push_back(reread);
  $display(
      "[%0d] %s: first read %0d errors, re-read %0d errors, %0d sums clipped, sum has %0d errors and %0d erasures, %0d words ahead (n %0d)",
      tb_cycle, name, first.inj_errors, reread.inj_errors, clipped, held_sum_errors(probe),
      probe.exp_rho, ahead.size(), ahead[0].n);
  send_all(sent);
  wait_idle();
  $display("[%0d] %s: word ahead last beat at %0d, re-read first beat at %0d, out %s err %0d",
           tb_cycle, name, ahead[ahead.size()-1].t_last_in, reread.t_first_in,
           reread.exp_outcome.name(), reread.exp_err_count);
  if (!reread.combined) sb.fail($sformatf("%s: the model did not combine the re-read", name));
  held_settle_reread(reread, name);
  comb_check_slots(name);
  comb_expect_counter(CNT_COMBINED, "COMBINED");
  comb_free_all_slots();
endtask

task automatic test_combine_held_reread();
  int rounds;

  max_cycles = 200000;
  comb_slots_clear();
  comb_profile(HELD_PROFILE, 96, 48, 0);
  for (int p = 0; p < 3; p++) comb_profile(p + 1, HELD_AHEAD_N[p], HELD_AHEAD_K[p], 0, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  held_saturated = 0;
  rounds = 2 * HELD_VARIANTS;

  for (int round = 0; round < rounds; round++)
    held_round(round, rng.range(25, 30), (round < 3) ? 15 - 5 * round : rng.range(0, 15),
               round != HELD_FAIL_ROUND);

  $display("combine_held_reread: %0d rounds, %0d words combined, %0d sums clipped", rounds,
           sb.tally[CNT_COMBINED], held_saturated);
  if (held_saturated == 0) sb.fail("combine_held_reread: no sum was clipped");
endtask

`BRC_TB_TEST("combine_held_reread", test_combine_held_reread())
