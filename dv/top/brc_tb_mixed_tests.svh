// Scenarios across features

localparam int MIX_GROUPS = 4;
localparam int MIX_GROUP_SPAN = 72;
localparam int MIX_APPLY_STREAM = 4;

// Anchors of the APPLY write: first beats, last beats, the earlier of two last beats
localparam int MIX_AT_FIRST = 0;
localparam int MIX_AT_LAST = 1;
localparam int MIX_AT_EARLY_LAST = 2;

// Firmware arms of the random scenario that name a word of another n
localparam int MIX_REREAD_MISMATCH_PERCENT = 15;

// Inputs between words, and the cycle in which an APPLY written at mix_apply_write must take
// effect: the first later cycle that starts with both inputs between words. The encoder
// checker gets the new set in that cycle, before any later message is resolved.
bit mix_dec_between = 1'b1;
bit mix_enc_between = 1'b1;
longint mix_apply_write = -1;
longint mix_apply_effect = -1;
brc_enc_set mix_apply_set = null;

bit mix_sending = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    mix_dec_between = 1'b1;
    mix_enc_between = 1'b1;
  end else begin
    if (mix_apply_write >= 0 && mix_apply_effect < 0 && tb_cycle >= mix_apply_write + 1 &&
        mix_dec_between && mix_enc_between) begin
      mix_apply_effect = tb_cycle;
      if (mix_apply_set != null && enc_chk != null) begin
        mix_apply_set.from_cycle = tb_cycle + 1;
        enc_chk.sets.push_back(mix_apply_set);
        mix_apply_set = null;
      end
    end
    if (in_if.tvalid && in_if.tready) mix_dec_between = in_if.tlast;
    if (s_enc_tvalid && s_enc_tready) mix_enc_between = s_enc_tlast;
  end
end

// ------------------------------------------------------------------------
// Shared steps

// Send a normal word whose last beat is held back until it can be taken at last_at. A reset
// ends the word like any other beat.
task automatic mix_dec_send(brc_word w, longint last_at);
  int total;
  int count;
  int sent;
  bit last;
  longint taken_at;
  logic [DEC_TUSER_W-1:0] user;
  brc_dec_tuser_t tuser;

  tuser.tag = w.tag[TAG_W-1:0];
  tuser.profile = w.profile[PROF_W-1:0];
  tuser.stream = w.stream[STREAM_W-1:0];
  user = tuser;
  total = ceil4(w.n);
  sent = 0;
  det.busy = 1;
  for (int beat = 0; beat < total; beat++) begin
    count = w.n - sent;
    if (count > 4) count = 4;
    last = (beat == total - 1);
    if (last && beat > 0 && last_at >= 0) begin
      det.release_bus();
      while (tb_cycle < last_at - 1 && !det.abort && rst_n) @(posedge clk);
    end
    det.put(det.pack(w, sent, count), user, last, 0, taken_at);
    if (taken_at < 0) begin
      det.busy = 0;
      return;
    end
    if (beat == 0) begin
      w.t_first_in = taken_at;
      sb.expect_word(w);
    end
    sent += count;
    if (sent == w.n) w.t_last_in = taken_at;
  end
  det.release_bus();
  det.busy = 0;
endtask

// Assert reset and clear every expectation; the caller releases it with reg_reset_release
task automatic mix_reset_enter(string where);
  int lost_words;
  int lost_msgs;
  lost_words = sb.outstanding();
  enc_abort = 1'b1;
  reg_reset_enter();
  while (enc_busy || mix_sending) @(posedge clk);
  lost_msgs = (enc_chk != null) ? enc_chk.flush(tb_cycle, stim.prof) : 0;
  comb_slots_clear();
  $display("[%0d] %s: reset, %0d decoder words and %0d encoder messages lost", tb_cycle, where,
           lost_words, lost_msgs);
endtask

// A word that fails the hard verdict and that the soft path cannot correct either
function automatic bit mix_fails_alone(brc_word w);
  if (w.exp_outcome != OUTCOME_UNCORRECTABLE) return 0;
  if (!w.soft_possible) return 1;
  w.soft_model();
  return w.soft_rc != 1;
endfunction

// ------------------------------------------------------------------------
// APPLY against an open word and an open message

// Four groups of one decoder word and one encoder message of profile 1, first beats taken
// together at S_g and last beats at L_g = S_(g+1) - 1. The APPLY is written with its access
// phase ending at edge W. Both inputs are between words only in the cycles S_g, so the APPLY
// takes effect at the first S_g after W. The groups up to that one keep the old set. A
// positive stagger ends the first message that many cycles before the first word, a negative
// one the word before the message.
task automatic mix_apply_case(string name, int anchor, int offset, int stagger,
                              brc_tb_profile_t old_prof, brc_tb_profile_t new_prof);
  brc_word words[MIX_GROUPS];
  brc_enc_msg msgs[MIX_GROUPS];
  brc_tb_profile_t next[PROFILES];
  longint starts[MIX_GROUPS];
  longint dec_last[MIX_GROUPS];
  longint enc_last[MIX_GROUPS];
  longint write_edge;
  longint effect;
  longint irq_edge;
  int effect_group;
  int value;
  string line;

  // New set in the shadow of profile 1, APPLIED interrupt enabled
  next = stim.prof;
  next[1] = active_of(new_prof);
  apb.write(REG_SHADOW + REG_PROFILE_STRIDE + PROF_CODE, code_reg(new_prof));
  apb.write(REG_SHADOW + REG_PROFILE_STRIDE + PROF_SOFT, soft_reg(new_prof));
  apb.write(REG_SHADOW + REG_PROFILE_STRIDE + PROF_FLAGS, flags_reg(new_prof));
  write_rel_shadow(1, new_prof);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  enc_wait_ready(name);
  wait_input_ready();

  // Plan the groups and the write
  starts[0] = tb_cycle + 24;
  for (int g = 0; g < MIX_GROUPS; g++) begin
    if (g > 0) starts[g] = starts[g-1] + MIX_GROUP_SPAN;
    dec_last[g] = starts[g] + MIX_GROUP_SPAN - 1;
    enc_last[g] = dec_last[g];
  end
  if (stagger > 0) enc_last[0] -= stagger;
  if (stagger < 0) dec_last[0] += stagger;
  case (anchor)
    MIX_AT_FIRST: write_edge = starts[0] + offset;
    MIX_AT_LAST: write_edge = dec_last[0] + offset;
    default:
    write_edge = ((enc_last[0] < dec_last[0]) ? enc_last[0] : dec_last[0]) + offset;
  endcase
  effect_group = 0;
  while (effect_group < MIX_GROUPS && starts[effect_group] < write_edge + 1) effect_group++;
  if (effect_group >= MIX_GROUPS - 1) begin
    sb.fail($sformatf("testbench: %s leaves no group after the APPLY", name));
    return;
  end

  // Words of each group for the set it must see
  for (int g = 0; g < MIX_GROUPS; g++) begin
    stim.prof[1] = (g <= effect_group) ? old_prof : next[1];
    words[g] = passing_word(MIX_APPLY_STREAM, 1);
    msgs[g]  = enc_message(1);
  end
  stim.prof[1] = old_prof;

  mix_apply_write = -1;
  mix_apply_effect = -1;
  mix_apply_set = new(-1, next);
  irq_edge = -1;
  fork
    // Each send returns at the edge of its last beat, so the next group's first beat follows
    // at once unless the plan leaves a gap
    begin
      wait_edge(starts[0] - 1);
      for (int g = 0; g < MIX_GROUPS; g++) begin
        while (tb_cycle < starts[g] - 1) @(posedge clk);
        mix_dec_send(words[g], dec_last[g]);
      end
    end
    begin
      enc_busy = 1;
      wait_edge(starts[0] - 1);
      for (int g = 0; g < MIX_GROUPS; g++) begin
        while (tb_cycle < starts[g] - 1) @(posedge clk);
        enc_send(msgs[g], 0, enc_last[g]);
      end
      enc_busy = 0;
    end
    begin
      write_at(write_edge, REG_CTRL, 1);
      mix_apply_write = apb.last_access;
    end
    begin
      longint start;
      start = tb_cycle;
      while (irq !== 1'b1 && tb_cycle - start < 6000) @(posedge clk);
      irq_edge = tb_cycle;
    end
  join
  effect = mix_apply_effect;
  stim.prof = next;
  enc_drain(name, 6000);
  drain_quiet(6000);

  line = "";
  for (int g = 0; g < MIX_GROUPS; g++)
    line = {
      line,
      $sformatf(
          " [%0d..%0d/%0d (%0d,%0d), enc %0d..%0d (%0d,%0d)]",
          words[g].t_first_in,
          words[g].t_last_in,
          dec_last[g],
          words[g].n,
          words[g].k,
          msgs[g].t_first_in,
          msgs[g].t_last_in,
          msgs[g].n,
          msgs[g].k
      )
    };
  $display("%s: APPLY written at %0d, effect at %0d (planned %0d), irq at %0d, groups%s", name,
           write_edge, effect, starts[effect_group], irq_edge, line);

  // Placement as planned up to the effect, so that the case named is the one that ran
  for (int g = 0; g <= effect_group; g++) begin
    if (words[g].t_first_in != starts[g] || msgs[g].t_first_in != starts[g])
      sb.fail($sformatf(
              "%s: group %0d first beats taken at %0d (decoder) and %0d (encoder), planned %0d",
              name,
              g,
              words[g].t_first_in,
              msgs[g].t_first_in,
              starts[g]
              ));
    if (g < effect_group && (words[g].t_last_in != dec_last[g] || msgs[g].t_last_in != enc_last[g]))
      sb.fail($sformatf(
              "%s: group %0d last beats taken at %0d (decoder) and %0d (encoder), planned %0d and %0d",
              name,
              g,
              words[g].t_last_in,
              msgs[g].t_last_in,
              dec_last[g],
              enc_last[g]
              ));
  end
  if (mix_apply_write != write_edge)
    sb.fail($sformatf("%s: APPLY write ended at %0d, planned %0d", name, mix_apply_write,
                      write_edge));
  if (effect != starts[effect_group])
    sb.fail($sformatf(
            "%s: inputs first between words at %0d after the write, planned %0d",
            name,
            effect,
            starts[effect_group]
            ));

  // Snapshots of the encoder messages
  for (int g = 0; g < MIX_GROUPS; g++) begin
    bit old_code;
    old_code = msgs[g].n == old_prof.n && msgs[g].k == old_prof.k;
    if (msgs[g].resolved && old_code != (g <= effect_group))
      sb.fail($sformatf(
              "%s: message of group %0d checked as (%0d,%0d)", name, g, msgs[g].n, msgs[g].k));
  end

  // Interrupt, CTRL and the active copy
  if (irq_edge < effect + 1 || irq_edge > effect + 3)
    sb.fail($sformatf("%s: irq for APPLIED at %0d, APPLY took effect at %0d", name, irq_edge,
                      effect));
  apb.read(REG_CTRL, value);
  if (value != 0) sb.fail($sformatf("%s: CTRL reads 0x%08h after the APPLY", name, value));
  apb.read(REG_ACTIVE + REG_PROFILE_STRIDE + PROF_CODE, value);
  if ((value & 'h03FF_03FF) != code_reg(next[1]))
    sb.fail($sformatf("%s: ACT_CODE 1 reads 0x%08h, expected 0x%08h", name, value, code_reg(
            next[1])));
  apb.read(REG_STATUS, value);
  if (value != 0) sb.fail($sformatf("%s: STATUS reads 0x%08h", name, value));
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  cov.sample_irq(IRQ_APPLIED);
endtask

task automatic test_mixed_apply();
  brc_tb_profile_t want[PROFILES];
  brc_tb_profile_t old_prof;
  brc_tb_profile_t new_prof;
  string names[8] = '{
      "mixed_apply before the first beats",
      "mixed_apply in the first beats",
      "mixed_apply mid-word",
      "mixed_apply one cycle before the last beats",
      "mixed_apply in the last beats",
      "mixed_apply one cycle after the last beats",
      "mixed_apply in the encoder's last beat, decoder later",
      "mixed_apply one cycle after the decoder's last beat, encoder later"
  };
  int anchors[8] = '{
      MIX_AT_FIRST,
      MIX_AT_FIRST,
      MIX_AT_FIRST,
      MIX_AT_LAST,
      MIX_AT_LAST,
      MIX_AT_LAST,
      MIX_AT_EARLY_LAST,
      MIX_AT_EARLY_LAST
  };
  int offsets[8] = '{-1, 0, 17, -1, 0, 1, 0, 1};
  int staggers[8] = '{0, 0, 0, 0, 0, 0, 6, -6};

  enc_begin("mixed_apply", 150000);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  enc_ready_percent = 100;

  // Old and new codes of profile 1, the longer after the shorter so that no first beat waits
  old_prof = enc_code(stim.prof[1], 120, 96);
  new_prof = enc_code(stim.prof[1], 240, 208);
  new_prof.thresh = 3;
  for (int c = 0; c < 8; c++) begin
    want = stim.prof;
    want[1] = old_prof;
    enc_program(want, $sformatf("%s, old code", names[c]));
    mix_apply_case(names[c], anchors[c], offsets[c], staggers[c], stim.prof[1], new_prof);
  end
  enc_drain("mixed_apply");
  $display("mixed_apply: %0d codewords and %0d decoder words checked", enc_chk.checked,
           sb.compared - enc_chk.checked);
endtask

// ------------------------------------------------------------------------
// Reset under encoder and decoder traffic

// Back-to-back (458, 410) words and messages with both outputs ready: no input stall, constant
// hard latency, one codeword every ceil(n/4) cycles
task automatic mix_full_rate(string where);
  brc_word words[$];
  brc_enc_msg msgs[$];
  longint stalls_before;
  int first_latency;
  int rows;
  int interval;
  bit differs;

  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;
  enc_ready_percent = 100;
  enc_burst_percent = 0;
  enc_gap_percent = 0;
  for (int i = 0; i < 20; i++) words.push_back(passing_word(rng.range(0, 31), 0));
  for (int i = 0; i < 8; i++) msgs.push_back(enc_message(0));
  wait_input_ready();
  enc_wait_ready(where);
  stalls_before = det.stall_cycles;
  fork
    send_all(words);
    enc_send_all(msgs);
  join
  drain_quiet(20000);
  enc_drain(where);

  first_latency = words[0].latency;
  differs = 0;
  foreach (words[i]) if (words[i].latency != first_latency) differs = 1;
  if (differs || first_latency < 0 || first_latency > HARD_LATENCY_MAX)
    sb.fail($sformatf("%s: hard latency not constant (first %0d)", where, first_latency));
  if (det.stall_cycles != stalls_before)
    sb.fail($sformatf(
            "%s: s_dec_tready low for %0d cycles in back-to-back traffic",
            where,
            det.stall_cycles - stalls_before
            ));
  rows = ceil4(stim.prof[0].n);
  for (int i = 2; i < msgs.size(); i++) begin
    interval = int'(msgs[i].t_first_in - msgs[i-1].t_first_in);
    if (interval != rows)
      sb.fail($sformatf("%s: message %0d accepted %0d cycles after the one before, expected %0d",
                        where, i, interval, rows));
    interval = int'(msgs[i].t_last_out - msgs[i-1].t_last_out);
    if (interval != rows)
      sb.fail($sformatf("%s: codeword %0d left %0d cycles after the one before, expected %0d",
                        where, i, interval, rows));
  end
  $display("[%0d] %s: full rate, latency %0d, input stalls %0d, %0d codewords", tb_cycle, where,
           first_latency, det.stall_cycles - stalls_before, msgs.size());
endtask

// Outputs stay quiet with nothing in flight
task automatic mix_expect_quiet(string where, int cycles);
  int busy_cycles;
  busy_cycles = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (out_if.tvalid !== 1'b0 || m_enc_tvalid !== 1'b0 || irq !== 1'b0) busy_cycles++;
  end
  if (busy_cycles > 0)
    sb.fail($sformatf(
            "%s: m_dec_tvalid, m_enc_tvalid or irq_o high in %0d of %0d idle cycles",
            where,
            busy_cycles,
            cycles
            ));
endtask

// One reset at a point of the soft job's run, with a word, a message and an APB read waiting
// in the first cycle after it
task automatic mix_reset_round(int round, int reset_after, brc_ready_e ready_mode, int ready_a,
                               int ready_b);
  brc_tb_profile_t want[PROFILES];
  brc_word words[$];
  brc_word soft_first;
  brc_word first;
  brc_enc_msg msgs[$];
  brc_enc_msg first_msg;
  longint start;
  longint done_edge;
  int in_flight;
  int value;
  bit error;
  string where;

  where = $sformatf("mixed_reset round %0d", round);

  // Traffic profiles
  want = stim.prof;
  want[1] = enc_code(stim.prof[1], 204, 188);
  want[1].out_parity = 1;
  enc_program(want, where);
  apb.write(REG_IRQ_ENABLE, 'hFF);
  reg_write_profile(2, reg_make_profile(200, 152, 6, 3, 9000, 300, 3000, 'h7));
  reg_write_profile(3, reg_make_profile(96, 48, 10, 1, 5000, 200, 2000, 'h9));

  // A soft job first, then hard words, another soft job and failures on the hard-only profile
  soft_first = null;
  for (int i = 0; i < 80; i++) begin
    brc_word w;
    if (SOFT_EN && (i == 0 || i == 9)) begin
      w = soft_word_at(i % 32, 0, 1023 - round);
      w.soft_need = SOFT_ANY;
      if (i == 0) soft_first = w;
    end else if (i % 5 == 2) begin
      w = failing_word(rng.range(0, 31), 1);
    end else begin
      w = passing_word(rng.range(0, 31), (i % 3 == 0) ? 1 : 0);
    end
    words.push_back(w);
  end
  for (int i = 0; i < 80; i++) msgs.push_back(enc_message(i % 2));
  out.set_mode(ready_mode, ready_a, ready_b);
  sb.check_deadline = ready_mode == READY_ALWAYS;
  enc_ready_percent = (round == 1) ? 100 : 60;
  det.gap_percent = 0;
  fork
    enc_send_all(msgs);
    begin
      mix_sending = 1;
      send_all(words);
      mix_sending = 0;
    end
  join_none

  // Reset a set time after the first word's last beat
  start = tb_cycle;
  while (words[0].t_last_in < 0 && tb_cycle - start < 5000) @(posedge clk);
  wait_cycles(reset_after);
  in_flight = 0;
  foreach (words[i]) if (words[i].t_first_in >= 0 && words[i].t_last_out < 0) in_flight++;
  $display(
      "[%0d] %s: reset %0d cycles after the first word, %0d words and %0d messages in flight, m_dec_tvalid %b m_enc_tvalid %b irq %b",
      tb_cycle, where, reset_after, in_flight, enc_chk.pending.size(), out_if.tvalid,
      m_enc_tvalid, irq);
  if (in_flight < 2 || enc_chk.pending.size() == 0)
    sb.fail($sformatf("%s: too little traffic in flight at the reset", where));
  if (soft_first != null && soft_first.t_last_out >= 0)
    sb.fail($sformatf("%s: the soft job left before the reset", where));
  @(posedge clk);
  #(HALF_PERIOD / 2);
  mix_reset_enter(where);

  // Release with a word, a message and a read of IRQ_STATUS offered in the first cycle
  first = passing_word(rng.range(0, 31), 0);
  first_msg = enc_message(0);
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  reg_reset_release();
  enc_abort = 1'b0;
  fork
    begin
      #1;
      det.send(first, 1);
    end
    begin
      enc_busy = 1;
      enc_send(first_msg, 1);
      enc_busy = 0;
    end
    begin
      apb_if.psel = 1'b1;
      apb_if.penable = 1'b0;
      apb_if.pwrite = 1'b0;
      apb_if.paddr = APB_ADDR_W'(REG_IRQ_STATUS);
      apb_if.pwdata = 0;
      apb_if.pstrb = 4'h0;
      @(negedge clk);
      apb_if.penable = 1'b1;
      do @(posedge clk); while (!apb_if.pready && tb_cycle - reg_reset_base < 50);
      done_edge = tb_cycle - reg_reset_base;
      value = int'(apb_if.prdata);
      error = apb_if.pslverr;
      @(negedge clk);
      apb.idle();
      if (done_edge != RESET_APB_DONE_EDGE || error || value != 0)
        sb.fail($sformatf(
                "%s: IRQ_STATUS read in the first cycle done at edge %0d pslverr %0d data 0x%08h",
                where,
                done_edge,
                error,
                value
                ));
    end
    begin
      for (int k = 1; k <= REG_RESET_READY_EDGE; k++) begin
        @(posedge clk);
        if (in_if.tready === 1'b1 || s_enc_tready === 1'b1 || out_if.tvalid === 1'b1 ||
            m_enc_tvalid === 1'b1 || irq === 1'b1)
          sb.fail($sformatf(
                  "%s: edge %0d: s_dec_tready %b s_enc_tready %b m_dec_tvalid %b m_enc_tvalid %b irq %b",
                  where,
                  k,
                  in_if.tready,
                  s_enc_tready,
                  out_if.tvalid,
                  m_enc_tvalid,
                  irq
                  ));
      end
    end
  join
  if (first.t_first_in - reg_reset_base <= REG_RESET_READY_EDGE)
    sb.fail($sformatf("%s: first word taken at edge %0d", where, first.t_first_in - reg_reset_base
            ));
  if (first_msg.t_first_in - reg_reset_base <= REG_RESET_READY_EDGE ||
      first_msg.t_first_in - reg_reset_base > REG_RESET_READY_EDGE + REG_GENERATOR_BUILD_MAX)
    sb.fail($sformatf(
            "%s: first message taken at edge %0d", where, first_msg.t_first_in - reg_reset_base));
  $display("[%0d] %s: first word taken at edge %0d, first message at edge %0d", tb_cycle, where,
           first.t_first_in - reg_reset_base, first_msg.t_first_in - reg_reset_base);
  wait_idle(16);
  enc_drain(where);

  // Nothing left from before the reset: outputs, records, interrupts and registers
  mix_expect_quiet(where, 1500);
  reg_check_time_origin(where);
  reg_check_all($sformatf("%s, after reset", where));
  apb.write(REG_IRQ_ENABLE, 'hFF);
  reg_irq_enable = 'hFF;
  check_irq_level($sformatf("%s, every source enabled", where));
  apb.write(REG_IRQ_ENABLE, 0);
  reg_irq_enable = 0;

  mix_full_rate(where);
endtask

task automatic test_mixed_reset();
  int t_front;
  max_cycles = 400000;
  enc_begin("mixed_reset", 400000);
  reg_model_reset();

  // In the interpolators, in selection or re-encoding, and in correction or commit
  t_front = soft_t_prep(458, 410, 10);
  mix_reset_round(0, t_front + 1500, READY_ALWAYS, 0, 0);
  mix_reset_round(1, rng.range(100, t_front - 200), READY_STALLS, 300, 100);
  mix_reset_round(2, t_front + brc_model_interp_latency(458, 410, 10, 0, P) + 300, READY_RANDOM, 85,
                  0);
endtask

// ------------------------------------------------------------------------
// Combining with short codes and short words

// Two reads of one block whose errors sit at different positions, at magnitudes that the
// other read outweighs. With shared set, both reads carry one common error, which the sum
// keeps. Each read fails alone, and the sum decodes to the block.
function automatic bit mix_split_pair(int stream, int reread_stream, int profile, bit shared,
                                      output brc_word first, output brc_word second);
  int positions[$];
  int parity;
  int per_read;
  int total;
  int pos;
  int pattern;
  int common;
  int wrong[2][512];
  brc_word reads[2];

  for (int attempt = 0; attempt < 50; attempt++) begin
    first = stim.new_word(stream, profile);
    second = comb_block_read(first, reread_stream, profile);
    reads[0] = first;
    reads[1] = second;
    parity = first.n - first.k;
    per_read = parity / 2 + 1;
    total = 2 * per_read - int'(shared);
    if (total > first.n) return 0;
    stim.pick_positions(first.n, total, positions);
    foreach (wrong[r, i]) wrong[r][i] = 0;
    common = shared ? positions[0] : -1;
    for (int j = 0; j < total; j++) begin
      pos = positions[j];
      if (pos == common) begin
        wrong[0][pos] = 1;
        wrong[1][pos] = 1;
      end else begin
        wrong[(j < per_read) ? 0 : 1][pos] = 1;
      end
    end
    pattern = rng.range(1, 1023);
    for (int r = 0; r < 2; r++) begin
      for (int j = 0; j < total; j++) begin
        pos = positions[j];
        for (int b = 0; b < 10; b++) begin
          if (wrong[r][pos])
            reads[r].llr[10*pos+b] = stim.llr_for(
                ((reads[r].cw[pos] ^ ((pos == common) ? pattern : ((pattern + j) % 1023 + 1))) >> b) & 1,
                rng.range(3, 6));
          else reads[r].llr[10*pos+b] = stim.llr_for((reads[r].cw[pos] >> b) & 1, rng.range(12, 15));
        end
      end
      reads[r].inj_errors = per_read;
      reads[r].inj_erasures = 0;
      stim.predict(reads[r]);
    end
    if (!mix_fails_alone(first) || !mix_fails_alone(second)) continue;
    if (comb_sum_decodes(comb_sum_probe(first, second), 0)) return 1;
  end
  return 0;
endfunction

// Retain a failure and combine a re-read that ends early. The missing symbols take the
// retained LLRs and stay erased, so the word leaves with reason length and the hard decisions
// of the retained word where the re-read sent nothing.
task automatic mix_short_reread(int stream, int profile, int beats);
  brc_word held;
  brc_word reread;
  int slot;
  int missing;
  int hard[512];
  int rel[512];
  int weak_bit[512];
  int erased[512];

  held = failing_word(stream, profile);
  comb_send_modeled(held, slot);
  if (slot < 0) begin
    sb.fail($sformatf("mixed_combine_short: %s not retained", held.describe()));
    return;
  end
  reread = comb_reread_of(held, stream + 8, 1);
  reread.shape = SHAPE_EARLY_LAST;
  reread.shape_beats = beats;
  missing = reread.n - 4 * beats;
  reread.wire_llr = reread.llr;
  for (int i = 0; i < missing; i++) for (int b = 0; b < 10; b++) reread.wire_llr[10*i+b] = 0;
  reread.wire_own = 1;
  comb_fw_arm(slot, reread.stream, reread.tag);
  if (comb_meet_armed(reread) != slot || !reread.combined)
    sb.fail("mixed_combine_short: the model did not combine the short re-read");

  // Missing symbols show the hard decisions of the retained LLRs
  brc_model_metrics(reread.n, reread.prof.thresh, reread.llr, hard, rel, weak_bit, erased);
  for (int i = 0; i < missing; i++) reread.model_word[i] = hard[i];
  reread.set_expected(reread.model_word, 0);
  $display("[%0d] mixed_combine_short: (%0d,%0d) re-read ends after %0d of %0d symbols, slot %0d",
           tb_cycle, reread.n, reread.k, 4 * beats, reread.n, slot);
  send_all('{reread});
  wait_idle();
  comb_settle_word(reread, COMB_NOT_RETAINED);
  comb_check_slots("mixed_combine_short, after the short re-read");
  if (reread.exp_reason != REASON_LENGTH)
    sb.fail("mixed_combine_short: the short re-read is not of reason length");
endtask

// Retain a failure and combine a re-read that runs past n without tlast
task automatic mix_long_reread(int stream, int profile, int extra_beats);
  brc_word held;
  brc_word reread;
  int slot;

  held = failing_word(stream, profile);
  comb_send_modeled(held, slot);
  if (slot < 0) begin
    sb.fail($sformatf("mixed_combine_short: %s not retained", held.describe()));
    return;
  end
  reread = comb_reread_of(held, stream + 8, 1);
  reread.shape = SHAPE_MISSING_LAST;
  reread.shape_beats = extra_beats;
  stim.predict(reread);
  comb_fw_arm(slot, reread.stream, reread.tag);
  comb_send_checked(reread, "mixed_combine_short, after the long re-read");
  if (!reread.combined || reread.exp_reason != REASON_LENGTH)
    sb.fail("mixed_combine_short: the long re-read was not combined with reason length");
endtask

// An armed slot and a re-read of another n: no combine, the slot back to BUSY, counter and
// interrupt
task automatic mix_mismatch(brc_word held, brc_word reread, string where);
  int slot;
  comb_send_modeled(held, slot);
  if (slot < 0) begin
    sb.fail($sformatf("%s: %s not retained", where, held.describe()));
    return;
  end
  comb_fw_arm(slot, reread.stream, reread.tag);
  $display("[%0d] %s: slot %0d holds n = %0d and is armed for a word of n = %0d", tb_cycle, where,
           slot, held.n, reread.n);
  comb_send_checked(reread, where);
  if (reread.combined) sb.fail($sformatf("%s: the model combined words of different n", where));
  comb_expect_counter(CNT_COMBINE_MISMATCH, "COMBINE_MISMATCH");
  comb_expect_combine_irq(1, 1'b1, where);
  apb.write(REG_IRQ_STATUS, 1 << IRQ_COMBINE);
  comb_expect_combine_irq(0, 1'b0, {where, ", cleared"});
  comb_fw_free(slot);
endtask

task automatic test_mixed_combine_short();
  brc_word first;
  brc_word second;
  brc_word held;
  brc_word reread;
  int slot;
  int codes[2][3] = '{'{1, 4, 2}, '{2, 30, 22}};

  max_cycles = 400000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 0);
  comb_profile(1, 4, 2, 0, 1, 2, 2);
  comb_profile(2, 30, 22, 0, 1, 2, 8);
  comb_profile(3, 30, 24, 0, 1, 2, 6);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_COMBINE);

  // Two reads that each fail alone and decode once combined, on the shortest code and on a
  // code with front fill; the second round of each leaves one error in the sum
  foreach (codes[c]) begin
    for (int round = 0; round < 2; round++) begin
      if (!mix_split_pair(1 + round, 9 + round, codes[c][0], round == 1, first, second)) begin
        sb.fail($sformatf("testbench: no pair of failing reads found for (%0d,%0d)", codes[c][1],
                          codes[c][2]));
        continue;
      end
      $display("[%0d] mixed_combine_short: (%0d,%0d) reads with %0d errors each, %0d shared",
               tb_cycle, first.n, first.k, first.inj_errors, round);
      comb_reads(first, second, $sformatf("mixed_combine_short (%0d,%0d)", first.n, first.k));
      if (!second.combined || !second.within_capability ||
          second.exp_outcome != ((round == 1) ? OUTCOME_CORRECTED : OUTCOME_CLEAN))
        sb.fail($sformatf("mixed_combine_short: the (%0d,%0d) sum does not decode as planned",
                          first.n, first.k));
    end
  end

  // Re-reads that end early or run long
  mix_short_reread(3, 2, 3);
  mix_short_reread(4, 2, 7);
  mix_short_reread(5, 0, 40);
  mix_long_reread(6, 1, 2);
  mix_long_reread(7, 2, 1);

  // Length mismatch both ways between the shortest code and (458, 410)
  mix_mismatch(failing_word(12, 0), make_word(13, 1, 0, 0), "mixed_combine_short, short re-read");
  mix_mismatch(failing_word(14, 1), make_word(15, 0, 3, 0), "mixed_combine_short, long re-read");

  // Same n with another k combines
  held = failing_word(16, 2);
  comb_send_modeled(held, slot);
  reread = make_word(17, 3, 1, 0);
  comb_fw_arm(slot, reread.stream, reread.tag);
  comb_send_checked(reread, "mixed_combine_short, same n, other k");
  if (!reread.combined) sb.fail("mixed_combine_short: a word of the same n did not combine");

  comb_free_all_slots();
  comb_check_slots("mixed_combine_short, freed");
  comb_expect_counter(CNT_COMBINED, "COMBINED");
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  $display("mixed_combine_short: %0d words combined, %0d mismatches", sb.tally[CNT_COMBINED],
           sb.tally[CNT_COMBINE_MISMATCH]);
endtask

// ------------------------------------------------------------------------
// Reset with combine slots in use

task automatic mix_expect_slot(int slot, int state, brc_word w, string where);
  comb_slot_view_t view;
  comb_read_slot(slot, view);
  if (view.state != state || view.stream != w.stream || view.tag != w.tag ||
      view.profile != w.profile)
    sb.fail($sformatf(
            "%s: slot %0d reads %s, expected %s with %s",
            where,
            slot,
            comb_slot_text(
                view
            ),
            comb_state_name(
                state
            ),
            w.describe()
            ));
endtask

// Slot 0 BUSY, slot 1 ARMED and slot 2 PENDING at the reset. Kind 0 holds slot 2 with a soft
// job, kind 1 with a combine whose re-read is still open, kind 2 between the verdict and the
// last pass-2 row of a failure.
task automatic mix_slot_reset_case(int kind);
  brc_word busy;
  brc_word armed;
  brc_word named;
  brc_word pending;
  brc_word reread;
  brc_word held[SLOT_COUNT];
  brc_word others[$];
  comb_slot_view_t view;
  longint start;
  string where;
  int slot;
  int value;

  where = $sformatf("mixed_slot_reset kind %0d", kind);
  comb_slots_clear();
  comb_profile(0, 458, 410, SOFT_EN, 1);
  comb_profile(1, 458, 410, 0, 1);
  busy = failing_word(1, 1);
  comb_send_checked(busy, {where, ", BUSY"});
  armed = failing_word(2, 1);
  comb_send_checked(armed, {where, ", second failure"});
  named = comb_reread_of(armed, 9, 4);
  comb_fw_arm(1, named.stream, named.tag);
  comb_check_slots({where, ", BUSY and ARMED"});

  // Slot 2 into PENDING, with more words behind the failure
  for (int i = 0; i < 3; i++) others.push_back(passing_word(20 + i, 1));
  case (kind)
    0: begin
      pending = soft_word_at(3, 0, 1023);
      pending.soft_need = SOFT_ANY;
      others.push_front(pending);
      fork
        send_all(others);
      join_none
      start = tb_cycle;
      while (pending.t_last_in < 0 && tb_cycle - start < 2000) @(posedge clk);
      wait_cycles(1500);
      mix_expect_slot(2, SLOT_STATE_PENDING, pending, {where, ", soft job"});
    end
    1: begin
      pending = failing_word(3, 1);
      comb_send_modeled(pending, slot);
      reread = comb_reread_of(pending, 10, 2);
      comb_fw_arm(2, reread.stream, reread.tag);
      fork
        mix_dec_send(reread, tb_cycle + 600);
      join_none
      start = tb_cycle;
      while (reread.t_first_in < 0 && tb_cycle - start < 2000) @(posedge clk);
      wait_cycles(40);
      comb_read_slot(2, view);
      if (view.state != SLOT_STATE_PENDING)
        sb.fail($sformatf("%s: slot 2 reads %s during the combine", where, comb_slot_text(view)));
    end
    default: begin
      pending = failing_word(3, 1);
      others.push_front(pending);
      fork
        send_all(others);
      join_none
      start = tb_cycle;
      while (pending.t_last_in < 0 && tb_cycle - start < 2000) @(posedge clk);
      do comb_read_slot(2, view);
      while (view.state != SLOT_STATE_PENDING && tb_cycle - pending.t_last_in < 600);
      if (view.state != SLOT_STATE_PENDING)
        sb.fail($sformatf("%s: slot 2 never read PENDING after a failure", where));
    end
  endcase
  $display("[%0d] %s: reset with slot 2 PENDING and %0d words in flight", tb_cycle, where,
           sb.outstanding());

  // Reset with a read of slot 2 in the first cycle
  reset_with_access(0, slot_reg_addr(2, SLOT_REG_STATE), 0, value);
  comb_slots_clear();
  if (value != 0)
    sb.fail($sformatf("%s: SLOT_STATE 2 reads 0x%08h in the first cycle after reset", where, value
            ));
  comb_check_slots({where, ", after reset"});
  check_reset_profiles();

  // The old armed name does not combine, and every slot takes, arms and combines again
  comb_profile(0, 458, 410, SOFT_EN, 1);
  comb_profile(1, 458, 410, 0, 1);
  comb_send_checked(named, {where, ", old armed name"});
  if (named.combined) sb.fail($sformatf("%s: a word combined with a slot cleared by reset", where));
  for (int s = 0; s < SLOT_COUNT; s++) begin
    held[s] = failing_word(11 + s, 1);
    comb_send_modeled(held[s], slot);
    if (slot != s) sb.fail($sformatf("%s: failure %0d retained in slot %0d", where, s, slot));
  end
  comb_check_slots({where, ", four slots taken after reset"});
  for (int s = 0; s < SLOT_COUNT; s++) begin
    reread = comb_reread_of(held[s], 24 + s, 3);
    comb_fw_arm(s, reread.stream, reread.tag);
    comb_send_checked(reread, $sformatf("%s, re-read of slot %0d", where, s));
    if (!reread.combined) sb.fail($sformatf("%s: slot %0d did not combine after reset", where, s));
  end
  comb_free_all_slots();
  comb_check_slots({where, ", freed"});
endtask

task automatic test_mixed_slot_reset();
  max_cycles = 600000;
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  if (!COMBINE_EN) begin
    sb.fail("mixed_slot_reset: the build has no combine slots");
    return;
  end
  if (SOFT_EN) mix_slot_reset_case(0);
  else $display("[%0d] mixed_slot_reset: no soft path in this build, no soft job holds a slot",
                tb_cycle);
  mix_slot_reset_case(1);
  mix_slot_reset_case(2);
  comb_expect_counter(CNT_COMBINED, "COMBINED");
endtask

// ------------------------------------------------------------------------
// Long random traffic on every port

brc_word mix_sent[int];
brc_word mix_rereads[$];
bit mix_recorded[int];
bit mix_slot_reserved[SLOT_COUNT];
brc_word mix_slot_reread[SLOT_COUNT];
bit mix_dec_done = 1'b0;
bit mix_fw_done = 1'b0;
bit mix_enc_done = 1'b0;
int mix_records_read = 0;
int mix_counter_seen[COUNTERS];

function automatic int mix_key(int stream, int tag);
  return (stream << 16) | (tag & 'hFFFF);
endfunction

// One word of random kind, profile and stream
function automatic brc_word mix_random_word();
  brc_word w;
  int profile;
  int stream;
  int pick;
  int limit;
  pick = rng.range(0, 99);
  profile = (pick < 40) ? 0 : ((pick < 65) ? 1 : ((pick < 80) ? 2 : 3));
  stream = rng.range(0, 31);
  pick = rng.range(0, 99);
  if (pick < 55) begin
    w = random_word(stream, profile);
  end else if (pick < 70) begin
    w = stim.new_word(stream, profile);
    stim.channel(w, rng.chance(50) ? MODEL_CHANNEL_AWGN : MODEL_CHANNEL_BURST, rng.range(450, 650),
                 rng.range(100, 400));
    stim.predict(w);
  end else if (pick < 76 && SOFT_EN && stim.prof[profile].soft_en) begin
    limit = 1 << brc_model_eta_job(stim.prof[profile].n, stim.prof[profile].k, stim.prof[profile].eta,
                                  0);
    w = soft_word_at(stream, profile, rng.range(1, limit - 1));
  end else if (pick < 80) begin
    if (rng.chance(50)) w = early_last_word(stream, profile, rng.range(1, ceil4(stim.prof[profile].n) - 1));
    else w = missing_last_word(stream, profile, rng.range(1, 3));
  end else begin
    w = passing_word(stream, profile);
  end
  w.soft_need = SOFT_ANY;
  return w;
endfunction

function automatic brc_word mix_next_reread();
  brc_word w;
  w = mix_rereads.pop_front();
  if (comb_meet_armed(w) < 0)
    sb.fail($sformatf("testbench: re-read %s meets no armed slot", w.describe()));
  return w;
endfunction

// Decoder source: random words, and re-reads as firmware arms their slots. Re-reads armed
// while the last words go out are sent once firmware has stopped.
task automatic mix_random_decoder(int count);
  brc_word w;
  for (int i = 0; i < count; i++) begin
    if (mix_rereads.size() > 0 && rng.chance(60)) w = mix_next_reread();
    else w = mix_random_word();
    mix_sent[mix_key(w.stream, w.tag)] = w;
    det.send(w);
    if (i % 100 == 99)
      $display("[%0d] mixed_random: %0d words sent, %0d checked, %0d re-reads waiting", tb_cycle,
               i + 1, sb.compared, mix_rereads.size());
  end
  mix_dec_done = 1'b1;
  wait (mix_fw_done);
  while (mix_rereads.size() > 0) begin
    w = mix_next_reread();
    mix_sent[mix_key(w.stream, w.tag)] = w;
    det.send(w);
  end
endtask

// Encoder source: batches of random messages over every profile
task automatic mix_random_encoder(int count);
  brc_enc_msg msgs[$];
  int profile;
  int kind;
  int beats;
  for (int sent = 0; sent < count; sent += msgs.size()) begin
    msgs.delete();
    for (int i = 0; i < 16; i++) begin
      profile = enc_rng.range(0, PROFILES - 1);
      beats = ceil4(stim.prof[profile].k);
      kind = enc_rng.range(0, 19);
      if (kind == 0 && beats > 1)
        msgs.push_back(enc_message(profile, MSG_SHORT, enc_rng.range(1, beats - 1)));
      else if (kind == 1) msgs.push_back(enc_message(profile, MSG_LONG, enc_rng.range(1, 4)));
      else msgs.push_back(enc_message(profile));
    end
    enc_send_all(msgs);
    wait_cycles(enc_rng.range(0, 300));
  end
  mix_enc_done = 1'b1;
endtask

// Output ready in phases: random, always, long stalls
task automatic mix_output_phases();
  int phase;
  while (!mix_dec_done || !mix_enc_done) begin
    phase = rng.range(0, 3);
    case (phase)
      0: out.set_mode(READY_RANDOM, 85);
      1: out.set_mode(READY_ALWAYS);
      2: out.set_mode(READY_STALLS, 300, 150);
      default: out.set_mode(READY_RANDOM, 50);
    endcase
    enc_ready_percent = (phase == 1) ? 100 : rng.range(50, 95);
    wait_cycles(rng.range(1000, 4000));
  end
  out.set_mode(READY_ALWAYS);
  enc_ready_percent = 100;
  enc_burst_percent = 0;
endtask

// Record popped by firmware: its word must have left and make a record, once
function automatic void mix_check_record(brc_record_t record);
  brc_word w;
  int key;
  key = mix_key(int'(record.stream), int'(record.tag));
  if (!mix_sent.exists(key)) begin
    sb.fail($sformatf("mixed_random: record for stream %0d tag 0x%04h matches no word",
                      record.stream, record.tag));
    return;
  end
  w = mix_sent[key];
  if (w.t_last_out < 0 || !makes_record(w)) begin
    sb.fail($sformatf("mixed_random: %s has a record but %s", w.describe(),
                      (w.t_last_out < 0) ? "has not left" : "needs none"));
    return;
  end
  if (mix_recorded.exists(w.id)) sb.fail($sformatf("mixed_random: %s recorded twice", w.describe()));
  mix_recorded[w.id] = 1;
  if (record.outcome != w.exp_outcome || record.reason != w.exp_reason ||
      record.path != {w.combined, w.exp_soft} || int'(record.err_count) != w.exp_err_count ||
      int'(record.tv_index) != w.exp_tv ||
      (w.exp_reason != REASON_PROFILE && int'(record.erasures) != w.exp_rho))
    sb.fail($sformatf(
            "mixed_random: %s: record outcome %0d reason %0d path %b err %0d tv %0d erasures %0d, expected %0d %0d %b %0d %0d %0d",
            w.describe(),
            record.outcome,
            record.reason,
            record.path,
            record.err_count,
            record.tv_index,
            record.erasures,
            w.exp_outcome,
            w.exp_reason,
            {
              w.combined, w.exp_soft
            },
            w.exp_err_count,
            w.exp_tv,
            w.exp_rho
            ));
  if (record.retained && !comb_retains(w))
    sb.fail($sformatf("mixed_random: %s: record retained in slot %0d, the word is not retained",
                      w.describe(), record.retain_slot));
  if (int'(record.latency) < w.latency + 1)
    sb.fail($sformatf("mixed_random: %s: record latency %0d below output latency %0d plus one",
                      w.describe(), record.latency, w.latency));
  check_record_margin(record, w);
  check_record_engine(record, w);
  mix_records_read++;
endfunction

task automatic mix_pop_records(int most);
  int status;
  brc_record_t record;
  apb.read(REG_REC_STATUS, status);
  if ((status & 'hFF) > REC_DEPTH)
    sb.fail($sformatf("mixed_random: REC_STATUS 0x%08h holds more than %0d", status, REC_DEPTH));
  for (int r = 0; r < (status & 'hFF) && r < most; r++) begin
    read_record(record);
    apb.write(REG_REC_POP, 1);
    mix_check_record(record);
  end
endtask

// Firmware on a busy slot: arm it for a re-read of its block, for a word of another n, or free it
task automatic mix_slot_service(int slot);
  comb_slot_view_t view;
  brc_word held;
  brc_word reread;
  int action;
  int other;
  if (mix_slot_reserved[slot]) begin
    if (mix_slot_reread[slot].t_last_out < 0) return;
    mix_slot_reserved[slot] = 0;
  end
  comb_read_slot(slot, view);
  if (view.state == SLOT_STATE_ARMED) begin
    sb.fail($sformatf("mixed_random: slot %0d reads %s with no arm pending", slot, comb_slot_text(
            view)));
    return;
  end
  if (view.state != SLOT_STATE_BUSY) return;
  if (!mix_sent.exists(mix_key(view.stream, view.tag))) begin
    sb.fail($sformatf("mixed_random: slot %0d holds an unknown word: %s", slot, comb_slot_text(view)
            ));
    return;
  end
  held = mix_sent[mix_key(view.stream, view.tag)];
  if (held.profile != view.profile || !comb_retains(held))
    sb.fail($sformatf("mixed_random: slot %0d reads %s for %s", slot, comb_slot_text(view),
                      held.describe()));
  action = rng.range(0, 99);
  if (action < 30) begin
    comb_slot_word[slot] = held;
    comb_fw_free(slot);
    return;
  end
  if (mix_dec_done) return;
  if (action < 30 + MIX_REREAD_MISMATCH_PERCENT) begin
    other = (held.profile + rng.range(1, PROFILES - 1)) % PROFILES;
    if (stim.prof[other].n == held.n) return;
    reread = passing_word(rng.range(0, 31), other);
  end else begin
    reread = comb_reread_of(held, rng.range(0, 31), rng.range(0, held.n - held.k));
  end
  reread.soft_need = SOFT_ANY;
  comb_slot_word[slot] = held;
  comb_fw_arm(slot, reread.stream, reread.tag);
  mix_slot_reserved[slot] = 1;
  mix_slot_reread[slot] = reread;
  mix_rereads.push_back(reread);
endtask

// Firmware: records, counters, status, interrupts and slots at random times
task automatic mix_firmware();
  int value;
  int index;
  int action;
  foreach (mix_counter_seen[i]) mix_counter_seen[i] = 0;
  while (!mix_dec_done || !mix_enc_done) begin
    wait_cycles(rng.range(20, 300));
    action = rng.range(0, 99);
    if (action < 35) begin
      mix_pop_records(rng.range(1, REC_DEPTH));
    end else if (action < 55) begin
      index = rng.range(0, COUNTERS - 1);
      apb.read(REG_COUNTER + 4 * index, value);
      if (value < mix_counter_seen[index])
        sb.fail($sformatf("mixed_random: counter %0d went from %0d to %0d", index,
                          mix_counter_seen[index], value));
      mix_counter_seen[index] = value;
    end else if (action < 65) begin
      // Engines may hold jobs at any time
      apb.read(REG_STATUS, value);
      if ((value & ~status_busy_mask()) != 0)
        sb.fail($sformatf("mixed_random: STATUS reads 0x%08h", value));
      apb.read(REG_IRQ_STATUS, value);
      if (value[IRQ_APPLIED] || value[IRQ_INTEGRITY])
        sb.fail($sformatf("mixed_random: IRQ_STATUS reads 0x%02h", value));
      apb.write(REG_IRQ_STATUS, value);
    end else if (COMBINE_EN) begin
      mix_slot_service(rng.range(0, SLOT_COUNT - 1));
    end
  end
  mix_fw_done = 1'b1;
endtask

task automatic test_mixed_random();
  brc_tb_profile_t prof;
  int words_total;
  int messages_total;
  int expected_records;
  int status;
  comb_slot_view_t view;

  words_total = 700;
  void'($value$plusargs("words=%d", words_total));
  messages_total = words_total * 220 / 700;
  max_cycles = 1500000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 1);
  comb_profile(1, 204, 188, 0, 1, 3);
  comb_profile(2, 60, 44, 1, 1, 2, 4);
  prof = stim.prof[1];
  prof.n = 255;
  prof.k = 223;
  prof.eta = 10;
  prof.retain = 0;
  prof.out_parity = 1;
  program_profile(3, prof);
  enc_begin("mixed_random", max_cycles);
  max_cycles = 1500000;
  foreach (mix_slot_reserved[s]) mix_slot_reserved[s] = 0;
  sb.check_deadline = 0;
  apb.write(REG_IRQ_STATUS, 32'hFF);
  det.gap_percent = 3;
  enc_gap_percent = 5;
  enc_burst_percent = 1;
  $display("[%0d] mixed_random: %0d decoder words and %0d encoder messages, seed %0d", tb_cycle,
           words_total, messages_total, seed);
  fork
    mix_random_decoder(words_total);
    mix_random_encoder(messages_total);
    mix_output_phases();
    mix_firmware();
  join
  drain_quiet(100000);
  enc_drain("mixed_random", 40000);

  // Every record read once, or counted as dropped
  wait_cycles(64);
  mix_pop_records(REC_DEPTH);
  apb.read(REG_REC_STATUS, status);
  expected_records = 0;
  foreach (mix_sent[key]) if (makes_record(mix_sent[key])) expected_records++;
  $display("mixed_random: %0d words make a record, %0d read, %0d dropped, %0d held", expected_records,
           mix_records_read, (status >> 16) & 'hFFFF, status & 'hFF);
  if ((status & 'hFF) != 0 || mix_records_read + ((status >> 16) & 'hFFFF) != expected_records)
    sb.fail($sformatf("mixed_random: REC_STATUS 0x%08h with %0d records read of %0d", status,
                      mix_records_read, expected_records));

  // Slots end BUSY with a known failure, or FREE
  if (COMBINE_EN) begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      comb_read_slot(s, view);
      if (view.state == SLOT_STATE_PENDING || view.state == SLOT_STATE_ARMED ||
          (view.state == SLOT_STATE_BUSY && !mix_sent.exists(mix_key(view.stream, view.tag))))
        sb.fail($sformatf("mixed_random: slot %0d reads %s at the end", s, comb_slot_text(view)));
    end
    comb_free_all_slots();
  end
  $display("mixed_random: %0d words and %0d codewords checked, %0d combined, %0d mismatches, %s",
           sb.compared - enc_chk.checked, enc_chk.checked, sb.tally[CNT_COMBINED],
           sb.tally[CNT_COMBINE_MISMATCH], sb.soft_summary());
endtask

// ------------------------------------------------------------------------
// Scenario start

`BRC_TB_TEST("mixed_apply", test_mixed_apply())
`BRC_TB_TEST("mixed_reset", test_mixed_reset())
`BRC_TB_TEST("mixed_combine_short", test_mixed_combine_short())
`BRC_TB_TEST("mixed_slot_reset", test_mixed_slot_reset())
`BRC_TB_TEST("mixed_random", test_mixed_random())
