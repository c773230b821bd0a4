// Deadlines of profiles that differ

localparam int DLMIX_N = 458;
localparam int DLMIX_K = 410;
localparam int DLMIX_GUARD = 600;
localparam int DLMIX_SHORT = 2000;
localparam int DLMIX_LONG = 12000;
localparam int DLMIX_REPORT_LONG = 8754;
localparam int DLMIX_JOB_ERRORS = 40;

// Cycle in which the scenario's APPLY was written
longint dlmix_apply_write = -1;

// How a scenario sets up the short-deadline profile 1
typedef enum int {
  DLMIX_SHORT_SOFT,
  DLMIX_SHORT_HARD,
  DLMIX_SHORT_OFF,
  DLMIX_SHORT_UNUSED
} dlmix_short_e;

// APPLY of a scenario, written while the words are sent
typedef enum int {
  DLMIX_APPLY_NONE,
  DLMIX_APPLY_OWN,
  DLMIX_APPLY_ENABLE
} dlmix_apply_e;

// Output beats of the words that have joined and not started on the output at cycle t, as the
// ports show them
function automatic int dlmix_unsent(brc_word words[$], longint t);
  int beats;
  beats = 0;
  foreach (words[i]) begin
    if (words[i].t_last_in < 0 || words[i].t_last_in > t) continue;
    if (words[i].out != null && words[i].out.t_first <= t) continue;
    beats += out_beats(words[i]);
  end
  return beats;
endfunction

// Backlog limit of an active set from its DL_min, largest out(w) and largest EXPIRE_GUARD
localparam int DLMIX_MARGIN = 32;

function automatic int dlmix_limit(int dl_min, int out_max, int guard_max);
  int limit;
  limit = dl_min - out_max - guard_max - DLMIX_MARGIN;
  return (limit < 0) ? 0 : limit;
endfunction

// Soft job that no test vector decodes, so that it runs every vector
function automatic brc_word dlmix_job(int stream, int profile);
  brc_word w;
  w = make_word(stream, profile, DLMIX_JOB_ERRORS, 0);
  w.soft_need = SOFT_ANY;
  return w;
endfunction

function automatic brc_word dlmix_easy(int stream, int profile);
  return make_word(stream, profile, rng.range(0, 2), 0);
endfunction

task automatic dlmix_begin(string name, int long_deadline, dlmix_short_e short_mode);
  max_cycles = 400000;
  soft_profile(0, DLMIX_N, DLMIX_K, 10, long_deadline, DLMIX_GUARD, 0);
  case (short_mode)
    DLMIX_SHORT_SOFT: soft_profile(1, DLMIX_N, DLMIX_K, 10, DLMIX_SHORT, DLMIX_GUARD, 0);
    DLMIX_SHORT_HARD: hard_profile(1, DLMIX_N, DLMIX_K, DLMIX_SHORT, DLMIX_GUARD, 0);
    DLMIX_SHORT_OFF: hard_profile(1, DLMIX_N, DLMIX_K, DLMIX_SHORT, DLMIX_GUARD, 0, 0);
    default: ;
  endcase
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  sb.clear_soft();
  dlmix_apply_write = -1;
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  apb.write(REG_IRQ_STATUS, 32'h1FF);
  wait_input_ready();
  $display("[%0d] %s: profile 0 DEADLINE %0d, profile 1 DEADLINE %0d %s, %0d soft engines",
           tb_cycle, name, long_deadline, DLMIX_SHORT, short_mode.name(), SOFT_ENGINES);
endtask

// Words past their deadline, the worst of them, and the soft outcomes
function automatic void dlmix_report(string name, brc_word words[$]);
  int late;
  int worst;
  int admitted;
  brc_word worst_word;
  late = 0;
  worst = 0;
  worst_word = null;
  foreach (words[i]) begin
    if (words[i].t_last_out < 0 || words[i].window < 0) continue;
    if (words[i].latency <= words[i].window) continue;
    late++;
    if (words[i].latency - words[i].window > worst) begin
      worst = words[i].latency - words[i].window;
      worst_word = words[i];
    end
  end
  admitted = sb.soft_corrected + sb.soft_failed + sb.soft_expired + sb.soft_integrity;
  $display("%s: %0d words, %s", name, words.size(), sb.soft_summary());
  $display("%s: admitted %0d, corrected %0d, refused %0d, expired %0d", name, admitted,
           sb.soft_corrected, sb.soft_not_admitted, sb.soft_expired);
  if (worst_word == null)
    $display("%s: no word past its deadline", name);
  else
    $display(
        "%s: %0d words past their deadline, the worst %0d cycles late: %s, last input beat %0d, deadline %0d, last output beat %0d",
        name, late, worst, worst_word.describe(), worst_word.t_last_in,
        worst_word.t_last_in + worst_word.window, worst_word.t_last_out);
endfunction

// APPLY that the scenario writes once a word's last beat is in, and its effect from irq_o

task automatic dlmix_write_apply_after(brc_word w);
  while (w.t_last_in < 0) @(posedge clk);
  apb.write(REG_CTRL, 1);
  dlmix_apply_write = apb.last_access;
  $display("[%0d] APPLY written at %0d", tb_cycle, dlmix_apply_write);
endtask

// Wait of the last APPLY against the backlog that it waits for. limit is formed from the new
// set. The wait must end within a word, the settle count and the reading lags of the first
// cycle at which the ports show the unsent beats inside limit, and it must not end before the
// ports show them within limit plus one word in progress.
localparam int DLMIX_WAIT_LAG = 200;

function automatic void dlmix_check_wait(string name, brc_word words[$], int limit);
  longint effect;
  longint fits;
  int at_effect;
  effect = adapt.last_wait_end;
  if (dlmix_apply_write < 0 || effect < dlmix_apply_write) begin
    sb.fail($sformatf("%s: APPLY written at %0d never took effect", name, dlmix_apply_write));
    return;
  end
  fits = -1;
  for (longint t = dlmix_apply_write; t <= effect + DLMIX_WAIT_LAG && fits < 0; t++)
    if (dlmix_unsent(words, t) <= limit) fits = t;
  at_effect = dlmix_unsent(words, effect);
  $display(
      "%s: APPLY written at %0d, in effect at %0d (%s), waited %0d cycles; unsent beats %0d at the write, %0d at the effect, limit %0d first met at %0d",
      name, dlmix_apply_write, effect, adapt.last_wait_exact ? "from irq_o" : "bounded by a read",
      effect - dlmix_apply_write, dlmix_unsent(words, dlmix_apply_write), at_effect, limit, fits);
  if (!adapt.last_wait_exact)
    sb.fail($sformatf("%s: testbench: the APPLY's cycle was not taken from irq_o", name));
  if (fits >= 0 && effect > fits + DLMIX_WAIT_LAG)
    sb.fail($sformatf(
            "%s: APPLY took effect at %0d, %0d cycles after the unsent beats fell to %0d at %0d",
            name, effect, effect - fits, limit, fits));
  if (at_effect > limit + ceil_div(DLMIX_K, 4) + DLMIX_MARGIN)
    sb.fail($sformatf(
            "%s: APPLY took effect at %0d with %0d output beats unsent, limit %0d",
            name, effect, at_effect, limit));
endfunction

// ------------------------------------------------------------------------
// The fault report's case: two soft jobs that run every vector hold streams 1 and 2, 46 words
// follow on streams 1, 2 and 5, then 60 short-deadline words on streams 6 to 25

task automatic dlmix_report_case(string name, int long_deadline, dlmix_short_e short_mode,
                                 dlmix_apply_e apply_mode);
  brc_word words[$];
  int short_profile;
  int held_streams[3] = '{1, 2, 5};

  dlmix_begin(name, long_deadline, short_mode);
  short_profile = (short_mode == DLMIX_SHORT_UNUSED) ? 0 : 1;

  // Build the words; an APPLY of profile 0's DEADLINE moves no expected data
  words.push_back(dlmix_job(1, 0));
  words.push_back(dlmix_job(2, 0));
  for (int i = 0; i < 46; i++) words.push_back(dlmix_easy(held_streams[i%3], 0));
  for (int i = 0; i < 60; i++) words.push_back(dlmix_easy(6 + i % 20, short_profile));
  if (apply_mode == DLMIX_APPLY_OWN)
    apb.write(REG_SHADOW + PROF_DEADLINE, DLMIX_SHORT);
  if (apply_mode == DLMIX_APPLY_ENABLE)
    apb.write(REG_SHADOW + REG_PROFILE_STRIDE + PROF_FLAGS, flags_reg(stim.prof[0]));

  // Send them back to back, with the APPLY once the 46 words are in
  fork
    send_all(words);
    if (apply_mode != DLMIX_APPLY_NONE) dlmix_write_apply_after(words[47]);
  join
  drain(40000);
  if (!back_to_back(name, words)) return;
  dlmix_report(name, words);
  if (apply_mode != DLMIX_APPLY_NONE)
    dlmix_check_wait(name, words, dlmix_limit(DLMIX_SHORT, ceil_div(DLMIX_K, 4), DLMIX_GUARD));
endtask

task automatic test_dlmix_report_soft();
  dlmix_report_case("dlmix_report_soft", DLMIX_REPORT_LONG, DLMIX_SHORT_SOFT, DLMIX_APPLY_NONE);
endtask

task automatic test_dlmix_report_hard();
  dlmix_report_case("dlmix_report_hard", DLMIX_REPORT_LONG, DLMIX_SHORT_HARD, DLMIX_APPLY_NONE);
endtask

task automatic test_dlmix_report_off();
  dlmix_report_case("dlmix_report_off", DLMIX_REPORT_LONG, DLMIX_SHORT_OFF, DLMIX_APPLY_NONE);
endtask

task automatic test_dlmix_report_apply();
  dlmix_report_case("dlmix_report_apply", DLMIX_REPORT_LONG, DLMIX_SHORT_UNUSED, DLMIX_APPLY_OWN);
endtask

// ------------------------------------------------------------------------
// A held backlog of long-deadline words, then short-deadline words at line rate
//
// Soft jobs that run every vector hold streams 1 and 2 (stream 1 alone with one engine, where a
// second job would wait and be refused). Long words follow on the held streams and on the
// streams in flow. Then come the words of profile short_profile on streams 6 and up, and on
// the streams in short_also.

typedef struct {
  string name;
  int long_deadline;
  int long_guard;
  dlmix_short_e short_mode;
  int held_words;
  int flow_streams[$];
  int short_words;
  int short_also[$];
  dlmix_apply_e apply_mode;
  bit apply_at_release;
  int apply_after;
} dlmix_case_t;

function automatic dlmix_case_t dlmix_case(string name, int long_deadline, dlmix_short_e short_mode);
  dlmix_case_t c;
  c.name = name;
  c.long_deadline = long_deadline;
  c.long_guard = DLMIX_GUARD;
  c.short_mode = short_mode;
  c.held_words = 46;
  c.flow_streams = '{};
  c.short_words = 100;
  c.short_also = '{};
  c.apply_mode = DLMIX_APPLY_NONE;
  c.apply_at_release = 0;
  c.apply_after = -1;
  return c;
endfunction

// Streams of the long words in turn: the held ones, then those in flow
function automatic void dlmix_long_streams(dlmix_case_t c, ref int streams[$]);
  streams = '{1};
  if (SOFT_ENGINES > 1) streams.push_back(2);
  foreach (c.flow_streams[i]) streams.push_back(c.flow_streams[i]);
endfunction

// Short-deadline words while an APPLY may wait: long words at line rate up to a cap, then an
// idle input, then the short words once irq_o has dated the APPLY
task automatic dlmix_send_after_apply(dlmix_case_t c, int short_profile,
                                      brc_tb_profile_t next[PROFILES], ref brc_word words[$]);
  brc_word w;
  int sent;
  int waiting;
  int rotation[$];
  rotation = c.short_also;
  for (int s = 6; rotation.size() < 20; s++) rotation.push_back(s);
  waiting = 0;
  while (adapt.apply_pending && waiting < 40) begin
    w = dlmix_easy(rotation[waiting%rotation.size()], 0);
    words.push_back(w);
    det.send(w);
    waiting++;
  end
  while (adapt.apply_pending && tb_cycle - dlmix_apply_write < 60000) @(posedge clk);
  if (adapt.apply_pending) sb.fail($sformatf("%s: APPLY still pending", c.name));
  foreach (next[p]) stim.prof[p] = active_of(next[p]);
  $display("[%0d] %s: %0d long words sent while the APPLY was pending", tb_cycle, c.name, waiting);
  for (sent = 0; sent < c.short_words; sent++) begin
    w = dlmix_easy(rotation[sent%rotation.size()], short_profile);
    words.push_back(w);
    det.send(w);
  end
endtask

task automatic dlmix_held_case(dlmix_case_t c);
  brc_word words[$];
  brc_word held[$];
  brc_word jobs[$];
  int long_streams[$];
  int rotation[$];
  int short_profile;
  brc_tb_profile_t next[PROFILES];

  dlmix_begin(c.name, c.long_deadline, c.short_mode);
  if (c.long_guard != DLMIX_GUARD)
    soft_profile(0, DLMIX_N, DLMIX_K, 10, c.long_deadline, c.long_guard, 0);
  short_profile = (c.short_mode == DLMIX_SHORT_UNUSED) ? 0 : 1;
  dlmix_long_streams(c, long_streams);

  // Jobs, then the long words
  jobs.push_back(dlmix_job(1, 0));
  if (SOFT_ENGINES > 1) jobs.push_back(dlmix_job(2, 0));
  foreach (jobs[i]) words.push_back(jobs[i]);
  for (int i = 0; i < c.held_words; i++) words.push_back(dlmix_easy(long_streams[i%long_streams.size()], 0));
  $display("[%0d] %s: %0d jobs, %0d long words on %0d streams, EXPIRE_GUARD %0d", tb_cycle, c.name,
           jobs.size(), c.held_words, long_streams.size(), c.long_guard);

  // Shadows of the APPLY: profile 0 with DEADLINE 2,000, or profile 1 enabled with it and
  // without soft decoding
  next = stim.prof;
  if (c.apply_mode == DLMIX_APPLY_OWN) next[0].deadline = DLMIX_SHORT;
  if (c.apply_mode == DLMIX_APPLY_ENABLE) begin
    next[1] = stim.prof[0];
    next[1].deadline = DLMIX_SHORT;
    next[1].guard = DLMIX_GUARD;
    next[1].soft_en = 0;
  end
  if (c.apply_mode != DLMIX_APPLY_NONE) begin
    write_shadow(0, next[0]);
    write_shadow(1, next[1]);
  end

  if (c.apply_mode == DLMIX_APPLY_NONE) begin
    rotation = c.short_also;
    for (int s = 6; rotation.size() < 20; s++) rotation.push_back(s);
    for (int i = 0; i < c.short_words; i++)
      words.push_back(dlmix_easy(rotation[i%rotation.size()], short_profile));
    send_all(words);
  end else if (c.apply_at_release) begin
    // APPLY once stream 1 is released
    send_all(words);
    while (jobs[0].out == null && tb_cycle - jobs[0].t_last_in < 20000) @(posedge clk);
    $display("[%0d] %s: stream 1 released, %0d output beats unsent", tb_cycle, c.name,
             dlmix_unsent(words, tb_cycle));
    dlmix_write_apply_after(words[words.size()-1]);
    dlmix_send_after_apply(c, short_profile, next, words);
  end else begin
    // APPLY while the jobs are pending, after the given word
    fork
      send_all(words);
      dlmix_write_apply_after(words[c.apply_after]);
    join
    dlmix_send_after_apply(c, short_profile, next, words);
  end
  drain(60000);
  dlmix_report(c.name, words);
  if (c.apply_mode != DLMIX_APPLY_NONE)
    dlmix_check_wait(c.name, words, dlmix_limit(DLMIX_SHORT, ceil_div(DLMIX_K, 4), c.long_guard));
endtask

// DR-39: a job of the 12,000 profile at its limit with stream 1's backlog ahead of it, then
// words of the 2,000 profile. EXPIRE_GUARD 4,000 admits the job of stream 2 with little room,
// so that stream 1's backlog brings it to its limit before it ends.
task automatic test_dlmix_dr39();
  dlmix_case_t c;
  c = dlmix_case("dlmix_dr39", DLMIX_LONG, DLMIX_SHORT_SOFT);
  c.long_guard = 4000;
  dlmix_held_case(c);
endtask

// DR-40: short-deadline words also join stream 3, which holds long words behind the released
// backlogs of streams 1 and 2
task automatic test_dlmix_dr40();
  dlmix_case_t c;
  c = dlmix_case("dlmix_dr40", DLMIX_LONG, DLMIX_SHORT_HARD);
  c.flow_streams = '{3};
  c.short_also = '{3};
  dlmix_held_case(c);
endtask

// DR-41: APPLYs that lower DL_min with released words waiting and with jobs pending
task automatic test_dlmix_dr41_released();
  dlmix_case_t c;
  c = dlmix_case("dlmix_dr41_released", DLMIX_LONG, DLMIX_SHORT_UNUSED);
  c.apply_mode = DLMIX_APPLY_ENABLE;
  c.apply_at_release = 1;
  dlmix_held_case(c);
endtask

task automatic test_dlmix_dr41_pending();
  dlmix_case_t c;
  c = dlmix_case("dlmix_dr41_pending", DLMIX_LONG, DLMIX_SHORT_UNUSED);
  c.apply_mode = DLMIX_APPLY_ENABLE;
  c.apply_after = 32;
  dlmix_held_case(c);
endtask

task automatic test_dlmix_dr41_own();
  dlmix_case_t c;
  c = dlmix_case("dlmix_dr41_own", DLMIX_LONG, DLMIX_SHORT_UNUSED);
  c.apply_mode = DLMIX_APPLY_OWN;
  c.apply_at_release = 1;
  dlmix_held_case(c);
endtask

// DR-44: words of the disabled 2,000 profile beside the held jobs of the 12,000 profile
task automatic test_dlmix_dr44();
  dlmix_case_t c;
  c = dlmix_case("dlmix_dr44", DLMIX_LONG, DLMIX_SHORT_OFF);
  dlmix_held_case(c);
endtask

// ------------------------------------------------------------------------
// Deadline run over 32 streams with two enabled profiles, 12,000 with soft decoding and 2,000
// without, about 6% of the words failing the hard verdict

task automatic test_dlmix_run32();
  brc_word words[$];
  brc_word round[$];
  int count;
  int failed;
  int profile;

  count = 320;
  void'($value$plusargs("words=%d", count));
  dlmix_begin("dlmix_run32", DLMIX_LONG, DLMIX_SHORT_HARD);
  soft_profile(0, DLMIX_N, DLMIX_K, 10, DLMIX_LONG, soft_guard_min(DLMIX_N),
               soft_budget_min(DLMIX_N, DLMIX_K, 10));
  failed = 0;
  while (words.size() < count) begin
    round.delete();
    for (int s = 0; s < STREAMS; s++) begin
      brc_word w;
      int kind;
      profile = rng.chance(50) ? 1 : 0;
      kind = rng.range(0, 99);
      if (kind >= 6) w = passing_word(s, profile);
      else if (profile == 1) w = failing_word(s, profile);
      else if (kind < 3) w = channel_failure(s, profile, MODEL_CHANNEL_AWGN);
      else w = channel_failure(s, profile, MODEL_CHANNEL_BURST);
      if (w.exp_outcome == OUTCOME_UNCORRECTABLE) failed++;
      round.push_back(w);
    end
    shuffle_words(round);
    foreach (round[i]) if (words.size() < count) words.push_back(round[i]);
  end
  $display("[%0d] dlmix_run32: %0d words over 32 streams, %0d fail hard decoding (%0.1f%%)",
           tb_cycle, words.size(), failed, 100.0 * failed / words.size());
  det.random_tail_user = 1;
  send_all(words);
  drain(60000);
  report_distribution("dlmix_run32", words);
  dlmix_report("dlmix_run32", words);
endtask

`BRC_TB_TEST("dlmix_report_soft", test_dlmix_report_soft())
`BRC_TB_TEST("dlmix_report_hard", test_dlmix_report_hard())
`BRC_TB_TEST("dlmix_report_off", test_dlmix_report_off())
`BRC_TB_TEST("dlmix_report_apply", test_dlmix_report_apply())
`BRC_TB_TEST("dlmix_dr39", test_dlmix_dr39())
`BRC_TB_TEST("dlmix_dr40", test_dlmix_dr40())
`BRC_TB_TEST("dlmix_dr41_released", test_dlmix_dr41_released())
`BRC_TB_TEST("dlmix_dr41_pending", test_dlmix_dr41_pending())
`BRC_TB_TEST("dlmix_dr41_own", test_dlmix_dr41_own())
`BRC_TB_TEST("dlmix_dr44", test_dlmix_dr44())
`BRC_TB_TEST("dlmix_run32", test_dlmix_run32())
