// Top-level testbench steps

task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic apply_reset(int cycles);
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
endtask

// Combine slot registers and the states SLOT_STATE reads
localparam int SLOT_COUNT = 4;
localparam int SLOT_REG_BASE = 'h300;
localparam int SLOT_REG_STRIDE = 'h10;
localparam int SLOT_REG_STATE = 'h0;
localparam int SLOT_REG_TAG = 'h4;
localparam int SLOT_REG_ARM = 'h8;
localparam int SLOT_REG_FREE = 'hC;
localparam int SLOT_STATE_FREE = 0;
localparam int SLOT_STATE_BUSY = 1;
localparam int SLOT_STATE_PENDING = 2;
localparam int SLOT_STATE_ARMED = 3;

function automatic int slot_reg_addr(int slot, int offset);
  return SLOT_REG_BASE + SLOT_REG_STRIDE * slot + offset;
endfunction

function automatic int code_reg(brc_tb_profile_t prof);
  return (prof.n & 'h3FF) | ((prof.k & 'h3FF) << 16);
endfunction

function automatic int soft_reg(brc_tb_profile_t prof);
  return ((prof.eta & 'hF) | ((prof.thresh & 'hF) << 8) | ((prof.rel_soft_keep & 'hF) << 12) |
          ((prof.rel_soft_fix & 'hF) << 16) | ((prof.unc_cap & 'hF) << 20)) & soft_reg_mask();
endfunction

function automatic int rel_reg(brc_tb_profile_t prof);
  int value;
  value = 0;
  for (int c = 0; c < REL_CLASSES; c++) begin
    value |= (prof.rel_keep[c] & 'hF) << (4 * c);
    value |= (prof.rel_fix[c] & 'hF) << (16 + 4 * c);
  end
  return value;
endfunction

// Bits of PROF_SOFT that the block keeps
function automatic int soft_reg_mask();
  return 'h00FF_FF0F;
endfunction

function automatic int adapt_reg(brc_tb_profile_t prof);
  return int'(prof.adapt_en) | ((prof.win & 'hF) << 4) | ((prof.probe & 'h7) << 8) |
        ((prof.tau_min & 'hF) << 16) | ((prof.tau_max & 'hF) << 20) | ((prof.hyst & 'hFF) << 24);
endfunction

function automatic int flags_reg(brc_tb_profile_t prof);
  return int'(prof.enable) | (int'(prof.soft_en) << 1) | (int'(prof.retain) << 2) |
        (int'(prof.out_parity) << 3);
endfunction

// Write the reliability table of a profile's shadow copy
task automatic write_rel_shadow(int profile, brc_tb_profile_t prof);
  apb.write(REG_SHADOW + REG_PROFILE_STRIDE * profile + PROF_REL, rel_reg(prof));
endtask

// Write a profile's shadow copy
task automatic write_shadow(int profile, brc_tb_profile_t prof);
  int base;
  base = REG_SHADOW + REG_PROFILE_STRIDE * profile;
  apb.write(base + PROF_CODE, code_reg(prof));
  apb.write(base + PROF_SOFT, soft_reg(prof));
  apb.write(base + PROF_DEADLINE, prof.deadline);
  apb.write(base + PROF_GUARD, prof.guard);
  apb.write(base + PROF_BUDGET, prof.budget);
  apb.write(base + PROF_FLAGS, flags_reg(prof));
  write_rel_shadow(profile, prof);
  apb.write(base + PROF_ADAPT, adapt_reg(prof));
endtask

// Active copy as the build and the limits make it
function automatic brc_tb_profile_t active_of(brc_tb_profile_t prof);
  brc_tb_profile_t active;
  active = prof;
  if (!SOFT_EN) active.soft_en = 0;
  if (!COMBINE_EN) active.retain = 0;
  if (!tb_profile_legal(prof)) active.enable = 0;
  return active;
endfunction

// Compare one register set of a profile
task automatic check_profile_regs(int base, brc_tb_profile_t prof, string what, output bit same);
  int value;
  int mask;
  int profile;
  same = 1;
  apb.read(base + PROF_CODE, value);
  if ((value & 'h03FF_03FF) != code_reg(prof)) same = 0;

  // An adapting active threshold is the controller's, which moves while verdicts come in
  mask = soft_reg_mask();
  profile = (base - REG_ACTIVE) / REG_PROFILE_STRIDE;
  if (what == "active" && prof.adapt_en) begin
    if (adapt.settled(profile, tb_cycle)) prof.thresh = adapt.model_tau(profile);
    else mask &= ~'h0F00;
  end
  apb.read(base + PROF_SOFT, value);
  if ((value & mask) != (soft_reg(prof) & mask)) same = 0;
  apb.read(base + PROF_DEADLINE, value);
  if (value != prof.deadline) same = 0;
  apb.read(base + PROF_FLAGS, value);
  if ((value & 'hF) != flags_reg(prof)) same = 0;
  apb.read(base + PROF_REL, value);
  if (value != rel_reg(prof)) same = 0;
  apb.read(base + PROF_ADAPT, value);
  if (value != adapt_reg(prof)) same = 0;
endtask

// Shadow write, APPLY, then wait for the active copy
task automatic program_profile(int profile, brc_tb_profile_t prof);
  brc_tb_profile_t expected;
  bit same;
  int value;
  write_shadow(profile, prof);
  check_profile_regs(REG_SHADOW + REG_PROFILE_STRIDE * profile, prof, "shadow", same);
  if (!same) sb.fail($sformatf("profile %0d shadow reads back wrong", profile));
  apb.write(REG_CTRL, 1);
  wait_apply();
  expected = active_of(prof);

  // A refused profile keeps its old active fields with ENABLE cleared
  if (!tb_profile_legal(prof)) begin
    expected = stim.prof[profile];
    expected.enable = 0;
  end
  check_profile_regs(REG_ACTIVE + REG_PROFILE_STRIDE * profile, expected, "active", same);
  if (!same) sb.fail($sformatf("profile %0d active copy not updated after APPLY", profile));
  apb.read(REG_STATUS, value);
  if (value[1] != !tb_profile_legal(prof))
    sb.fail($sformatf(
            "STATUS refused bit %0d after APPLY of (%0d,%0d), expected %0d",
            value[1],
            prof.n,
            prof.k,
            !tb_profile_legal(
                prof
            )
            ));
  stim.prof[profile] = expected;
  $display("[%0d] profile %0d applied: (%0d,%0d) threshold %0d deadline %0d enable %0d parity %0d",
           tb_cycle, profile, prof.n, prof.k, prof.thresh, prof.deadline, prof.enable,
           prof.out_parity);
endtask

// Wait for a pending APPLY to take effect
task automatic wait_apply();
  int value;
  int polls;
  polls = 0;
  do begin
    apb.read(REG_CTRL, value);
    polls++;
  end while (value[0] && polls < 2000);
  if (value[0]) sb.fail("APPLY still pending after 2000 reads");
endtask

// APPLY with both inputs between words and the output backlog inside the new limit, dated for
// the models from irq_o. IRQ_APPLIED is the only source enabled from the write to the effect,
// because the models date a waiting APPLY from its rise. Such an APPLY that lowers DL_min waits
// only for the backlog test to settle on the new limit, which the test uses from the cycle
// after the write.
localparam int APPLY_STATUS_WAIT = 4;
localparam int APPLY_SETTLE = 4;
localparam int APPLY_WAIT_MAX = 16;
int apply_dated_enable;

task automatic apply_dated_write(output longint write_edge);
  apb.read(REG_IRQ_ENABLE, apply_dated_enable);
  apb.write(REG_IRQ_STATUS, 1 << IRQ_APPLIED);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  apb.write(REG_CTRL, 1);
  write_edge = apb.last_access;
endtask

// Check the effect against the wait that the test expects. status is STATUS as read right
// after the write.
task automatic apply_dated_end(string where, bit waits, longint write_edge, int status,
                               output longint effect);
  longint earliest;
  longint latest;
  string source;
  while (adapt.apply_pending && tb_cycle < write_edge + APPLY_WAIT_MAX + 8) @(posedge clk);
  wait_apply();
  effect = adapt.apply_cycle;
  earliest = waits ? write_edge + 1 + APPLY_SETTLE : write_edge + 1;
  latest = waits ? write_edge + 1 + APPLY_WAIT_MAX : write_edge + 1;
  if (adapt.last_wait_exact) source = "from irq_o";
  else source = "bounded by a read";
  $display("[%0d] %s: APPLY written at %0d, in effect at %0d (%s), STATUS 0x%0h after the write",
           tb_cycle, where, write_edge, effect, source, status);
  if (effect <= write_edge || !adapt.last_wait_exact)
    sb.fail($sformatf("%s: testbench: the APPLY written at %0d was not dated from irq_o", where,
                      write_edge));
  else if (effect < earliest || effect > latest)
    sb.fail($sformatf("%s: APPLY written at %0d took effect at %0d, expected %0d to %0d", where,
                      write_edge, effect, earliest, latest));
  if (status[APPLY_STATUS_WAIT] != waits || (waits && !status[0]))
    sb.fail($sformatf("%s: STATUS 0x%0h after the APPLY, backlog wait expected %0d", where,
                      status, waits));
  apb.write(REG_IRQ_ENABLE, apply_dated_enable);
endtask

// BUILD as the parameters give it; builds without the soft path have no engines
function automatic int build_value();
  int engines;
  engines = SOFT_EN ? SOFT_ENGINES : 0;
  return (P & 'hF) | ((OBUF_SLOTS & 'h7F) << 4) | (int'(SOFT_EN) << 16) |
      (int'(COMBINE_EN) << 17) | ((engines & 3) << 18);
endfunction

// STATUS bits that may be set while soft jobs run: engine e busy at bit 2 + e
function automatic int status_busy_mask();
  return SOFT_EN ? ((1 << SOFT_ENGINES) - 1) << 2 : 0;
endfunction

task automatic show_identity();
  int id;
  int build;
  int expected;
  apb.read(REG_ID, id);
  apb.read(REG_BUILD, build);
  $display("[%0d] ID 0x%08h BUILD 0x%08h (SOFT_EN %0d COMBINE_EN %0d SOFT_ENGINES %0d)", tb_cycle,
           id, build, SOFT_EN, COMBINE_EN, SOFT_ENGINES);
  expected = build_value();
  if (id != TB_ID_VALUE)
    sb.fail($sformatf("ID reads 0x%08h", id));
  if (build != expected) sb.fail($sformatf("BUILD reads 0x%08h, expected 0x%08h", build, expected));
endtask

// Controller state of every profile against the model, once the verdicts have settled
task automatic check_adapt_status();
  int status;
  int fails;
  int irq_status;
  for (int p = 0; p < PROFILES; p++) begin
    if (!adapt.settled(p, tb_cycle)) begin
      sb.fail($sformatf("profile %0d: verdicts still due at the end of the test", p));
      continue;
    end
    apb.read(REG_ADAPT_STATUS + REG_ADAPT_STRIDE * p, status);
    if (status != adapt.status_word(p))
      sb.fail($sformatf("profile %0d: ADAPT_STATUS reads 0x%08h, model 0x%08h", p, status,
                        adapt.status_word(p)));
    apb.read(REG_ADAPT_FAILS + REG_ADAPT_STRIDE * p, fails);
    if (fails != adapt.fails_word(p))
      sb.fail($sformatf("profile %0d: ADAPT_FAILS reads 0x%08h, model 0x%08h", p, fails,
                        adapt.fails_word(p)));
  end
  apb.read(REG_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_ADAPT_BOUND] != adapt.bound_irq)
    sb.fail($sformatf("IRQ_STATUS bound bit %0d, model %0d", irq_status[IRQ_ADAPT_BOUND],
                      adapt.bound_irq));
  $display("[%0d] adaptation: %0d verdicts, %0d counted, %0d threshold changes, %0d bound interrupts",
           tb_cycle, adapt.events, adapt.counted, adapt.steps, adapt.bounds);
endtask

// Active profiles must be the reset values
task automatic check_reset_profiles();
  bit same;
  for (int p = 0; p < PROFILES; p++) begin
    check_profile_regs(REG_ACTIVE + REG_PROFILE_STRIDE * p, active_of(stim.prof[p]), "active",
                       same);
    if (!same) sb.fail($sformatf("profile %0d active copy differs from its reset value", p));
    check_profile_regs(REG_SHADOW + REG_PROFILE_STRIDE * p, stim.prof[p], "shadow", same);
    if (!same) sb.fail($sformatf("profile %0d shadow copy differs from its reset value", p));
  end
endtask

// Wait until every expected word is out, then for strays
task automatic drain(longint limit);
  longint start;
  start = tb_cycle;
  while (sb.outstanding() > 0 && tb_cycle - start < limit) @(posedge clk);
  wait_cycles(300);
  $display("[%0d] drained: %0d words checked, %0d outstanding", tb_cycle, sb.compared,
           sb.outstanding());
  sb.report_pending();
endtask

task automatic check_counters();
  int value;

  // Let the last words' slots be freed, which is when they are counted
  wait_cycles(64);
  for (int i = 0; i < COUNTERS; i++) begin
    apb.read(REG_COUNTER + 4 * i, value);
    if (value != sb.tally[i])
      sb.fail($sformatf("counter %0d reads %0d, expected %0d", i, value, sb.tally[i]));
  end

  // Any write clears a counter
  apb.write(REG_COUNTER + 4 * CNT_HARD_CORRECTED, 0);
  apb.read(REG_COUNTER + 4 * CNT_HARD_CORRECTED, value);
  if (value != 0) sb.fail($sformatf("HARD_CORRECTED reads %0d after a write", value));
  $display(
      "[%0d] counters: clean %0d corrected %0d length %0d profile %0d erasures %0d not admitted %0d",
      tb_cycle, sb.tally[CNT_HARD_CLEAN], sb.tally[CNT_HARD_CORRECTED], sb.tally[CNT_UNC_LENGTH],
      sb.tally[CNT_UNC_PROFILE], sb.tally[CNT_UNC_ERASURES], sb.tally[CNT_UNC_NOT_ADMITTED]);
endtask

// Completion records: one per word without a passing hard verdict, 16 held, the rest dropped
task automatic check_records();
  int status;
  int data[3];
  int uncorrectable;
  int held;
  int found;
  logic [95:0] bits;
  brc_record_t record;
  brc_word w;

  uncorrectable = 0;
  foreach (sb.done[i]) if (makes_record(sb.done[i])) uncorrectable++;
  apb.read(REG_REC_STATUS, status);
  held = (uncorrectable > 16) ? 16 : uncorrectable;
  if ((status & 'hFF) != held || ((status >> 16) & 'hFFFF) != uncorrectable - held)
    sb.fail(
        $sformatf(
        "REC_STATUS 0x%08h, expected %0d held and %0d dropped", status, held, uncorrectable - held
        ));
  apb.read(REG_IRQ_STATUS, status);
  if (status[IRQ_REC_AVAIL] != (held > 0)) sb.fail("IRQ_STATUS REC_AVAIL wrong");
  if (status[IRQ_REC_DROP] != (uncorrectable > 16)) sb.fail("IRQ_STATUS REC_DROP wrong");

  for (int r = 0; r < held; r++) begin
    for (int j = 0; j < 3; j++) apb.read(REG_REC_DATA0 + 4 * j, data[j]);
    apb.write(REG_REC_POP, 1);
    if (data[2][31:RECORD_W-64] != 0)
      sb.fail($sformatf("REC_DATA2 unused bits read 0x%08h", data[2]));
    bits   = {data[2], data[1], data[0]};
    record = bits[RECORD_W-1:0];
    found  = -1;
    foreach (sb.done[i]) begin
      w = sb.done[i];
      if (found < 0 && w.stream == int'(record.stream) && w.tag == int'(record.tag)) found = i;
    end
    if (found < 0) begin
      sb.fail($sformatf(
              "record for stream %0d tag 0x%04h matches no word", record.stream, record.tag));
      continue;
    end
    w = sb.done[found];
    if (record.outcome != w.exp_outcome || record.reason != w.exp_reason ||
          record.path != {1'b0, w.exp_soft} || int'(record.err_count) != w.exp_err_count ||
          int'(record.tv_index) != w.exp_tv || record.retained)
      sb.fail($sformatf(
              "%s: record outcome %0d reason %0d path %b err %0d tv %0d retained %0d",
              w.describe(),
              record.outcome,
              record.reason,
              record.path,
              record.err_count,
              record.tv_index,
              record.retained
              ));
    // The slot is freed the cycle after the last output beat, or after pass 2 has written
    // the last parity row when that is later
    if (int'(record.latency) < w.latency + 1 || int'(record.latency) > w.latency + 9 + ceil4(
            w.n - w.k
        ))
      sb.fail($sformatf(
              "%s: record latency %0d, output latency %0d", w.describe(), record.latency, w.latency
              ));
    if (w.exp_reason != REASON_PROFILE && int'(record.erasures) != w.exp_rho)
      sb.fail($sformatf(
              "%s: record erasures %0d, expected %0d", w.describe(), record.erasures, w.exp_rho));
    check_record_margin(record, w);
    check_record_engine(record, w);
  end
  apb.read(REG_REC_STATUS, status);
  if ((status & 'hFF) != 0) sb.fail($sformatf("REC_STATUS 0x%08h after popping", status));
  $display("[%0d] records: %0d uncorrectable words, %0d records read", tb_cycle, uncorrectable,
           held);
endtask

// Wait for the input to be ready once, so that a back-to-back run starts clean
task automatic wait_input_ready();
  int waited;
  waited = 0;
  while (!in_if.tready && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  if (!in_if.tready) sb.fail("s_dec_tready never rose after reset");
endtask

task automatic send_all(brc_word words[$]);
  foreach (words[i]) begin
    if (det.abort) break;
    det.send(words[i]);
    if (i % 16 == 15) $display("[%0d] sent %0d of %0d words", tb_cycle, i + 1, words.size());
  end
endtask

// Word of profile 0 with errors and erasures
function automatic brc_word make_word(int stream, int profile, int errors, int erasures);
  brc_word w;
  w = stim.new_word(stream, profile);
  stim.inject(w, errors, erasures);
  stim.predict(w);
  return w;
endfunction

// Random mix of error and erasure counts over a profile
function automatic brc_word random_word(int stream, int profile);
  int parity;
  int errors;
  int erasures;
  int kind;
  brc_word w;
  parity = stim.prof[profile].n - stim.prof[profile].k;
  kind   = rng.range(0, 99);
  if (kind < 20) begin
    errors   = 0;
    erasures = 0;
  end else if (kind < 60) begin
    errors   = rng.range(1, parity / 2);
    erasures = 0;
  end else if (kind < 80) begin
    erasures = rng.range(1, parity);
    errors   = rng.range(0, (parity - erasures) / 2);
  end else begin
    errors   = rng.range(parity / 2 + 1, parity);
    erasures = rng.range(0, 3);
  end
  w = stim.new_word(stream, profile);
  stim.inject(w, errors, erasures);
  if (rng.chance(5)) stim.make_ties(w, rng.range(2, 30), stim.prof[profile].thresh);
  stim.predict(w);
  return w;
endfunction


// Interrupt output edges; irq_o changes at the edge before the one that samples it
longint irq_rose_at = -1;
longint irq_fell_at = -1;
logic   irq_seen = 1'b0;
always @(posedge clk) begin
  if (irq === 1'b1 && irq_seen !== 1'b1) irq_rose_at = tb_cycle - 1;
  if (irq !== 1'b1 && irq_seen === 1'b1) irq_fell_at = tb_cycle - 1;
  irq_seen = irq;
end

// Record FIFO model
brc_word rec_model[$];
int rec_model_dropped = 0;

function automatic void model_push(brc_word w);
  if (rec_model.size() >= REC_DEPTH) begin
    if (rec_model_dropped < 65535) rec_model_dropped++;
  end else begin
    rec_model.push_back(w);
  end
endfunction

function automatic void model_pop();
  if (rec_model.size() > 0) void'(rec_model.pop_front());
endfunction

// Push and pop in one cycle: a FIFO full at the start drops the push, an empty one ignores
// the pop
function automatic void model_push_pop(brc_word w);
  bit full;
  full = rec_model.size() >= REC_DEPTH;
  model_pop();
  if (full) begin
    if (rec_model_dropped < 65535) rec_model_dropped++;
  end else begin
    rec_model.push_back(w);
  end
endfunction

function automatic bit makes_record(brc_word w);
  return w.exp_outcome == OUTCOME_UNCORRECTABLE || w.exp_reason != REASON_NONE || w.exp_soft;
endfunction

// Push the records of finished words in the order their slots were freed
function automatic void model_push_done(brc_word words[$]);
  brc_word ordered[$];
  foreach (words[i])
  if (makes_record(words[i]) && words[i].t_last_out >= 0) ordered.push_back(words[i]);
  ordered.sort(w) with (w.t_last_out);
  foreach (ordered[i]) model_push(ordered[i]);
endfunction

// Wait for the rising edge with the given number
task automatic wait_edge(longint target);
  do @(posedge clk); while (tb_cycle < target);
endtask

// Place an APB write so that its access phase ends at the given edge
task automatic write_at(longint target, int addr, int data);
  if (tb_cycle > target - 3)
    sb.fail($sformatf("testbench: write to 0x%03h for edge %0d placed too late", addr, target));
  wait_edge(target - 2);
  apb.write(addr, data);
  if (apb.last_access != target)
    sb.fail($sformatf(
            "testbench: write to 0x%03h ended at edge %0d, not %0d", addr, apb.last_access, target
            ));
endtask

// Place an APB read so that its setup phase ends at the given edge
task automatic read_at(longint target, int addr, output int data);
  wait_edge(target - 1);
  apb.read(addr, data);
  if (apb.last_access != target + 1)
    sb.fail(
        $sformatf(
        "testbench: read of 0x%03h set up at edge %0d, not %0d", addr, apb.last_access - 1, target
        ));
endtask

// Wait until every accepted word has left
task automatic wait_idle(int extra = 8);
  longint start;
  start = tb_cycle;
  while (sb.outstanding() > 0 && tb_cycle - start < 20000) @(posedge clk);
  if (sb.outstanding() > 0) sb.report_pending();
  wait_cycles(extra);
endtask

// Profile on the hard path only, so that a failed word is never admitted
task automatic hard_profile(int profile, int n, int k, int deadline, int guard, bit parity,
                            bit enable = 1);
  brc_tb_profile_t prof;
  prof = stim.prof[0];
  prof.n = n;
  prof.k = k;
  prof.deadline = deadline;
  prof.guard = guard;
  prof.soft_en = 0;
  prof.out_parity = parity;
  prof.enable = enable;
  program_profile(profile, prof);
endtask

// Word that fails the hard verdict (not admitted)
function automatic brc_word failing_word(int stream, int profile);
  brc_word w;
  int parity;
  parity = stim.prof[profile].n - stim.prof[profile].k;
  do begin
    w = make_word(stream, profile, rng.range(parity / 2 + 2, parity), 0);
  end while (w.exp_outcome != OUTCOME_UNCORRECTABLE);
  return w;
endfunction

function automatic brc_word early_last_word(int stream, int profile, int beats);
  brc_word w;
  w = stim.new_word(stream, profile);
  w.shape = SHAPE_EARLY_LAST;
  w.shape_beats = beats;
  stim.inject(w, 2, 1);
  stim.predict(w);
  return w;
endfunction

function automatic brc_word missing_last_word(int stream, int profile, int extra_beats);
  brc_word w;
  w = stim.new_word(stream, profile);
  w.shape = SHAPE_MISSING_LAST;
  w.shape_beats = extra_beats;
  stim.inject(w, 1, 2);
  stim.predict(w);
  return w;
endfunction

// Word of the model's adaptation channel, on the given word seed
function automatic brc_word adapt_channel_word(int stream, int profile, int setting, int seed);
  brc_word w;
  w = stim.new_word(stream, profile);
  stim.adapt_channel(w, setting, seed);
  return w;
endfunction

// Fewest hard failures of any fixed threshold over words of the adaptation channel
function automatic int best_fixed_failures(int setting, int n, int k, int first_seed, int words,
                                           output int best_tau);
  int failures;
  int best;
  string line;
  best = words + 1;
  best_tau = -1;
  line = "";
  for (int tau = 0; tau < 16; tau++) begin
    failures = brc_model_adapt_failures(setting, n, k, first_seed, words, tau);
    line = {line, $sformatf(" %0d:%0d", tau, failures)};
    if (failures >= 0 && failures < best) begin
      best = failures;
      best_tau = tau;
    end
  end
  $display("[%0d] fixed thresholds, failures of %0d words:%s", tb_cycle, words, line);
  return best;
endfunction

// Within the hard decoder's reach, clean a fifth of the time
function automatic brc_word passing_word(int stream, int profile);
  int parity;
  int erasures;
  parity = stim.prof[profile].n - stim.prof[profile].k;
  if (rng.chance(20)) return make_word(stream, profile, 0, 0);
  erasures = rng.chance(30) ? rng.range(1, parity / 2) : 0;
  return make_word(stream, profile, rng.range(1, (parity - erasures) / 2), erasures);
endfunction

function automatic void shuffle_words(ref brc_word words[$]);
  brc_word held;
  int j;
  for (int i = words.size() - 1; i > 0; i--) begin
    j = rng.range(0, i);
    held = words[i];
    words[i] = words[j];
    words[j] = held;
  end
endfunction

// Read the head record
task automatic read_record(output brc_record_t record);
  int data[3];
  logic [95:0] bits;
  for (int j = 0; j < 3; j++) apb.read(REG_REC_DATA0 + 4 * j, data[j]);
  if (data[2][31:RECORD_W-64] != 0)
    sb.fail($sformatf("REC_DATA2 unused bits read 0x%08h", data[2]));
  bits   = {data[2], data[1], data[0]};
  record = bits[RECORD_W-1:0];
endtask

// Margin of a record against the word's M, which is zero for every word that makes a record
function automatic void check_record_margin(brc_record_t record, brc_word w);
  if (int'(record.margin) != w.exp_margin)
    sb.fail($sformatf(
            "%s: record margin %0d, expected %0d", w.describe(), record.margin, w.exp_margin));
endfunction

// Engine of a record: the engine that the job was bound to, and 0 for a word never admitted
function automatic void check_record_engine(brc_record_t record, brc_word w);
  int engines;
  engines = (SOFT_EN && w.exp_soft) ? SOFT_ENGINES : 1;
  w.rec_engine = int'(record.soft_engine);
  if (w.rec_engine >= engines)
    sb.fail($sformatf(
            "%s: record engine %0d, %s",
            w.describe(),
            record.soft_engine,
            w.exp_soft ? $sformatf("the build has %0d", SOFT_ENGINES) : "the word was not admitted"
            ));
endfunction

// Compare one record with its word
function automatic void check_record(brc_record_t record, brc_word w);
  int low;
  int high;
  string seen;
  seen = $sformatf(
      "stream %0d tag 0x%04h outcome %0d reason %0d path %b err %0d erasures %0d tv %0d retained %0d latency %0d",
      record.stream,
      record.tag,
      record.outcome,
      record.reason,
      record.path,
      record.err_count,
      record.erasures,
      record.tv_index,
      record.retained,
      record.latency
  );
  if (int'(record.stream) != w.stream || int'(record.tag) != w.tag) begin
    sb.fail($sformatf("record order: head is %s, expected %s", seen, w.describe()));
    return;
  end
  if (record.outcome != w.exp_outcome || record.reason != w.exp_reason ||
        record.path != {1'b0, w.exp_soft} || int'(record.err_count) != w.exp_err_count ||
        int'(record.tv_index) != w.exp_tv || record.retained)
    sb.fail($sformatf(
            "%s: record %s, expected outcome %0d reason %0d err %0d",
            w.describe(),
            seen,
            w.exp_outcome,
            w.exp_reason,
            w.exp_err_count
            ));
  if (w.exp_reason != REASON_PROFILE && int'(record.erasures) != w.exp_rho)
    sb.fail($sformatf(
            "%s: record erasures %0d, expected %0d", w.describe(), record.erasures, w.exp_rho));
  check_record_margin(record, w);
  check_record_engine(record, w);

  // The slot is freed the cycle after the last output beat; without parity output pass 2
  // may still be writing parity rows then, which the hard-path bound covers
  low  = w.latency + 1;
  high = w.prof.out_parity ? low : ((low > HARD_LATENCY_MAX + 1) ? low : HARD_LATENCY_MAX + 1);
  if (int'(record.latency) < low || int'(record.latency) > high)
    sb.fail($sformatf(
            "%s: record latency %0d, expected %0d..%0d (last input %0d, last output %0d)",
            w.describe(),
            record.latency,
            low,
            high,
            w.t_last_in,
            w.t_last_out
            ));
endfunction

// Check REC_STATUS against the model, then pop every record and compare it
task automatic pop_all_records(string where);
  int status;
  brc_record_t record;
  apb.read(REG_REC_STATUS, status);
  if ((status & 'hFF) != rec_model.size() || ((status >> 16) & 'hFFFF) != rec_model_dropped)
    sb.fail($sformatf(
            "%s: REC_STATUS 0x%08h, expected %0d held and %0d dropped",
            where,
            status,
            rec_model.size(),
            rec_model_dropped
            ));
  while (rec_model.size() > 0) begin
    read_record(record);
    check_record(record, rec_model[0]);
    apb.write(REG_REC_POP, 1);
    model_pop();
  end

  // Drain what the model does not hold, so that one miss does not spread to later checks
  apb.read(REG_REC_STATUS, status);
  for (int extra = 0; (status & 'hFF) != 0 && extra < REC_DEPTH; extra++) begin
    read_record(record);
    sb.fail($sformatf(
            "%s: extra record stream %0d tag 0x%04h after the expected ones",
            where,
            record.stream,
            record.tag
            ));
    apb.write(REG_REC_POP, 1);
    apb.read(REG_REC_STATUS, status);
  end
  rec_model_dropped = (status >> 16) & 'hFFFF;
endtask

// Send words on the current settings and push their records into the model
task automatic run_words(brc_word words[$]);
  send_all(words);
  wait_idle();
  model_push_done(words);
endtask

// Latency distribution of a run
task automatic report_distribution(string name, brc_word words[$]);
  int lat_min;
  int lat_max;
  longint total;
  int count;
  int slack_min;
  int bucket;
  int hist[8];
  int edges[8] = '{0, 128, 192, 224, 256, 384, 512, 1024};
  string line;
  lat_min = 1 << 30;
  lat_max = -1;
  slack_min = 1 << 30;
  total = 0;
  count = 0;
  foreach (hist[i]) hist[i] = 0;
  foreach (words[i]) begin
    if (words[i].t_last_out < 0) continue;
    count++;
    total += words[i].latency;
    if (words[i].latency < lat_min) lat_min = words[i].latency;
    if (words[i].latency > lat_max) lat_max = words[i].latency;
    if (words[i].prof.deadline - words[i].latency < slack_min)
      slack_min = words[i].prof.deadline - words[i].latency;
    bucket = 0;
    for (int b = 0; b < 8; b++) if (words[i].latency >= edges[b]) bucket = b;
    hist[bucket]++;
  end
  if (count == 0) return;
  $display("%s: latency over %0d words min %0d mean %0.1f max %0d, least deadline slack %0d", name,
           count, lat_min, real'(total) / count, lat_max, slack_min);
  line = "";
  for (int b = 0; b < 8; b++) begin
    if (b < 7) line = {line, $sformatf(" [%0d,%0d):%0d", edges[b], edges[b+1], hist[b])};
    else line = {line, $sformatf(" [%0d,..):%0d", edges[b], hist[b])};
  end
  $display("%s: histogram%s", name, line);
endtask

// Urgency case of each word when it joined its stream
function automatic void sample_urgency(brc_word words[$]);
  brc_word w;
  brc_word x;
  int shortest;
  int longest;
  bit at_leave;
  bit at_free;
  int urgency_case;
  foreach (words[i]) begin
    w = words[i];
    if (w.t_last_in < 0 || w.t_last_out < 0) continue;
    shortest = 1 << 30;
    longest  = -1;
    at_leave = 0;
    at_free  = 0;
    foreach (words[j]) begin
      x = words[j];
      if (j == i || x.stream != w.stream || x.t_last_in < 0 || x.t_last_in >= w.t_last_in) continue;
      if (x.t_last_out == w.t_last_in) at_leave = 1;
      if (x.t_last_out + 1 == w.t_last_in) at_free = 1;
      if (x.t_last_out < w.t_last_in) continue;
      if (x.prof.deadline < shortest) shortest = x.prof.deadline;
      if (x.prof.deadline > longest) longest = x.prof.deadline;
    end
    if (longest < 0) urgency_case = URG_JOIN_EMPTY;
    else if (w.prof.deadline < shortest) urgency_case = URG_SHORT_BEHIND_LONG;
    else if (w.prof.deadline > longest) urgency_case = URG_LONG_BEHIND_SHORT;
    else urgency_case = URG_EQUAL;
    cov.sample_urgency(urgency_case);
    if (at_leave) cov.sample_urgency(URG_JOIN_AT_LEAVE);
    if (at_free) cov.sample_urgency(URG_JOIN_AT_FREE);
  end
endfunction


// ------------------------------------------------------------------------
// Output beats of the streams served ahead of a stream
//
// Admission, expiry and dispatch compare with Ug_s - 3 - X_s, where X_s counts the output beats
// still to leave in the other streams that the output serves before s. The testbench bounds
// X_s from the ports. A word counts from its last input beat until its first output beat, a
// stream may be served first when its lowest possible urgency is not later than s's, and the
// slacks below cover the join after the last input beat, the scheduler's late reading of X and
// the update of a stream's count when a word leaves.

localparam int JOIN_SLACK = 16;
localparam int BACKLOG_SLACK = 8;
localparam int LEAVE_SLACK = 16;

function automatic int out_beats(brc_word w);
  return ceil_div(w.prof.out_parity ? w.n : w.k, 4);
endfunction

function automatic longint word_deadline(brc_word w);
  return w.t_last_in + w.prof.deadline;
endfunction

// Earliest cycle of a word's admission decision, two cycles after its hard verdict
function automatic longint admit_earliest(brc_word w);
  return w.t_last_in + verdict_delay(w.n, w.k) + 2;
endfunction

// Highest urgency U that a job's own stream can have while the job is pending
function automatic longint urgency_ceiling(brc_word job);
  return word_deadline(job) - out_beats(job);
endfunction

// Lowest urgency U of a stream at any cycle from first to last. Every word that may be in the
// stream then counts, which can only lower each word's key.
function automatic longint urgency_floor(int stream, longint first, longint last);
  brc_word members[$];
  longint  lowest;
  longint  beats;
  foreach (sb.done[i])
  if (sb.done[i].stream == stream && sb.done[i].t_last_in >= 0 && sb.done[i].t_last_in <= last &&
      sb.done[i].t_last_out + LEAVE_SLACK >= first)
    members.push_back(sb.done[i]);
  members.sort(m) with (m.t_first_in);
  lowest = 64'h7FFF_FFFF_FFFF_FFFF;
  beats  = 0;
  foreach (members[i]) begin
    beats += out_beats(members[i]);
    if (word_deadline(members[i]) - beats < lowest) lowest = word_deadline(members[i]) - beats;
  end
  return lowest;
endfunction

// Most output beats that X_s can hold at some cycle from first to last, for a stream whose
// urgency is at most limit
function automatic int backlog_ceiling(int stream, longint limit, longint first, longint last);
  bit ahead [STREAMS];
  int beats;
  foreach (ahead[t]) ahead[t] = t != stream && urgency_floor(t, first, last) <= limit;
  beats = 0;
  foreach (sb.done[i])
  if (ahead[sb.done[i].stream] && sb.done[i].t_last_in >= 0 && sb.done[i].t_last_in <= last &&
      sb.done[i].out != null && sb.done[i].out.t_first > first - BACKLOG_SLACK)
    beats += out_beats(sb.done[i]);
  return beats;
endfunction

// Most that X_s can hold at any one cycle from first to last. X_s grows only when a word
// joins, so it peaks at a join or at the start.
function automatic int backlog_peak(brc_word job, longint first, longint last);
  int peak;
  int beats;
  longint at;
  peak = backlog_ceiling(job.stream, urgency_ceiling(job), first, first);
  foreach (sb.done[i]) begin
    at = sb.done[i].t_last_in;
    if (sb.done[i].stream == job.stream || at < first || at > last) continue;
    beats = backlog_ceiling(job.stream, urgency_ceiling(job), at, at + JOIN_SLACK);
    if (beats > peak) peak = beats;
  end
  return peak;
endfunction

// Whether X_s may have grown from first to last: a word joined another stream that may then be
// served first, or an older word of the job's stream left, which can move U_s past others
function automatic bit backlog_may_rise(brc_word job, longint first, longint last);
  brc_word w;
  foreach (sb.done[i]) begin
    w = sb.done[i];
    if (w == job || w.t_last_in < 0) continue;
    if (w.stream == job.stream) begin
      if (w.t_first_in < job.t_first_in && w.t_last_out + LEAVE_SLACK >= first &&
          w.t_last_out <= last)
        return 1;
    end else if (w.t_last_in + JOIN_SLACK >= first - BACKLOG_SLACK && w.t_last_in <= last) begin
      if (urgency_floor(w.stream, w.t_last_in, w.t_last_in + JOIN_SLACK) <= urgency_ceiling(job))
        return 1;
    end
  end
  return 0;
endfunction
