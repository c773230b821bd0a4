// Encoder scenarios

import brc_tb_enc_pkg::*;

brc_enc_checker enc_chk = null;
bit enc_abort = 1'b0;
bit enc_busy = 1'b0;
int enc_gap_percent = 0;
int enc_next_id = 0;
int enc_drive_count = 0;
longint enc_beats = 0;
longint enc_stall_cycles = 0;

// Runs of s_enc_tready low out of reset
int enc_low_run = 0;
int enc_low_max = 0;

// Port monitor
always @(posedge clk) begin
  if (enc_chk != null && rst_n) begin
    enc_chk.sample_input(s_enc_tvalid && s_enc_tready, s_enc_tlast, tb_cycle);
    enc_chk.sample_output(m_enc_tvalid, m_enc_tready, m_enc_tdata, m_enc_tuser, m_enc_tlast,
                          tb_cycle);
  end
  if (enc_chk != null && !rst_n) enc_chk.held = 0;
  if (rst_n && !s_enc_tready) begin
    enc_low_run++;
    if (enc_low_run > enc_low_max) enc_low_max = enc_low_run;
  end else begin
    enc_low_run = 0;
  end
end

// ------------------------------------------------------------------------
// Source on s_enc

function automatic void enc_idle();
  s_enc_tvalid = 1'b0;
  s_enc_tdata  = '0;
  s_enc_tuser  = '0;
  s_enc_tlast  = 1'b0;
endfunction

// Offer one beat from the next falling edge and wait until it is taken; taken_at stays
// negative when a reset aborts it
task automatic enc_put(logic [ENC_W-1:0] data, logic [PROF_W-1:0] user, bit last, bit now,
                       output longint taken_at, output int stalls);
  taken_at = -1;
  stalls   = 0;
  if (!now) @(negedge clk);
  if (enc_abort || !rst_n) begin
    enc_idle();
    return;
  end
  while (enc_gap_percent > 0 && enc_rng.chance(
      enc_gap_percent
  )) begin
    enc_idle();
    @(negedge clk);
    if (enc_abort || !rst_n) return;
  end
  s_enc_tvalid = 1'b1;
  s_enc_tdata  = data;
  s_enc_tuser  = user;
  s_enc_tlast  = last;
  enc_drive_count++;
  forever begin
    @(posedge clk);
    if (enc_abort || !rst_n) begin
      @(negedge clk);
      enc_idle();
      return;
    end
    if (s_enc_tready) break;
    stalls++;
    enc_stall_cycles++;
  end
  taken_at = tb_cycle;
  enc_beats++;
endtask

// Drop tvalid at the next falling edge unless another beat is driven there
task automatic enc_release_bus();
  int count;
  count = enc_drive_count;
  fork
    begin
      @(negedge clk);
      if (enc_drive_count == count) enc_idle();
    end
  join_none
endtask

// Send one message; the checker takes it at its first beat. With last_at set, the last beat
// is held back so that it can be taken at that edge.
task automatic enc_send(brc_enc_msg m, bit now = 0, longint last_at = -1);
  longint taken_at;
  int stalls;
  logic [PROF_W-1:0] user;
  for (int b = 0; b < m.data.size(); b++) begin
    if (last_at >= 0 && b > 0 && b == m.data.size() - 1) begin
      enc_release_bus();
      while (tb_cycle < last_at - 1) @(posedge clk);
    end
    user = (b == 0) ? PROF_W'(m.profile) : PROF_W'(enc_rng.next32());
    enc_put(m.data[b], user, m.last[b], now && b == 0, taken_at, stalls);
    if (taken_at < 0) return;
    m.in_stalls += stalls;
    if (b == 0) begin
      m.t_first_in = taken_at;
      enc_chk.accepted(m);
    end
    if (m.last[b]) m.t_last_in = taken_at;
  end
  enc_release_bus();
endtask

// Back to back, or with message i offered no earlier than interval * i cycles after the first
task automatic enc_send_all(brc_enc_msg msgs[$], int interval = 0);
  longint start;
  enc_busy = 1;
  start = -1;
  foreach (msgs[i]) begin
    if (enc_abort) break;
    if (interval > 0 && i > 0) while (tb_cycle < start + i * interval - 1) @(posedge clk);
    enc_send(msgs[i]);
    if (i == 0) start = msgs[0].t_first_in;
  end
  enc_busy = 0;
endtask

// Message for a profile as the testbench has applied it. A short message has the given number
// of beats, all four lanes used; a long one that many beats past the last message beat.
// Pattern 0 is random, 1 all zero, 2 all ones, 3 one nonzero symbol.
function automatic brc_enc_msg enc_message(int profile, brc_msg_kind_e kind = MSG_NORMAL,
                                           int beats = 0, int pattern = 0);
  brc_enc_msg m;
  int k;
  int total;
  int symbols;
  int single;
  int value;
  logic [ENC_W-1:0] data;
  k = stim.prof[profile].k;
  m = new(enc_next_id++, profile, kind);
  case (kind)
    MSG_SHORT: begin
      total   = beats;
      symbols = LANES * beats;
    end
    MSG_LONG: begin
      total   = ceil4(k) + beats;
      symbols = LANES * total;
    end
    default: begin
      total   = ceil4(k);
      symbols = k;
    end
  endcase
  single = enc_rng.range(0, symbols - 1);
  for (int b = 0; b < total; b++) begin
    data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (LANES * b + lane >= symbols) value = int'(enc_rng.next32() % 1024);
      else if (pattern == 1) value = 0;
      else if (pattern == 2) value = 1023;
      else if (pattern == 3) value = (LANES * b + lane == single) ? enc_rng.range(1, 1023) : 0;
      else value = int'(enc_rng.next32() % 1024);
      data[SYM_W*lane+:SYM_W] = SYM_W'(value);
    end
    m.data.push_back(data);
    m.last.push_back(b == total - 1);
  end
  return m;
endfunction

function automatic void enc_shuffle(ref brc_enc_msg msgs[$]);
  brc_enc_msg held;
  int j;
  for (int i = msgs.size() - 1; i > 0; i--) begin
    j = enc_rng.range(0, i);
    held = msgs[i];
    msgs[i] = msgs[j];
    msgs[j] = held;
  end
endfunction

// ------------------------------------------------------------------------
// Steps

task automatic enc_begin(string name, longint budget);
  enc_rng = new(longint'(seed) * 64'd7919 + 64'd17);
  enc_chk = new(sb);
  enc_chk.note_set(0, stim.prof);
  enc_ready_percent = 100;
  enc_burst_percent = 0;
  enc_gap_percent = 0;
  enc_traffic = 1'b1;
  max_cycles = tb_cycle + budget;
  $display("[%0d] %s: start, watchdog at cycle %0d", tb_cycle, name, max_cycles);
endtask

// Wait until every accepted message has left, then check what is left over
task automatic enc_drain(string name, int limit = 20000);
  longint start;
  start = tb_cycle;
  while (tb_cycle - start < limit) begin
    enc_chk.skip_dropped();
    if (enc_chk.pending.size() == 0 && !enc_busy) break;
    @(posedge clk);
  end
  wait_cycles(20);
  enc_chk.final_check();
  $display("[%0d] %s: drained, %0d codewords checked, %0d messages dropped", tb_cycle, name,
           enc_chk.checked, enc_chk.dropped);
endtask

task automatic enc_wait_ready(string where, int limit = 3000);
  int waited;
  waited = 0;
  while (!s_enc_tready && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!s_enc_tready)
    sb.fail($sformatf("%s: s_enc_tready still low after %0d cycles", where, limit));
endtask

// Code, soft and flag registers of every profile, one APPLY, then the generator build. A
// refused profile keeps its old fields with ENABLE cleared.
task automatic enc_program(brc_tb_profile_t want[PROFILES], string where, bit expect_build = 1'b1);
  brc_tb_profile_t next[PROFILES];
  bit refused;
  bit changed;
  int base;
  int value;
  refused = 0;
  changed = 0;
  for (int p = 0; p < PROFILES; p++) begin
    base = REG_SHADOW + REG_PROFILE_STRIDE * p;
    apb.write(base + PROF_CODE, code_reg(want[p]));
    apb.write(base + PROF_SOFT, soft_reg(want[p]));
    apb.write(base + PROF_FLAGS, flags_reg(want[p]));
    write_rel_shadow(p, want[p]);
    if (tb_profile_legal(want[p])) begin
      next[p] = active_of(want[p]);
    end else begin
      next[p] = stim.prof[p];
      next[p].enable = 0;
      refused = 1;
    end
    if (next[p].n != stim.prof[p].n || next[p].k != stim.prof[p].k ||
        next[p].enable != stim.prof[p].enable)
      changed = 1;
  end

  // Apply and time the build from the write
  enc_low_max = 0;
  apb.write(REG_CTRL, 1);
  enc_chk.apply_written(apb.last_access, next);
  wait_apply();
  stim.prof = next;
  enc_wait_ready(where, 3000);
  wait_cycles(2);
  if (enc_low_max > 1024)
    sb.fail($sformatf("%s: s_enc_tready low for %0d cycles after APPLY", where, enc_low_max));
  if (expect_build && changed && enc_low_max == 0)
    sb.fail($sformatf("%s: APPLY changed a code but s_enc_tready never dropped", where));

  // Active copies and STATUS
  for (int p = 0; p < PROFILES; p++) begin
    base = REG_ACTIVE + REG_PROFILE_STRIDE * p;
    apb.read(base + PROF_CODE, value);
    if ((value & 'h03FF_03FF) != code_reg(next[p]))
      sb.fail($sformatf(
              "%s: profile %0d ACT_CODE 0x%08h, expected 0x%08h", where, p, value, code_reg(next[p])
              ));
    apb.read(base + PROF_FLAGS, value);
    if ((value & 'hF) != flags_reg(next[p]))
      sb.fail($sformatf(
              "%s: profile %0d ACT_FLAGS 0x%01h, expected 0x%01h",
              where,
              p,
              value & 'hF,
              flags_reg(
                  next[p]
              )
              ));
  end
  apb.read(REG_STATUS, value);
  if (value[1] != refused)
    sb.fail($sformatf("%s: STATUS refused bit %0d, expected %0d", where, value[1], refused));
  $display(
      "[%0d] %s: applied (%0d,%0d) en %0d, (%0d,%0d) en %0d, (%0d,%0d) en %0d, (%0d,%0d) en %0d; tready low %0d cycles",
      tb_cycle, where, next[0].n, next[0].k, next[0].enable, next[1].n, next[1].k, next[1].enable,
      next[2].n, next[2].k, next[2].enable, next[3].n, next[3].k, next[3].enable, enc_low_max);
endtask

// Profile of a code with eta and soft decoding that the limits allow
function automatic brc_tb_profile_t enc_code(brc_tb_profile_t base, int n, int k, bit enable = 1);
  brc_tb_profile_t prof;
  prof = base;
  prof.n = n;
  prof.k = k;
  prof.eta = (n - k < 1) ? 1 : ((n - k > 10) ? 10 : n - k);
  prof.enable = enable;
  prof.soft_en = 0;
  prof.retain = 0;
  prof.out_parity = 0;
  return prof;
endfunction

// ------------------------------------------------------------------------
// Scenarios

// Every parity from 2 to 48 at short, long and random lengths, every n mod 4 and k mod 4,
// codes of n from 4 to 13, and two refused codes with k = 1
task automatic test_enc_profiles();
  int shapes[$][2];
  brc_tb_profile_t want[PROFILES];
  brc_enc_msg msgs[$];
  int n;
  int residue;
  int rounds;
  int parity_hit[49];
  int mod_hit[4][4];
  int missing;
  int expect_dropped;

  enc_begin("enc_profiles", 100000);
  expect_dropped = 0;
  for (int p = 2; p <= 48; p++) begin
    shapes.push_back('{2 * p, p});
    n = 512 - (p % 4);
    shapes.push_back('{n, n - p});
    residue = (p / 4) % 4;
    n = enc_rng.range(2 * p + 4, 504);
    n = n - (n % 4) + residue;
    shapes.push_back('{n, n - p});
  end
  for (int length = 4; length <= 13; length++)
    for (int p = 2; 2 * p <= length; p++) shapes.push_back('{length, length - p});
  shapes.push_back('{3, 1});
  shapes.push_back('{49, 1});
  rounds = (shapes.size() + PROFILES - 1) / PROFILES;
  $display("[%0d] enc_profiles: %0d codes in %0d rounds of four profiles", tb_cycle, shapes.size(),
           rounds);

  for (int r = 0; r < rounds; r++) begin
    want = stim.prof;
    for (int p = 0; p < PROFILES; p++) begin
      if (PROFILES * r + p < shapes.size())
        want[p] = enc_code(stim.prof[p], shapes[PROFILES*r+p][0], shapes[PROFILES*r+p][1]);
    end
    enc_program(want, $sformatf("enc_profiles round %0d", r));

    // Two messages a profile, one of them with a fixed pattern, mixed back to back
    msgs.delete();
    for (int p = 0; p < PROFILES; p++) begin
      msgs.push_back(enc_message(p));
      msgs.push_back(enc_message(p, MSG_NORMAL, 0, (r + p) % 4));
      if (!stim.prof[p].enable) expect_dropped += 2;
    end
    enc_shuffle(msgs);
    enc_send_all(msgs);
  end
  enc_drain("enc_profiles");

  // Code shapes that were checked
  foreach (parity_hit[i]) parity_hit[i] = 0;
  foreach (mod_hit[i, j]) mod_hit[i][j] = 0;
  foreach (enc_chk.done[i]) begin
    parity_hit[enc_chk.done[i].n-enc_chk.done[i].k]++;
    mod_hit[enc_chk.done[i].n%4][enc_chk.done[i].k%4]++;
  end
  missing = 0;
  for (int p = 2; p <= 48; p++) if (parity_hit[p] == 0) missing++;
  if (missing > 0) sb.fail($sformatf("enc_profiles: %0d parities never checked", missing));
  foreach (mod_hit[i, j]) begin
    if (mod_hit[i][j] == 0)
      sb.fail($sformatf("enc_profiles: no codeword with n mod 4 = %0d and k mod 4 = %0d", i, j));
  end
  if (enc_chk.dropped != expect_dropped || expect_dropped == 0)
    sb.fail($sformatf(
            "enc_profiles: %0d messages of refused codes dropped, expected %0d",
            enc_chk.dropped,
            expect_dropped
            ));
  $display("enc_profiles: %0d codewords over parities 2..48, n mod 4 x k mod 4 all hit: %0d",
           enc_chk.checked, missing == 0);
endtask

// Throughput with m_enc_tready high: back to back, then paced at one message every
// ceil(n/4) cycles, which must see no input stall once running
task automatic enc_b2b_run(int profile, int count);
  brc_enc_msg msgs[$];
  int n;
  int k;
  int rows;
  int accept_min;
  int accept_max;
  int out_min;
  int out_max;
  int stalls;
  int interval;
  string name;

  n = stim.prof[profile].n;
  k = stim.prof[profile].k;
  rows = ceil4(n);
  name = $sformatf("enc_b2b (%0d,%0d)", n, k);
  for (int mode = 0; mode < 2; mode++) begin
    msgs.delete();
    for (int i = 0; i < count; i++) msgs.push_back(enc_message(profile));
    enc_wait_ready(name);
    enc_send_all(msgs, (mode == 0) ? 0 : rows);
    enc_drain(name);

    // Steady state from the third message
    accept_min = 1 << 30;
    accept_max = 0;
    out_min = 1 << 30;
    out_max = 0;
    stalls = 0;
    for (int i = 2; i < msgs.size(); i++) begin
      interval = int'(msgs[i].t_first_in - msgs[i-1].t_first_in);
      if (interval < accept_min) accept_min = interval;
      if (interval > accept_max) accept_max = interval;
      interval = int'(msgs[i].t_last_out - msgs[i-1].t_last_out);
      if (interval < out_min) out_min = interval;
      if (interval > out_max) out_max = interval;
      stalls += msgs[i].in_stalls;
    end
    $display(
        "%s %s: accept interval %0d..%0d, codeword interval %0d..%0d cycles (ceil(n/4) = %0d), input stalls %0d, first in to last out %0d",
        name, (mode == 0) ? "back to back" : "paced", accept_min, accept_max, out_min, out_max,
        rows, stalls, msgs[0].t_last_out - msgs[0].t_first_in);
    if (out_min != rows || out_max != rows)
      sb.fail($sformatf("%s: codeword interval %0d..%0d, expected %0d", name, out_min, out_max, rows
              ));
    if (accept_min != rows || accept_max != rows)
      sb.fail(
          $sformatf(
          "%s: message accept interval %0d..%0d, expected %0d", name, accept_min, accept_max, rows
          ));
    if (mode == 1 && stalls != 0)
      sb.fail($sformatf(
              "%s: s_enc_tready low for %0d cycles with messages offered every %0d cycles",
              name,
              stalls,
              rows
              ));
  end
endtask

task automatic test_enc_b2b();
  brc_tb_profile_t want[PROFILES];
  enc_begin("enc_b2b", 60000);

  // (458, 410) is profile 0 from reset
  want = stim.prof;
  want[1] = enc_code(stim.prof[1], 512, 464);
  want[2] = enc_code(stim.prof[2], 255, 223);
  want[3] = enc_code(stim.prof[3], 96, 48);
  enc_program(want, "enc_b2b");
  enc_b2b_run(0, 24);
  for (int p = 1; p < PROFILES; p++) enc_b2b_run(p, 12);

  // Short codes, one of them with as many input as output beats
  want[0] = enc_code(stim.prof[0], 12, 10);
  want[1] = enc_code(stim.prof[1], 13, 9);
  want[2] = enc_code(stim.prof[2], 8, 4);
  want[3] = enc_code(stim.prof[3], 204, 188);
  enc_program(want, "enc_b2b");
  for (int p = 0; p < PROFILES; p++) enc_b2b_run(p, 12);

  // Smallest codes, whose message and parity share one or two beats
  want[0] = enc_code(stim.prof[0], 4, 2);
  want[1] = enc_code(stim.prof[1], 5, 3);
  want[2] = enc_code(stim.prof[2], 6, 3);
  want[3] = enc_code(stim.prof[3], 7, 5);
  enc_program(want, "enc_b2b");
  for (int p = 0; p < PROFILES; p++) enc_b2b_run(p, 12);
endtask

// Random m_enc_tready, stall bursts and input gaps over mixed codes and lengths
task automatic test_enc_backpressure();
  brc_tb_profile_t want[PROFILES];
  brc_enc_msg msgs[$];
  int ready[3] = '{30, 70, 50};
  int bursts[3] = '{0, 2, 1};
  int gaps[3] = '{30, 10, 0};
  int kind;
  int profile;
  longint stalls_before;
  longint held_before;

  enc_begin("enc_backpressure", 100000);
  for (int round = 0; round < 2; round++) begin
    want = stim.prof;
    if (round == 0) begin
      want[1] = enc_code(stim.prof[1], 100, 61);
      want[2] = enc_code(stim.prof[2], 13, 9);
      want[3] = enc_code(stim.prof[3], 255, 223);
    end else begin
      want[0] = enc_code(stim.prof[0], 512, 464);
      want[1] = enc_code(stim.prof[1], 50, 26);
      want[2] = enc_code(stim.prof[2], 9, 7);
      want[3] = enc_code(stim.prof[3], 203, 187);
    end
    enc_ready_percent = 100;
    enc_burst_percent = 0;
    enc_gap_percent   = 0;
    enc_program(want, $sformatf("enc_backpressure round %0d", round));
    for (int mode = 0; mode < 3; mode++) begin
      msgs.delete();
      for (int i = 0; i < 24; i++) begin
        profile = enc_rng.range(0, PROFILES - 1);
        kind = enc_rng.range(0, 9);
        if (kind == 0 && ceil4(stim.prof[profile].k) > 1)
          msgs.push_back(enc_message(
                         profile, MSG_SHORT, enc_rng.range(1, ceil4(stim.prof[profile].k) - 1)));
        else if (kind == 1) msgs.push_back(enc_message(profile, MSG_LONG, enc_rng.range(1, 6)));
        else msgs.push_back(enc_message(profile));
      end
      enc_ready_percent = ready[mode];
      enc_burst_percent = bursts[mode];
      enc_gap_percent = gaps[mode];
      stalls_before = enc_stall_cycles;
      held_before = enc_chk.out_stalls;
      $display("[%0d] enc_backpressure: round %0d, m_enc_tready %0d%%, bursts %0d%%, gaps %0d%%",
               tb_cycle, round, ready[mode], bursts[mode], gaps[mode]);
      enc_send_all(msgs);
      enc_drain("enc_backpressure", 40000);
      $display("enc_backpressure: %0d output beats held, %0d input stall cycles",
               enc_chk.out_stalls - held_before, enc_stall_cycles - stalls_before);
      if (enc_chk.out_stalls == held_before)
        sb.fail("enc_backpressure: m_enc_tready low never met a valid beat");
    end
  end
  enc_ready_percent = 100;
  enc_burst_percent = 0;
  enc_gap_percent   = 0;
endtask

// Time s_enc_tready from an APPLY written with the encoder idle
task automatic enc_apply_idle(brc_tb_profile_t want[PROFILES], string where, bit expect_low);
  enc_program(want, where, expect_low);
  if (!expect_low && enc_low_max != 0)
    sb.fail($sformatf(
            "%s: s_enc_tready low for %0d cycles after an APPLY that keeps n, k and ENABLE",
            where,
            enc_low_max
            ));
endtask

task automatic test_enc_apply();
  brc_tb_profile_t want[PROFILES];
  brc_tb_profile_t next[PROFILES];
  brc_enc_msg msgs[$];
  brc_enc_msg open_msg;
  brc_enc_msg at_effect;
  brc_enc_msg after[$];
  longint write_edge;
  longint irq_edge;
  int value;
  int low_cycles;
  int dropped_before;

  enc_begin("enc_apply", 50000);
  enc_ready_percent = 100;

  // Largest build: every profile enabled at 48 parity symbols
  want = stim.prof;
  want[0] = enc_code(stim.prof[0], 512, 464);
  want[1] = enc_code(stim.prof[1], 96, 48);
  want[2] = enc_code(stim.prof[2], 301, 253);
  want[3] = enc_code(stim.prof[3], 458, 410);
  enc_apply_idle(want, "enc_apply all parity 48", 1);
  for (int p = 0; p < PROFILES; p++) msgs.push_back(enc_message(p));
  enc_send_all(msgs);
  enc_drain("enc_apply");

  // Profile rewritten between messages
  want = stim.prof;
  want[0] = enc_code(stim.prof[0], 204, 188);
  want[1] = enc_code(stim.prof[1], 100, 52);
  enc_apply_idle(want, "enc_apply rewrite", 1);
  msgs.delete();
  for (int i = 0; i < 6; i++) msgs.push_back(enc_message(i % 2));
  enc_send_all(msgs);
  want[1] = enc_code(stim.prof[1], 31, 27);
  enc_apply_idle(want, "enc_apply rewrite", 1);
  msgs.delete();
  for (int i = 0; i < 6; i++) msgs.push_back(enc_message(i % 2));
  enc_send_all(msgs);
  enc_drain("enc_apply");

  // APPLY that keeps n, k and ENABLE needs no build
  want = stim.prof;
  want[0].thresh = 5;
  want[0].eta = 3;
  want[1].out_parity = 1;
  want[2].soft_en = 1;
  enc_apply_idle(want, "enc_apply same codes", 0);
  msgs.delete();
  for (int p = 0; p < PROFILES; p++) msgs.push_back(enc_message(p));
  enc_send_all(msgs);
  enc_drain("enc_apply");

  // APPLY written while a message is open. It takes effect in the cycle after the message's
  // last beat, so the message offered back to back keeps the old code and the next ones use
  // the new one.
  want = stim.prof;
  next = stim.prof;
  next[0] = enc_code(stim.prof[0], 100, 52);
  for (int p = 0; p < PROFILES; p++) begin
    apb.write(REG_SHADOW + REG_PROFILE_STRIDE * p + PROF_CODE, code_reg(next[p]));
    apb.write(REG_SHADOW + REG_PROFILE_STRIDE * p + PROF_SOFT, soft_reg(next[p]));
    apb.write(REG_SHADOW + REG_PROFILE_STRIDE * p + PROF_FLAGS, flags_reg(next[p]));
    write_rel_shadow(p, next[p]);
  end
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  open_msg  = enc_message(0);
  at_effect = enc_message(0);
  after.delete();
  msgs.delete();
  msgs.push_back(open_msg);
  msgs.push_back(at_effect);
  enc_wait_ready("enc_apply");
  irq_edge   = -1;
  low_cycles = 0;
  fork
    enc_send_all(msgs);
    begin
      while (enc_beats == 0 || open_msg.t_first_in < 0) @(posedge clk);
      wait_cycles(5);
      apb.write(REG_CTRL, 1);
      write_edge = apb.last_access;
      enc_chk.apply_written(write_edge, next);
      apb.read(REG_CTRL, value);
      if (!value[0])
        sb.fail("enc_apply: APPLY written during a message is not pending while it is open");
      $display("[%0d] enc_apply: APPLY written at edge %0d while message %0d is open", tb_cycle,
               write_edge, open_msg.id);
    end
    begin
      longint start;
      start = tb_cycle;
      while (irq !== 1'b1 && tb_cycle - start < 4000) @(posedge clk);
      irq_edge = tb_cycle;
    end
    begin
      longint start;
      start = tb_cycle;
      while (enc_chk.apply_effect < 0 && tb_cycle - start < 4000) @(posedge clk);
      enc_low_max = 0;
      while ((at_effect.t_last_in < 0 || !s_enc_tready) && tb_cycle - start < 4000) @(posedge clk);
      low_cycles = enc_low_max;
    end
  join

  // Messages after the APPLY use the new code
  stim.prof = next;
  for (int i = 0; i < 4; i++) after.push_back(enc_message(0));
  enc_send_all(after);
  enc_drain("enc_apply");
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  $display(
      "enc_apply: open message last beat at %0d, APPLY effect at %0d (irq at %0d), next first beat at %0d with (%0d,%0d), longest s_enc_tready low %0d cycles",
      open_msg.t_last_in, enc_chk.apply_effect, irq_edge, at_effect.t_first_in, at_effect.n,
      at_effect.k, low_cycles);
  if (enc_chk.apply_effect != open_msg.t_last_in + 1)
    sb.fail($sformatf(
            "enc_apply: testbench placed the APPLY effect at %0d, not after the open message (%0d)",
            enc_chk.apply_effect,
            open_msg.t_last_in
            ));
  if (open_msg.n != want[0].n || open_msg.k != want[0].k)
    sb.fail($sformatf("enc_apply: open message checked as (%0d,%0d)", open_msg.n, open_msg.k));
  if (at_effect.t_first_in != enc_chk.apply_effect)
    $display(
        "enc_apply: note: the message behind the open one was not taken in the APPLY cycle (%0d)",
        at_effect.t_first_in
    );
  if (irq_edge < enc_chk.apply_effect + 1 || irq_edge > enc_chk.apply_effect + 3)
    sb.fail($sformatf(
            "enc_apply: irq for APPLIED at %0d, APPLY took effect at %0d",
            irq_edge,
            enc_chk.apply_effect
            ));
  if (low_cycles == 0 || low_cycles > 1024)
    sb.fail(
        $sformatf(
        "enc_apply: longest s_enc_tready low run %0d cycles after an APPLY in a message", low_cycles
        ));
  foreach (after[i])
    if (after[i].n != next[0].n || after[i].k != next[0].k)
      sb.fail($sformatf(
              "enc_apply: message %0d after the APPLY checked as (%0d,%0d)",
              after[i].id,
              after[i].n,
              after[i].k
              ));

  // APPLY against the last beat of an open message, from two cycles before to two after
  for (int offset = -2; offset <= 2; offset++) enc_apply_race(offset);

  // Messages of a disabled and a refused profile are taken and dropped
  dropped_before = enc_chk.dropped;
  want = stim.prof;
  want[1] = enc_code(stim.prof[1], 64, 40, 0);
  want[2] = enc_code(stim.prof[2], 3, 1);
  want[3] = enc_code(stim.prof[3], 40, 20);
  enc_apply_idle(want, "enc_apply disabled", 1);
  msgs.delete();
  for (int i = 0; i < 16; i++) msgs.push_back(enc_message(i % PROFILES));
  enc_shuffle(msgs);
  enc_send_all(msgs);
  enc_drain("enc_apply");
  foreach (msgs[i]) begin
    if (msgs[i].t_last_in < 0) sb.fail($sformatf("%s: not taken", msgs[i].describe()));
  end
  if (enc_chk.dropped - dropped_before != 8)
    sb.fail($sformatf(
            "enc_apply: %0d messages dropped, expected 8", enc_chk.dropped - dropped_before));
endtask

// APPLY written at an offset from the edge that takes the last beat of an open message, with
// three more messages of the same profile back to back behind it. The message behind the open
// one keeps the old code. The one after that keeps it too when the write ends after the open
// message's last beat, because the APPLY then waits for the next message boundary.
task automatic enc_apply_race(int offset);
  brc_tb_profile_t next[PROFILES];
  brc_enc_msg open_msg;
  brc_enc_msg behind[$];
  longint target;
  longint irq_edge;
  int old_n;
  int base;
  string line;

  next  = stim.prof;
  old_n = stim.prof[0].n;
  if (old_n == 100) next[0] = enc_code(stim.prof[0], 204, 188);
  else next[0] = enc_code(stim.prof[0], 100, 52);
  base = REG_SHADOW;
  apb.write(base + PROF_CODE, code_reg(next[0]));
  apb.write(base + PROF_SOFT, soft_reg(next[0]));
  apb.write(base + PROF_FLAGS, flags_reg(next[0]));
  write_rel_shadow(0, next[0]);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  wait_cycles(2);
  open_msg = enc_message(0);
  behind.delete();
  for (int i = 0; i < 3; i++) behind.push_back(enc_message(0));
  enc_wait_ready("enc_apply race");
  target   = tb_cycle + open_msg.data.size() + 30;
  irq_edge = -1;
  fork
    begin
      enc_busy = 1;
      enc_send(open_msg, 0, target);
      foreach (behind[i]) enc_send(behind[i]);
      enc_busy = 0;
    end
    begin
      write_at(target + offset, REG_CTRL, 1);
      enc_chk.apply_written(apb.last_access, next);
    end
    begin
      longint start;
      start = tb_cycle;
      while (irq !== 1'b1 && tb_cycle - start < 4000) @(posedge clk);
      irq_edge = tb_cycle;
    end
  join
  stim.prof = next;
  enc_drain("enc_apply race", 4000);
  apb.write(REG_IRQ_ENABLE, 0);

  line = "";
  foreach (behind[i])
    line = {line, $sformatf(" (%0d,%0d) at %0d", behind[i].n, behind[i].k, behind[i].t_first_in)};
  $display(
      "enc_apply race: write %0d from the open message's last beat at %0d, APPLY effect at %0d, irq at %0d, behind:%s",
      offset, open_msg.t_last_in, enc_chk.apply_effect, irq_edge, line);
  if (open_msg.n != old_n)
    sb.fail($sformatf("enc_apply race %0d: open message changed code", offset));
  if (irq_edge < enc_chk.apply_effect + 1 || irq_edge > enc_chk.apply_effect + 3)
    sb.fail($sformatf(
            "enc_apply race %0d: irq for APPLIED at %0d, APPLY took effect at %0d",
            offset,
            irq_edge,
            enc_chk.apply_effect
            ));

  // Placement of the messages as planned, so the case named above was the one run
  if (open_msg.t_last_in != target || behind[0].t_first_in != target + 1 ||
      behind[1].t_first_in != behind[0].t_last_in + 1)
    $display("enc_apply race %0d: note: messages not taken as planned", offset);
  else if (behind[0].n != old_n || (behind[1].n == old_n) != (offset > 0) || behind[2].n == old_n)
    sb.fail($sformatf("enc_apply race %0d: codes behind the open message:%s", offset, line));
endtask

// Messages that end early are padded with zeros; messages without tlast at k symbols end
// there and lose their further beats
task automatic test_enc_length();
  brc_tb_profile_t want[PROFILES];
  brc_enc_msg msgs[$];
  int beats;

  enc_begin("enc_length", 50000);
  want = stim.prof;
  want[1] = enc_code(stim.prof[1], 204, 188);
  want[2] = enc_code(stim.prof[2], 255, 223);
  want[3] = enc_code(stim.prof[3], 100, 61);
  enc_program(want, "enc_length");
  for (int pass = 0; pass < 2; pass++) begin
    enc_ready_percent = (pass == 0) ? 100 : 60;
    enc_gap_percent   = (pass == 0) ? 0 : 20;
    msgs.delete();
    for (int p = 0; p < PROFILES; p++) begin
      beats = ceil4(stim.prof[p].k);
      msgs.push_back(enc_message(p, MSG_SHORT, 1));
      msgs.push_back(enc_message(p));
      msgs.push_back(enc_message(p, MSG_SHORT, beats - 1));
      msgs.push_back(enc_message(p, MSG_SHORT, enc_rng.range(2, beats - 2)));
      msgs.push_back(enc_message(p, MSG_LONG, 1));
      msgs.push_back(enc_message(p));
      msgs.push_back(enc_message(p, MSG_LONG, enc_rng.range(2, 12)));
      msgs.push_back(enc_message(p, MSG_SHORT, 1, 1));
    end
    if (pass == 1) enc_shuffle(msgs);
    $display("[%0d] enc_length: pass %0d, %0d messages", tb_cycle, pass, msgs.size());
    enc_send_all(msgs);
    enc_drain("enc_length", 40000);
  end
  enc_ready_percent = 100;
  enc_gap_percent   = 0;
endtask

// Reset with an encoder beat and an APB read offered in the first cycle after rst_ni rises
task automatic enc_reset_with_beat(brc_enc_msg first, int read_addr, int read_expected);
  longint release_edge;
  int waited;
  int value;

  @(posedge clk);
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  enc_abort = 1'b1;
  det.abort = 1'b1;
  for (int i = 0; i < 8; i++) begin
    @(posedge clk);
    if (s_enc_tready !== 1'b0 || m_enc_tvalid !== 1'b0)
      sb.fail($sformatf(
              "enc reset: s_enc_tready %b m_enc_tvalid %b during reset", s_enc_tready, m_enc_tvalid
              ));
  end
  while (enc_busy) @(posedge clk);
  stim.reset_profiles();
  $display("[%0d] enc reset: %0d messages lost, %0d decoder words lost", tb_cycle, enc_chk.flush(
           tb_cycle, stim.prof), sb.flush());

  // Release at a falling edge; the next rising edge is edge 1
  @(negedge clk);
  rst_n = 1'b1;
  enc_abort = 1'b0;
  det.abort = 1'b0;
  release_edge = tb_cycle;
  fork
    enc_send(first, 1);
    begin
      apb_if.psel = 1'b1;
      apb_if.penable = 1'b0;
      apb_if.pwrite = 1'b0;
      apb_if.paddr = APB_ADDR_W'(read_addr);
      apb_if.pwdata = '0;
      apb_if.pstrb = '0;
      @(negedge clk);
      apb_if.penable = 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!apb_if.pready && waited < 50);
      value = int'(apb_if.prdata);
      if (waited + 1 != RESET_APB_DONE_EDGE)
        sb.fail($sformatf(
                "enc reset: APB read set up in the first cycle completed at edge %0d, expected %0d",
                waited + 1,
                RESET_APB_DONE_EDGE
                ));
      if (apb_if.pslverr) sb.fail("enc reset: first APB read after reset got pslverr");
      if (value != read_expected)
        sb.fail($sformatf(
                "enc reset: 0x%03h read in the first cycle reads 0x%08h, expected 0x%08h",
                read_addr,
                value,
                read_expected
                ));
      @(negedge clk);
      apb.idle();
    end
    for (int edge_number = 1; edge_number <= 3; edge_number++) begin
      @(posedge clk);
      if (s_enc_tready !== 1'b0 || m_enc_tvalid !== 1'b0)
        sb.fail($sformatf(
                "enc reset: s_enc_tready %b m_enc_tvalid %b at edge %0d after reset",
                s_enc_tready,
                m_enc_tvalid,
                edge_number
                ));
    end
  join
  $display("[%0d] enc reset: first beat offered in the first cycle, taken at edge %0d", tb_cycle,
           first.t_first_in - release_edge + 1);
  if (first.t_first_in < 0) sb.fail("enc reset: first message after reset never taken");
  else if (first.t_first_in - release_edge + 1 < 4 ||
           first.t_first_in - release_edge + 1 > 3 + 1024)
    sb.fail($sformatf(
            "enc reset: first beat taken at edge %0d after reset, expected 4 to %0d",
            first.t_first_in - release_edge + 1,
            3 + 1024
            ));
endtask

task automatic test_enc_reset_first();
  brc_tb_profile_t want[PROFILES];
  brc_enc_msg msgs[$];
  brc_enc_msg first;
  longint start;
  bit placed;

  enc_begin("enc_reset_first", 30000);

  // Reset with the encoder idle
  first = enc_message(0);
  enc_reset_with_beat(first, REG_ACTIVE + PROF_CODE, code_reg(stim.prof[0]));
  msgs.delete();
  for (int i = 0; i < 4; i++) msgs.push_back(enc_message(0));
  enc_send_all(msgs);
  enc_drain("enc_reset_first");

  // Reset with a message half in and a codeword half out
  want = stim.prof;
  want[1] = enc_code(stim.prof[1], 100, 52);
  enc_program(want, "enc_reset_first");
  msgs.delete();
  for (int i = 0; i < 12; i++) msgs.push_back(enc_message(i % 2));
  enc_ready_percent = 50;
  placed = 0;
  fork
    enc_send_all(msgs);
    begin
      start = tb_cycle;
      while (!placed && tb_cycle - start < 20000) begin
        @(posedge clk);
        if (enc_chk.checked >= 2 && enc_chk.pending.size() > 0 && !enc_chk.in_between &&
            enc_chk.pending[0].out_beats > 8 && m_enc_tvalid)
          placed = 1;
      end
    end
  join_any
  if (!placed) sb.fail("enc_reset_first: no cycle with a message open and a codeword half out");
  $display("[%0d] enc_reset_first: reset with %0d messages pending, head %0d beats out", tb_cycle,
           enc_chk.pending.size(), (enc_chk.pending.size() > 0) ? enc_chk.pending[0].out_beats : 0);
  first = enc_message(0);
  enc_ready_percent = 100;
  enc_reset_with_beat(first, REG_ACTIVE + PROF_CODE, code_reg(stim.prof[0]));

  // Clean restart on the reset profiles, then a new code
  msgs.delete();
  for (int i = 0; i < 6; i++) msgs.push_back(enc_message(0));
  enc_send_all(msgs);
  want = stim.prof;
  want[2] = enc_code(stim.prof[2], 13, 9);
  enc_program(want, "enc_reset_first restart");
  msgs.delete();
  for (int i = 0; i < 8; i++) msgs.push_back(enc_message((i % 2 == 0) ? 0 : 2));
  enc_ready_percent = 70;
  enc_send_all(msgs);
  enc_drain("enc_reset_first");
  enc_ready_percent = 100;
endtask

// Codewords from the encoder, through the channel, into the decoder
task automatic test_enc_loop();
  brc_tb_profile_t want[PROFILES];
  brc_enc_msg msgs[$];
  int total;
  int parity;

  enc_begin("enc_loop", 60000);
  want = stim.prof;
  want[0].out_parity = 1;
  want[1] = enc_code(stim.prof[1], 255, 223);
  want[1].out_parity = 1;
  want[2] = enc_code(stim.prof[2], 96, 48);
  want[3] = enc_code(stim.prof[3], 30, 16);
  want[3].out_parity = 1;
  enc_program(want, "enc_loop");
  for (int i = 0; i < 40; i++) msgs.push_back(enc_message(enc_rng.range(0, PROFILES - 1)));
  total = msgs.size();
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] enc_loop: %0d messages through the encoder and back through the decoder",
           tb_cycle, total);
  fork
    enc_send_all(msgs);
    begin
      int index;
      longint start;
      brc_enc_msg m;
      brc_word w;
      index = 0;
      start = tb_cycle;
      while (index < total && tb_cycle - start < 100000) begin
        if (enc_chk.done.size() <= index) begin
          @(posedge clk);
          continue;
        end
        m = enc_chk.done[index++];
        w = new();
        w.id = stim.next_id++;
        w.tag = stim.next_tag;
        stim.next_tag = (stim.next_tag + 1) & 16'hFFFF;
        w.stream = enc_rng.range(0, STREAMS - 1);
        w.profile = m.profile;
        w.prof = stim.prof[m.profile];
        w.n = m.n;
        w.k = m.k;
        foreach (w.cw[i]) w.cw[i] = 0;
        for (int j = 0; j < m.out_sym.size(); j++) w.cw[m.n-1-j] = m.out_sym[j];
        w.cw_is_codeword = 1;
        stim.clean_llr(w);
        parity = m.n - m.k;
        case (index % 4)
          0: stim.inject(w, 0, 0);
          1: stim.inject(w, enc_rng.range(1, parity / 2), 0);
          2: stim.inject(w, enc_rng.range(0, parity / 4), enc_rng.range(1, parity / 2));
          default: stim.channel(w, MODEL_CHANNEL_AWGN, 700, 0);
        endcase
        stim.predict(w);
        det.send(w);
      end
      if (index < total)
        sb.fail($sformatf("enc_loop: only %0d of %0d codewords decoded", index, total));
    end
  join
  enc_drain("enc_loop");
  drain(20000);
  $display("enc_loop: %0d codewords encoded and decoded, %0d words checked in all",
           enc_chk.checked, sb.compared);
endtask

// ------------------------------------------------------------------------
// Dispatch

`BRC_TB_TEST("enc_profiles", test_enc_profiles())
`BRC_TB_TEST("enc_b2b", test_enc_b2b())
`BRC_TB_TEST("enc_backpressure", test_enc_backpressure())
`BRC_TB_TEST("enc_apply", test_enc_apply())
`BRC_TB_TEST("enc_length", test_enc_length())
`BRC_TB_TEST("enc_reset_first", test_enc_reset_first())
`BRC_TB_TEST("enc_loop", test_enc_loop())
