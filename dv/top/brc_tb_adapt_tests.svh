// Threshold adaptation scenarios

localparam int ADAPT_PROF_MASK = 'hFFFF_07F1;
localparam int ADAPT_PROF_RESET = 'h02F0_0260;
localparam int ADAPT_STATUS_RESET = 'h0000_0012;

// Code of the adaptation runs: back-to-back words every 30 cycles, verdict 48 cycles after the
// last beat, so that a few words are in flight at every step
localparam int ADAPT_N = 120;
localparam int ADAPT_K = 96;

// Best threshold of the valley channel, and the first threshold past the cliff of the other
localparam int ADAPT_BEST = MODEL_ADAPT_VALLEY;
localparam int ADAPT_CLIFF = MODEL_ADAPT_CLIFF;
localparam int ADAPT_BEST_THRESH = 4;
localparam int ADAPT_CLIFF_THRESH = 6;

typedef struct {
  bit en;
  int win;
  int probe;
  int hyst;
  int tau_min;
  int tau_max;
} adapt_cfg_t;

// Controller state of the model that follows a profile
typedef struct {
  int tau;
  int dir_up;
  int count;
  int fails;
  int last;
  int held;
  int windows;
  int probing;
  int bound_seen;
} adapt_state_t;

// Shadow profiles as the scenario wrote them
brc_tb_profile_t adapt_shadow[PROFILES];

// Words and hard failures over a run, and the channel seeds of its words
int adapt_seed_first;
int adapt_seed_next;
int adapt_run_words;
int adapt_run_fails;

// ------------------------------------------------------------------------
// Register fields

function automatic int adapt_reg_of(adapt_cfg_t cfg);
  return int'(cfg.en) | ((cfg.win & 'hF) << 4) | ((cfg.probe & 'h7) << 8) |
      ((cfg.tau_min & 'hF) << 16) | ((cfg.tau_max & 'hF) << 20) | ((cfg.hyst & 'hFF) << 24);
endfunction

function automatic adapt_cfg_t adapt_cfg_of(int value);
  adapt_cfg_t cfg;
  cfg.en = value[0];
  cfg.win = (value >> 4) & 'hF;
  cfg.probe = (value >> 8) & 'h7;
  cfg.tau_min = (value >> 16) & 'hF;
  cfg.tau_max = (value >> 20) & 'hF;
  cfg.hyst = (value >> 24) & 'hFF;
  return cfg;
endfunction

function automatic adapt_cfg_t adapt_cfg(bit en, int win, int probe, int hyst, int tau_min,
                                         int tau_max);
  adapt_cfg_t cfg;
  cfg.en = en;
  cfg.win = win;
  cfg.probe = probe;
  cfg.hyst = hyst;
  cfg.tau_min = tau_min;
  cfg.tau_max = tau_max;
  return cfg;
endfunction

function automatic brc_tb_profile_t adapt_with(brc_tb_profile_t prof, adapt_cfg_t cfg);
  prof.adapt_en = cfg.en;
  prof.win = cfg.win;
  prof.probe = cfg.probe;
  prof.hyst = cfg.hyst;
  prof.tau_min = cfg.tau_min;
  prof.tau_max = cfg.tau_max;
  return prof;
endfunction

function automatic int adapt_status_addr(int profile);
  return REG_ADAPT_STATUS + REG_ADAPT_STRIDE * profile;
endfunction

function automatic int adapt_fails_addr(int profile);
  return REG_ADAPT_FAILS + REG_ADAPT_STRIDE * profile;
endfunction

function automatic int adapt_prof_addr(bit active, int profile);
  return (active ? REG_ACTIVE : REG_SHADOW) + REG_PROFILE_STRIDE * profile + PROF_ADAPT;
endfunction

// Hard-path profile of the adaptation runs
function automatic brc_tb_profile_t adapt_profile(int thresh, int n = ADAPT_N, int k = ADAPT_K);
  brc_tb_profile_t prof;
  prof = stim.prof[0];
  prof.n = n;
  prof.k = k;
  prof.eta = 6;
  prof.thresh = thresh;
  prof.deadline = 12000;
  prof.guard = 600;
  prof.soft_en = 0;
  prof.retain = 0;
  prof.out_parity = 0;
  prof.enable = 1;
  return prof;
endfunction

function automatic bit adapt_same(adapt_state_t a, adapt_state_t b);
  return a.tau == b.tau && a.dir_up == b.dir_up && a.count == b.count && a.fails == b.fails &&
      a.last == b.last && a.held == b.held && a.windows == b.windows && a.probing == b.probing &&
      a.bound_seen == b.bound_seen;
endfunction

function automatic adapt_state_t adapt_state(int profile);
  adapt_state_t s;
  brc_model_adapt_state(ADAPT_CTL_BASE + profile, s.tau, s.dir_up, s.count, s.fails, s.last,
                        s.held, s.windows, s.probing, s.bound_seen);
  return s;
endfunction

// ------------------------------------------------------------------------
// Sending and checking

// Word of a profile on an adaptation channel of the model. Seeds run on from the first of the
// run, so that the model can count the failures of a fixed threshold over the same words.
function automatic brc_word adapt_word(int stream, int profile, int setting);
  brc_word w;
  w = adapt_channel_word(stream, profile, setting, adapt_seed_next);
  adapt_seed_next++;
  return w;
endfunction

// Send one word; its threshold and verdict come from the testbench's controllers
task automatic adapt_send(brc_word w);
  det.send(w);
  if (w.t_first_in < 0 || w.t_last_in < 0) return;
  adapt_run_words++;
  if (adapt.failed(w)) adapt_run_fails++;
endtask

task automatic adapt_send_all(brc_word words[$]);
  foreach (words[i]) begin
    if (det.abort) break;
    adapt_send(words[i]);
    if (i % 64 == 63) $display("[%0d] adapt: sent %0d of %0d words", tb_cycle, i + 1, words.size());
  end
endtask

// Wait until every queued verdict has reached the controllers and raised its interrupt
task automatic adapt_settle(int extra = 16);
  wait_edge(adapt.last_due(tb_cycle) + extra);
  adapt.advance(tb_cycle);
endtask

// ADAPT_STATUS, ADAPT_FAILS and the active threshold against the model
task automatic adapt_check_status(int profile, string where);
  adapt_state_t s;
  int status;
  int fails;
  int active_soft;
  s = adapt_state(profile);
  apb.read(adapt_status_addr(profile), status);
  apb.read(adapt_fails_addr(profile), fails);
  apb.read(REG_ACTIVE + REG_PROFILE_STRIDE * profile + PROF_SOFT, active_soft);
  if (status != adapt.status_word(profile) || fails != adapt.fails_word(profile) ||
      ((active_soft >> 8) & 'hF) != s.tau)
    sb.fail($sformatf(
            "%s: profile %0d ADAPT_STATUS 0x%08h ADAPT_FAILS 0x%08h ACT_SOFT 0x%08h, expected 0x%08h 0x%08h threshold %0d",
            where,
            profile,
            status,
            fails,
            active_soft,
            adapt.status_word(profile),
            adapt.fails_word(profile),
            s.tau
            ));
  $display("[%0d] %s: profile %0d threshold %0d dir %s count %0d fails %0d last %0d%s%s", tb_cycle,
           where, profile, s.tau, s.dir_up ? "up" : "down", s.count, s.fails, s.last,
           s.probing ? " probing" : "", s.bound_seen ? " bound seen" : "");
endtask

// Write a profile's shadow, adaptation included; the write marks the profile
task automatic adapt_write_shadow(int profile, brc_tb_profile_t prof, adapt_cfg_t cfg);
  adapt_shadow[profile] = adapt_with(prof, cfg);
  write_shadow(profile, adapt_shadow[profile]);
endtask

// Shadow writes of single registers; PROF_SOFT and PROF_ADAPT mark the profile, PROF_CODE not
task automatic adapt_write_soft(int profile, int thresh);
  adapt_shadow[profile].thresh = thresh;
  apb.write(REG_SHADOW + REG_PROFILE_STRIDE * profile + PROF_SOFT, soft_reg(adapt_shadow[profile]));
endtask

task automatic adapt_write_cfg(int profile, adapt_cfg_t cfg);
  adapt_shadow[profile] = adapt_with(adapt_shadow[profile], cfg);
  apb.write(adapt_prof_addr(0, profile), adapt_reg_of(cfg));
endtask

task automatic adapt_write_code(int profile, int n, int k);
  adapt_shadow[profile].n = n;
  adapt_shadow[profile].k = k;
  apb.write(REG_SHADOW + REG_PROFILE_STRIDE * profile + PROF_CODE, code_reg(adapt_shadow[profile]));
endtask

// APPLY with both inputs between words, so that it takes effect in the cycle after the write;
// at names that cycle when given. An APPLY that lowers DL_min waits for the backlog test
// instead, and irq_o dates it. The stimulus takes the active set the testbench followed.
task automatic adapt_apply(longint at = -1, bit expect_refused = 0, bit waits = 0);
  bit refused;
  int status;
  longint expected_at;
  longint write_edge;
  brc_tb_profile_t prof;
  if (det.busy) sb.fail("testbench: APPLY written while a word is open");
  if (waits) begin
    apply_dated_write(write_edge);
    apb.read(REG_STATUS, status);
    apply_dated_end("adapt: APPLY that lowers DL_min", 1, write_edge, status, expected_at);
  end else begin
    if (at < 0) apb.write(REG_CTRL, 1);
    else write_at(at - 1, REG_CTRL, 1);
    expected_at = apb.last_access + 1;
    wait_apply();
  end
  if (adapt.apply_cycle != expected_at)
    sb.fail($sformatf("testbench: APPLY seen at %0d, expected %0d", adapt.apply_cycle,
                      expected_at));
  refused = 0;
  for (int p = 0; p < PROFILES; p++) begin
    if (adapt.refused[p]) begin
      refused = 1;
      stim.prof[p].enable = 0;
      $display("[%0d] adapt: APPLY at %0d refuses profile %0d", tb_cycle, adapt.apply_cycle, p);
    end else begin
      prof = adapt_shadow[p];
      prof.thresh = adapt.active[p].thresh;
      stim.prof[p] = active_of(prof);
    end
  end
  apb.read(REG_STATUS, status);
  if (status[1] != refused || refused != expect_refused)
    sb.fail($sformatf(
            "APPLY at %0d: STATUS 0x%0h, the model refuses %0d, the test expects %0d",
            adapt.apply_cycle,
            status,
            refused,
            expect_refused
            ));
endtask

// Program a profile with adaptation and apply it
task automatic adapt_program(int profile, brc_tb_profile_t prof, adapt_cfg_t cfg);
  adapt_write_shadow(profile, prof, cfg);
  adapt_apply();
  $display("[%0d] adapt: profile %0d (%0d,%0d) threshold %0d, ADAPT_EN %0d WIN %0d PROBE %0d HYST %0d range %0d..%0d",
           tb_cycle, profile, prof.n, prof.k, prof.thresh, cfg.en, cfg.win, cfg.probe, cfg.hyst,
           cfg.tau_min, cfg.tau_max);
endtask

// Start of every scenario
task automatic adapt_begin(string name, longint cycles);
  max_cycles = cycles;
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;
  adapt_shadow = stim.prof;
  adapt_run_words = 0;
  adapt_run_fails = 0;
  adapt_seed_first = rng.range(1, 1 << 30);
  adapt_seed_next = adapt_seed_first;
  wait_input_ready();
  $display("[%0d] %s: start", tb_cycle, name);
endtask

// Words of one profile on a channel, checked at pauses every chunk words
task automatic adapt_run_profile(int profile, int kind, int count, int chunk, string where);
  brc_word words[$];
  int sent;
  sent = 0;
  while (sent < count) begin
    words.delete();
    for (int i = 0; i < chunk && sent + i < count; i++)
      words.push_back(adapt_word(rng.range(0, STREAMS - 1), profile, kind));
    adapt_send_all(words);
    sent += words.size();
    adapt_settle();
    adapt_check_status(profile, $sformatf("%s after %0d words", where, sent));
  end
endtask

// Failure rate of the run beside every fixed threshold of the range, over the same words
task automatic adapt_report_rate(string name, int setting, int tau_min, int tau_max,
                                 output int best);
  int fixed;
  int words;
  int best_fails;
  string line;
  words = adapt_seed_next - adapt_seed_first;
  if (words != adapt_run_words)
    sb.fail($sformatf("%s: %0d channel words among %0d sent", name, words, adapt_run_words));
  best = tau_min;
  best_fails = words + 1;
  line = "";
  for (int t = tau_min; t <= tau_max; t++) begin
    fixed = brc_model_adapt_failures(setting, ADAPT_N, ADAPT_K, adapt_seed_first, words, t);
    if (fixed < best_fails) begin
      best = t;
      best_fails = fixed;
    end
    line = {line, $sformatf(" %0d:%0.1f%%", t, 100.0 * fixed / words)};
  end
  $display("adapt rate: %s adaptive %0.1f%% (%0d of %0d words), best fixed threshold %0d %0.1f%% (%0d)",
           name, 100.0 * adapt_run_fails / words, adapt_run_fails, words, best,
           100.0 * best_fails / words, best_fails);
  $display("adapt rate: %s fixed thresholds%s", name, line);
endtask

// From the first held window at the target on, the threshold leaves it only to probe
function automatic void adapt_check_holds(int profile, int target, string name);
  int reached;
  int away;
  reached = -1;
  away = 0;
  for (int i = 0; i < adapt.trace_tau[profile].size(); i++) begin
    if (reached < 0 && adapt.trace_tau[profile][i] == target && !adapt.trace_probing[profile][i])
      reached = i;
    if (reached >= 0 && !adapt.trace_probing[profile][i] && adapt.trace_tau[profile][i] != target)
      away++;
  end
  if (reached < 0)
    sb.fail($sformatf("%s: threshold never reached %0d in %0d counted words", name, target,
                      adapt.trace_tau[profile].size()));
  else if (away > 0)
    sb.fail($sformatf("%s: threshold left %0d outside probe windows for %0d counted words", name,
                      target, away));
  $display("[%0d] %s: threshold %0d reached after %0d of %0d counted words, %0d steps", tb_cycle,
           name, target, reached, adapt.trace_tau[profile].size(), adapt.profile_steps[profile]);
endfunction

// ------------------------------------------------------------------------
// Scenarios

// One best threshold, started at a bound: it is reached and held
task automatic adapt_best_run(string name, int start);
  adapt_cfg_t cfg;
  int best;
  adapt_begin(name, 600000);
  cfg = adapt_cfg(1, 5, 0, 1, 0, 10);
  adapt_program(0, adapt_profile(start), cfg);
  adapt_check_status(0, $sformatf("%s start", name));
  adapt_run_profile(0, ADAPT_BEST, 1400, 200, name);
  adapt_check_holds(0, ADAPT_BEST_THRESH, name);
  adapt_report_rate(name, ADAPT_BEST, cfg.tau_min, cfg.tau_max, best);
  if (best != ADAPT_BEST_THRESH)
    sb.fail($sformatf("%s: best fixed threshold of the channel is %0d", name, best));
  wait_idle();
endtask

task automatic test_adapt_best_min();
  adapt_best_run("adapt_best_min", 0);
endtask

task automatic test_adapt_best_max();
  adapt_best_run("adapt_best_max", 10);
endtask

// Flat region with a cliff: the threshold never holds past the cliff
task automatic test_adapt_cliff();
  adapt_cfg_t cfg;
  int best;
  int past;
  adapt_begin("adapt_cliff", 600000);
  cfg = adapt_cfg(1, 4, 0, 1, 0, 10);
  adapt_program(0, adapt_profile(ADAPT_CLIFF_THRESH - 2), cfg);
  adapt_run_profile(0, ADAPT_CLIFF, 700, 100, "adapt_cliff");
  past = 0;
  for (int i = 0; i < adapt.trace_tau[0].size(); i++)
    if (adapt.trace_tau[0][i] >= ADAPT_CLIFF_THRESH && !adapt.trace_probing[0][i]) past++;
  if (past > 0)
    sb.fail($sformatf("adapt_cliff: threshold held at %0d or above for %0d counted words",
                      ADAPT_CLIFF_THRESH, past));
  $display("[%0d] adapt_cliff: %0d steps, %0d counted words held past the cliff", tb_cycle,
           adapt.profile_steps[0], past);
  adapt_report_rate("adapt_cliff", ADAPT_CLIFF, cfg.tau_min, cfg.tau_max, best);
  wait_idle();
endtask

// Adapt profile 0 away from its programmed threshold
task automatic adapt_move_away(int profile, int programmed, string name);
  int tries;
  tries = 0;
  while (adapt_state(profile).tau == programmed && tries < 12) begin
    adapt_run_profile(profile, ADAPT_BEST, 40, 40, name);
    tries++;
  end
  if (adapt_state(profile).tau == programmed)
    sb.fail($sformatf("%s: profile %0d never left threshold %0d", name, profile, programmed));
endtask

// A new profile 1 leaves profile 0's threshold and controller alone
task automatic test_adapt_apply_other();
  adapt_cfg_t cfg;
  adapt_state_t earlier;
  adapt_state_t later;
  brc_tb_profile_t other;
  brc_word words[$];
  adapt_begin("adapt_apply_other", 400000);
  cfg = adapt_cfg(1, 4, 0, 1, 0, 10);
  adapt_program(0, adapt_profile(0), cfg);
  adapt_move_away(0, 0, "adapt_apply_other");

  // Stop inside a window, so that COUNT, FAILS and LAST are all in use
  adapt_run_profile(0, ADAPT_BEST, 5, 5, "adapt_apply_other mid-window");
  earlier = adapt_state(0);
  other = adapt_profile(3, 204, 172);
  adapt_write_shadow(1, other, adapt_cfg(1, 3, 0, 1, 2, 6));
  adapt_apply();
  later = adapt_state(0);
  if (!adapt_same(later, earlier)) sb.fail("adapt_apply_other: the model restarted profile 0");
  adapt_check_status(0, "adapt_apply_other after the APPLY of profile 1");
  adapt_check_status(1, "adapt_apply_other profile 1 applied");

  // Both profiles go on, profile 0 from where it was
  for (int i = 0; i < 96; i++) words.push_back(adapt_word(rng.range(0, 31), i % 2, ADAPT_BEST));
  adapt_send_all(words);
  adapt_settle();
  adapt_check_status(0, "adapt_apply_other end");
  adapt_check_status(1, "adapt_apply_other end");
  wait_idle();
endtask

// An APPLY after a write to PROF_SOFT or PROF_ADAPT of profile 0 restarts it; one after a
// write to another register does not. A DEADLINE below 12,000 lowers DL_min, so that the
// APPLY of the DEADLINE waits for the backlog test.
task automatic adapt_apply_own_case(string name, int deadline);
  adapt_cfg_t cfg;
  adapt_state_t earlier;
  bit waits;
  waits = deadline < adapt_profile(0).deadline;
  adapt_begin(name, 500000);
  cfg = adapt_cfg(1, 4, 0, 1, 0, 10);
  adapt_program(0, adapt_profile(0), cfg);
  adapt_move_away(0, 0, name);

  // DEADLINE alone does not mark the profile
  adapt_run_profile(0, ADAPT_BEST, 7, 7, {name, " mid-window"});
  earlier = adapt_state(0);
  adapt_shadow[0].deadline = deadline;
  apb.write(REG_SHADOW + PROF_DEADLINE, deadline);
  adapt_apply(-1, 0, waits);
  if (!adapt_same(adapt_state(0), earlier))
    sb.fail($sformatf("%s: the model restarted an unmarked profile", name));
  adapt_check_status(0, {name, " after DEADLINE"});

  // PROF_SOFT with a new threshold
  adapt_write_soft(0, 3);
  adapt_apply();
  if (adapt_state(0).tau != 3 || adapt_state(0).count != 0)
    sb.fail($sformatf("%s: the model kept its state over PROF_SOFT", name));
  adapt_check_status(0, {name, " after PROF_SOFT"});
  adapt_run_profile(0, ADAPT_BEST, 64, 32, name);
  adapt_move_away(0, 3, name);

  // PROF_ADAPT with the same fields restarts with the shadow threshold 3
  adapt_run_profile(0, ADAPT_BEST, 3, 3, {name, " mid-window"});
  adapt_write_cfg(0, cfg);
  adapt_apply();
  adapt_check_status(0, {name, " after PROF_ADAPT"});

  // PROF_ADAPT at the top of a narrower range restarts with DIR down
  adapt_run_profile(0, ADAPT_BEST, 40, 40, name);
  adapt_write_soft(0, 7);
  adapt_write_cfg(0, adapt_cfg(1, 3, 0, 1, 2, 7));
  adapt_apply();
  adapt_check_status(0, {name, " at TAU_MAX"});
  adapt_run_profile(0, ADAPT_BEST, 64, 32, name);
  wait_idle();
endtask

task automatic test_adapt_apply_own();
  adapt_apply_own_case("adapt_apply_own", 13000);
endtask

task automatic test_adapt_apply_own_wait();
  adapt_apply_own_case("adapt_apply_own_wait", 11000);
endtask

// Bound interrupt: irq_o with only bit 8 enabled, cleared as soon as it rises
int adapt_irq_rises;
longint adapt_irq_at[$];
bit adapt_irq_watch = 1'b0;

task automatic adapt_irq_monitor();
  forever begin
    @(posedge clk);
    if (!adapt_irq_watch) continue;
    if (irq === 1'b1) begin
      adapt_irq_rises++;
      adapt_irq_at.push_back(tb_cycle);
      apb.write(REG_IRQ_STATUS, 1 << IRQ_ADAPT_BOUND);
      wait_cycles(2);
    end
  end
endtask

task automatic adapt_check_irqs(string where, int expected);
  int status;
  string seen;
  if (adapt.bound_at[0].size() != expected)
    sb.fail($sformatf("%s: the model raised the bound interrupt %0d times, expected %0d", where,
                      adapt.bound_at[0].size(), expected));
  if (adapt_irq_rises != adapt.bound_at[0].size())
    sb.fail($sformatf("%s: irq_o rose %0d times for %0d bound interrupts of the model", where,
                      adapt_irq_rises, adapt.bound_at[0].size()));
  foreach (adapt_irq_at[i])
    if (i < adapt.bound_at[0].size() && adapt_irq_at[i] <= adapt.bound_at[0][i])
      sb.fail($sformatf("%s: irq_o rose at %0d, before the verdict at %0d", where,
                        adapt_irq_at[i], adapt.bound_at[0][i]));
  seen = "";
  foreach (adapt_irq_at[i]) seen = {seen, $sformatf(" %0d", adapt_irq_at[i])};
  apb.read(REG_IRQ_STATUS, status);
  if (status[IRQ_ADAPT_BOUND]) sb.fail($sformatf("%s: IRQ_STATUS bit 8 still set", where));
  $display("[%0d] %s: irq_o rose at%s", tb_cycle, where, seen);
endtask

task automatic test_adapt_bound_irq();
  adapt_cfg_t cfg;
  adapt_begin("adapt_bound_irq", 600000);
  cfg = adapt_cfg(1, 4, 0, 1, ADAPT_BEST_THRESH, 10);
  adapt_program(0, adapt_profile(ADAPT_BEST_THRESH + 2), cfg);
  apb.write(REG_IRQ_STATUS, 'h1FF);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_ADAPT_BOUND);
  adapt_irq_rises = 0;
  adapt_irq_at.delete();
  fork
    adapt_irq_monitor();
  join_none
  adapt_irq_watch = 1;

  // Down to the bound, then several probes there
  adapt_run_profile(0, ADAPT_BEST, 500, 100, "adapt_bound_irq");
  adapt_irq_watch = 0;
  wait_cycles(8);
  adapt_check_irqs("adapt_bound_irq first run", 1);

  // A restart at the bound: the step back from the first probe raises it once more
  adapt_irq_watch = 1;
  adapt_write_soft(0, ADAPT_BEST_THRESH);
  adapt_apply();
  adapt_check_status(0, "adapt_bound_irq restart");
  adapt_run_profile(0, ADAPT_BEST, 300, 100, "adapt_bound_irq");
  adapt_irq_watch = 0;
  wait_cycles(8);
  adapt_check_irqs("adapt_bound_irq after the restart", 2);
  wait_idle();
endtask

// Refused APPLYs: an empty range, ADAPT_EN with the threshold outside the range, and a code
// that breaks the limits. A refused profile keeps its controller and its mark.
task automatic test_adapt_empty_range();
  adapt_cfg_t cfg;
  adapt_state_t earlier;
  brc_word words[$];
  int value;
  int restart_tau;
  adapt_begin("adapt_empty_range", 400000);
  cfg = adapt_cfg(1, 3, 0, 1, 0, 10);
  adapt_program(0, adapt_profile(0), cfg);
  adapt_move_away(0, 0, "adapt_empty_range");
  adapt_run_profile(0, ADAPT_BEST, 3, 3, "adapt_empty_range mid-window");

  // TAU_MIN above TAU_MAX
  earlier = adapt_state(0);
  adapt_write_cfg(0, adapt_cfg(1, 3, 0, 0, 8, 3));
  adapt_apply(-1, 1);
  if (!adapt_same(adapt_state(0), earlier))
    sb.fail("adapt_empty_range: the model restarted a refused profile");
  apb.read(adapt_prof_addr(1, 0), value);
  if (value != adapt_reg_of(cfg))
    sb.fail($sformatf("adapt_empty_range: active PROF_ADAPT 0x%08h after a refused APPLY", value));
  apb.read(REG_ACTIVE + PROF_FLAGS, value);
  if (value[0]) sb.fail("adapt_empty_range: ENABLE still set after a refused APPLY");
  adapt_check_status(0, "adapt_empty_range after the empty range");

  // Words of the disabled profile count in the window and never fail
  for (int i = 0; i < 6; i++) words.push_back(adapt_word(rng.range(0, 31), 0, ADAPT_BEST));
  adapt_send_all(words);
  adapt_settle();
  adapt_check_status(0, "adapt_empty_range words with reason profile");

  // ADAPT_EN with the threshold outside a legal range
  earlier = adapt_state(0);
  adapt_write_cfg(0, cfg);
  adapt_write_soft(0, 12);
  adapt_apply(-1, 1);
  if (!adapt_same(adapt_state(0), earlier))
    sb.fail("adapt_empty_range: the model restarted a profile refused for its threshold");
  adapt_check_status(0, "adapt_empty_range threshold outside the range");

  // An APPLY with nothing written refuses the marked profile again
  adapt_apply(-1, 1);
  adapt_check_status(0, "adapt_empty_range second APPLY of the same shadow");

  // A code that breaks the limits refuses the profile with a legal threshold. PROF_CODE alone
  // puts the code right, and the mark kept from before restarts the controller at the shadow
  // threshold.
  restart_tau = adapt_state(0).tau == 7 ? 8 : 7;
  adapt_write_soft(0, restart_tau);
  adapt_write_code(0, ADAPT_N, ADAPT_N);
  adapt_apply(-1, 1);
  adapt_write_code(0, ADAPT_N, ADAPT_K);
  adapt_apply(-1, 0);
  earlier = adapt_state(0);
  if (earlier.tau != restart_tau || earlier.count != 0 || earlier.last != 0 || earlier.probing)
    sb.fail($sformatf(
            "adapt_empty_range: threshold %0d count %0d after the APPLY of the corrected code, expected a restart at %0d",
            earlier.tau,
            earlier.count,
            restart_tau
            ));
  apb.read(REG_ACTIVE + PROF_FLAGS, value);
  if (!value[0]) sb.fail("adapt_empty_range: ENABLE not restored by the corrected shadow");
  adapt_check_status(0, "adapt_empty_range corrected shadow");

  // An unmarked APPLY keeps the controller
  adapt_run_profile(0, ADAPT_BEST, 5, 5, "adapt_empty_range mid-window");
  earlier = adapt_state(0);
  adapt_apply(-1, 0);
  if (!adapt_same(adapt_state(0), earlier))
    sb.fail("adapt_empty_range: the model restarted an unmarked profile");
  adapt_check_status(0, "adapt_empty_range unmarked APPLY");

  // A short word counts and never fails. Its zero fill delays its verdict, so the next words
  // wait until it is in.
  words.delete();
  words.push_back(early_last_word(3, 0, 10));
  adapt_send_all(words);
  adapt_settle(ceil4(ADAPT_N) + 16);
  adapt_check_status(0, "adapt_empty_range short word");

  // Words of the enabled profile again
  words.delete();
  for (int i = 0; i < 20; i++) words.push_back(adapt_word(rng.range(0, 31), 0, ADAPT_BEST));
  adapt_send_all(words);
  adapt_settle();
  adapt_check_status(0, "adapt_empty_range end");
  wait_idle();
endtask

// Two profiles adapting from opposite bounds with interleaved words
task automatic test_adapt_two_profiles();
  adapt_cfg_t cfg;
  brc_word words[$];
  int sent;
  adapt_begin("adapt_two_profiles", 800000);
  cfg = adapt_cfg(1, 4, 0, 1, 0, 10);
  adapt_program(0, adapt_profile(0), cfg);
  adapt_program(1, adapt_profile(10), cfg);
  sent = 0;
  while (sent < 1200) begin
    words.delete();
    for (int i = 0; i < 100; i++)
      words.push_back(adapt_word(rng.range(0, 31), rng.range(0, 1), ADAPT_BEST));
    adapt_send_all(words);
    sent += words.size();
    adapt_settle();
    for (int p = 0; p < 2; p++)
      adapt_check_status(p, $sformatf("adapt_two_profiles after %0d words", sent));
  end
  $display("[%0d] adapt_two_profiles: profile 0 %0d steps, profile 1 %0d steps", tb_cycle,
           adapt.profile_steps[0], adapt.profile_steps[1]);
  if (adapt.profile_steps[0] == 0 || adapt.profile_steps[1] == 0)
    sb.fail("adapt_two_profiles: a profile never stepped");
  wait_idle();
endtask

// A window end of profile 0 against an APPLY. The controller takes the verdict of cycle v in
// cycle v + 1, so an APPLY in v restarts it first and the restarted controller counts the word,
// an APPLY in v + 1 meets the window end, and one in v + 2 follows the step.
task automatic adapt_step_case(bit marked, int offset);
  adapt_cfg_t cfg;
  brc_word w;
  brc_word words[$];
  longint verdict;
  int expected;
  string where;
  where = $sformatf("adapt_step_apply %s, APPLY at verdict + %0d", marked ? "marked" : "unmarked",
                    offset);

  // Every counted word is a window and every held window with a failure probes
  cfg = adapt_cfg(1, 0, 0, 0, 0, 10);
  adapt_program(0, adapt_profile(4), cfg);
  adapt_program(1, adapt_profile(4), cfg);

  // The shadow keeps threshold 4, so that a restart before the event counts the word
  if (marked) adapt_write_soft(0, 4);
  else adapt_write_soft(1, 4);

  w = failing_word(rng.range(0, 31), 0);
  adapt_send(w);
  verdict = w.t_last_in + verdict_delay(w.n, w.k);
  adapt_apply(verdict + offset);
  adapt_settle();

  // Only a marked profile whose APPLY meets or follows the window end ends at 4
  expected = (marked && offset >= 1) ? 4 : 5;
  if (adapt_state(0).tau != expected)
    sb.fail($sformatf("%s: the model has threshold %0d, expected %0d", where,
                      adapt_state(0).tau, expected));
  adapt_check_status(0, where);
  adapt_check_status(1, where);

  // The words behind it take the threshold of the outcome
  for (int i = 0; i < 6; i++) words.push_back(adapt_word(rng.range(0, 31), 0, ADAPT_BEST));
  adapt_send_all(words);
  adapt_settle();
  adapt_check_status(0, {where, ", words behind"});
  wait_idle();
endtask

// Word that fails at every threshold, with three correct symbols that are erased only above
// the given threshold
function automatic brc_word adapt_edge_word(int stream, int profile, int thresh);
  brc_word w;
  int hard[512];
  int rel[512];
  int weak_bit[512];
  int erased[512];
  int pos;
  int placed;
  w = failing_word(stream, profile);
  brc_model_metrics(w.n, 0, w.llr, hard, rel, weak_bit, erased);
  placed = 0;
  while (placed < 3) begin
    pos = rng.range(0, w.n - 1);
    if (hard[pos] != w.cw[pos] || rel[pos] <= thresh) continue;
    for (int b = 0; b < 2; b++) w.llr[10*pos+b] = stim.llr_for((w.cw[pos] >> b) & 1, thresh);
    rel[pos] = thresh;
    placed++;
  end
  stim.predict(w);
  return w;
endfunction

// A probe step, and a first beat one cycle before or in the cycle from which it is taken
task automatic adapt_step_edge(int shift);
  brc_word w;
  brc_word probe;
  longint verdict;
  longint target;
  string where;
  where = $sformatf("adapt_step_apply first beat at step offset %0d", shift);
  adapt_program(0, adapt_profile(4), adapt_cfg(1, 0, 0, 0, 0, 10));
  w = failing_word(rng.range(0, 31), 0);
  probe = adapt_edge_word(rng.range(0, 31), 0, 4);
  adapt_send(w);
  verdict = w.t_last_in + verdict_delay(w.n, w.k);
  target = verdict + ADAPT_STEP_OFFSET + shift;
  wait_edge(target - 1);
  adapt_send(probe);
  if (probe.t_first_in != target)
    sb.fail($sformatf("testbench: %s: first beat taken at %0d, not %0d", where, probe.t_first_in,
                      target));
  if (probe.prof.thresh != (shift < 0 ? 4 : 5))
    sb.fail($sformatf("%s: word %0d took threshold %0d in the model", where, probe.id,
                      probe.prof.thresh));
  adapt_settle();
  $display("[%0d] %s: word %0d took threshold %0d", tb_cycle, where, probe.id, probe.prof.thresh);
  adapt_check_status(0, where);
  wait_idle();
endtask

task automatic test_adapt_step_apply();
  adapt_begin("adapt_step_apply", 400000);
  for (int offset = 0; offset <= 2; offset++) begin
    adapt_step_case(1, offset);
    adapt_step_case(0, offset);
  end
  adapt_step_edge(-1);
  adapt_step_edge(0);
endtask

// Reset under adapting traffic with an APB read in the first cycle after it
task automatic adapt_reset_case(int addr, int expected, string what);
  brc_word words[$];
  longint done_edge;
  int rdata;
  bit error;
  adapt_program(0, adapt_profile(0), adapt_cfg(1, 3, 0, 1, 0, 10));
  for (int i = 0; i < 200; i++) words.push_back(adapt_word(rng.range(0, 31), 0, ADAPT_BEST));
  fork
    adapt_send_all(words);
  join_none
  while (adapt.profile_steps[0] < 2 && words[199].t_last_in < 0) @(posedge clk);
  wait_cycles(rng.range(1, 40));
  $display("[%0d] adapt_reset_mid: reset with %0d words in flight, threshold %0d", tb_cycle,
           sb.outstanding(), adapt_state(0).tau);

  // Reset, then a read set up in the first cycle after it
  @(negedge clk);
  #(HALF_PERIOD / 2);
  reg_reset_enter();
  reg_reset_release();
  adapt_shadow = stim.prof;
  apb_if.psel = 1'b1;
  apb_if.penable = 1'b0;
  apb_if.pwrite = 1'b0;
  apb_if.paddr = APB_ADDR_W'(addr);
  apb_if.pwdata = 0;
  apb_if.pstrb = 4'h0;
  @(negedge clk);
  apb_if.penable = 1'b1;
  do @(posedge clk); while (!apb_if.pready && tb_cycle - reg_reset_base < 50);
  done_edge = tb_cycle - reg_reset_base;
  rdata = int'(apb_if.prdata);
  error = apb_if.pslverr;
  @(negedge clk);
  apb.idle();
  if (done_edge != RESET_APB_DONE_EDGE || error || rdata != expected)
    sb.fail($sformatf(
            "adapt_reset_mid: first-cycle read of %s gave 0x%08h pslverr %0d at edge %0d, expected 0x%08h at edge %0d",
            what,
            rdata,
            error,
            done_edge,
            expected,
            RESET_APB_DONE_EDGE
            ));
  $display("[%0d] adapt_reset_mid: %s read 0x%08h in the first cycle after reset", tb_cycle, what,
           rdata);
  for (int p = 0; p < PROFILES; p++) adapt_check_status(p, "adapt_reset_mid after reset");
  for (int p = 0; p < PROFILES; p++)
    for (int active = 0; active < 2; active++) begin
      apb.read(adapt_prof_addr(active, p), rdata);
      if (rdata != ADAPT_PROF_RESET)
        sb.fail($sformatf("adapt_reset_mid: profile %0d %s PROF_ADAPT 0x%08h after reset", p,
                          active ? "active" : "shadow", rdata));
    end
endtask

task automatic test_adapt_reset_mid();
  brc_word words[$];
  adapt_begin("adapt_reset_mid", 600000);
  adapt_reset_case(adapt_prof_addr(0, 0), ADAPT_PROF_RESET, "shadow PROF_ADAPT of profile 0");
  adapt_reset_case(adapt_status_addr(0), ADAPT_STATUS_RESET, "ADAPT_STATUS of profile 0");

  // Reset profile 0 does not adapt: its words are not counted
  wait_input_ready();
  for (int i = 0; i < 12; i++) words.push_back(passing_word(rng.range(0, 31), 0));
  adapt_send_all(words);
  adapt_settle();
  adapt_check_status(0, "adapt_reset_mid reset profile");

  // Adaptation starts again from its programmed threshold
  adapt_program(0, adapt_profile(0), adapt_cfg(1, 3, 0, 1, 0, 10));
  adapt_run_profile(0, ADAPT_BEST, 120, 60, "adapt_reset_mid after reset");
  wait_idle();
endtask

// Every new register field
task automatic test_adapt_regs();
  int value;
  int pattern;
  adapt_cfg_t cfg;
  brc_word words[$];
  adapt_begin("adapt_regs", 200000);

  // Reset values
  apb.read(REG_ID, value);
  if (value != TB_ID_VALUE) sb.fail($sformatf("adapt_regs: ID 0x%08h", value));
  for (int p = 0; p < PROFILES; p++) begin
    for (int active = 0; active < 2; active++) begin
      apb.read(adapt_prof_addr(active, p), value);
      if (value != ADAPT_PROF_RESET)
        sb.fail($sformatf("adapt_regs: profile %0d %s PROF_ADAPT reset 0x%08h", p,
                          active ? "active" : "shadow", value));
    end
    apb.read(adapt_status_addr(p), value);
    if (value != ADAPT_STATUS_RESET)
      sb.fail($sformatf("adapt_regs: profile %0d ADAPT_STATUS reset 0x%08h", p, value));
    apb.read(adapt_fails_addr(p), value);
    if (value != 0) sb.fail($sformatf("adapt_regs: profile %0d ADAPT_FAILS reset 0x%08h", p, value));
  end

  // IRQ_ENABLE bit 8
  apb.write(REG_IRQ_ENABLE, 'hFFFF_FFFF);
  apb.read(REG_IRQ_ENABLE, value);
  if (value != 'h1FF) sb.fail($sformatf("adapt_regs: IRQ_ENABLE reads 0x%08h after all ones", value));
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_ADAPT_BOUND);
  apb.read(REG_IRQ_ENABLE, value);
  if (value != (1 << IRQ_ADAPT_BOUND))
    sb.fail($sformatf("adapt_regs: IRQ_ENABLE reads 0x%08h after bit 8", value));
  apb.write(REG_IRQ_ENABLE, 0);

  // Status registers are read-only, and the gaps around them are unmapped
  apb.write(adapt_status_addr(1), 'hFFFF_FFFF);
  apb.write(adapt_fails_addr(2), 'hFFFF_FFFF);
  for (int p = 0; p < PROFILES; p++) adapt_check_status(p, "adapt_regs after writes to status");
  apb.read('h034, value, 1);
  apb.read('h03C, value, 1);
  apb.read('h060, value, 1);

  // Shadow read back with the field mask, active unchanged until APPLY
  for (int p = 0; p < PROFILES; p++) begin
    pattern = int'(rng.next32());
    apb.write(adapt_prof_addr(0, p), pattern);
    apb.read(adapt_prof_addr(0, p), value);
    if (value != (pattern & ADAPT_PROF_MASK))
      sb.fail($sformatf("adapt_regs: profile %0d shadow PROF_ADAPT 0x%08h after writing 0x%08h", p,
                        value, pattern));
    apb.read(adapt_prof_addr(1, p), value);
    if (value != ADAPT_PROF_RESET)
      sb.fail($sformatf("adapt_regs: profile %0d active PROF_ADAPT 0x%08h earlier APPLY", p, value));
  end

  // WIN above 10 is refused
  cfg = adapt_cfg(0, 11, 2, 2, 0, 15);
  adapt_write_shadow(0, adapt_profile(2), cfg);
  for (int p = 1; p < PROFILES; p++) adapt_write_cfg(p, adapt_cfg_of(ADAPT_PROF_RESET));
  adapt_apply(-1, 1);
  apb.read(adapt_prof_addr(1, 0), value);
  if (value != ADAPT_PROF_RESET)
    sb.fail($sformatf("adapt_regs: active PROF_ADAPT 0x%08h after refusing WIN 11", value));

  // Every field applied, at TAU_MIN
  cfg = adapt_cfg(1, 2, 5, 'hA5, 2, 11);
  adapt_write_shadow(0, adapt_profile(2), cfg);
  adapt_apply();
  apb.read(adapt_prof_addr(1, 0), value);
  if (value != adapt_reg_of(cfg))
    sb.fail($sformatf("adapt_regs: active PROF_ADAPT 0x%08h, expected 0x%08h", value,
                      adapt_reg_of(cfg)));
  adapt_check_status(0, "adapt_regs applied at TAU_MIN");

  // Counted words move COUNT, FAILS and LAST
  words.push_back(failing_word(1, 0));
  for (int i = 0; i < 4; i++) words.push_back(adapt_word(rng.range(0, 31), 0, ADAPT_BEST));
  words.push_back(failing_word(2, 0));
  adapt_send_all(words);
  adapt_settle();
  adapt_check_status(0, "adapt_regs after six words");
  wait_idle();
endtask

`BRC_TB_TEST("adapt_apply_own_wait", test_adapt_apply_own_wait())
