// Second soft engine scenarios

localparam int ENGINE_REQUIRED_LATENCY = 8500;
localparam int ENGINE_REQUIRED_INTERVAL = 5100;

// A word held behind a finished one starts on the output within this many cycles of the
// other's last beat
localparam int ENGINE_RELEASE_SLACK = 16;

// ------------------------------------------------------------------------
// Commit ports and aborts inside the block. These feed cover points and printed figures
// only, never an expected value.

bit engine_watch = 1'b0;
longint engine_abort_at[$];
longint engine_commit_begin[brc_soft_pkg::SOFT_ENGINES_MAX][$];
int engine_commit_overlap = 0;
int engine_abort_beside_commit = 0;

// Widen both to two engines, so that the builds with one engine or none read zero for the second
logic [1:0] engine_commit_write;
logic [1:0] engine_commit_write_q;
logic [1:0] engine_abort;
// A gate-level build has no unit boundaries to reach, and the file list of the RTL builds
// marks them with the store read path's name
`ifdef BRC_TB_COMMIT_RDATA
assign engine_commit_write = 2'(dut.u_obuf.cm_wr_valid_i);
assign engine_abort = 2'(dut.u_sched.abort_valid_o);
`else
assign engine_commit_write = '0;
assign engine_abort = '0;
`endif

c_engine_commits_same_cycle :
cover property (@(posedge clk) disable iff (!rst_n) engine_commit_write == 2'b11);

c_engine_abort_beside_commit :
cover property (@(posedge clk) disable iff (!rst_n)
    (engine_abort[0] && engine_commit_write[1]) || (engine_abort[1] && engine_commit_write[0]));

always @(posedge clk) begin
  engine_commit_write_q <= engine_commit_write;
  if (engine_watch && rst_n === 1'b1) begin
    if (engine_abort != '0) engine_abort_at.push_back(tb_cycle);
    if (engine_commit_write == 2'b11) engine_commit_overlap++;
    if ((engine_abort[0] && engine_commit_write[1]) || (engine_abort[1] && engine_commit_write[0]))
      engine_abort_beside_commit++;
    for (int e = 0; e < 2; e++)
    if (engine_commit_write[e] && engine_commit_write_q[e] !== 1'b1)
      engine_commit_begin[e].push_back(tb_cycle);
  end
end

function automatic void engine_watch_clear();
  engine_abort_at.delete();
  foreach (engine_commit_begin[e]) engine_commit_begin[e].delete();
  engine_commit_overlap = 0;
  engine_abort_beside_commit = 0;
endfunction

function automatic string engine_cycles(longint cycles[$]);
  string line;
  if (cycles.size() == 0) return "none";
  line = $sformatf("%0d", cycles[0]);
  for (int i = 1; i < cycles.size(); i++) line = {line, $sformatf(" %0d", cycles[i])};
  return line;
endfunction

function automatic string engine_watch_line();
  string line;
  line = $sformatf("aborts at %s", engine_cycles(engine_abort_at));
  for (int e = 0; e < SOFT_ENGINES; e++)
  line = {
    line, $sformatf(", engine %0d commits from %s", e, engine_cycles(engine_commit_begin[e]))
  };
  return line;
endfunction

// ------------------------------------------------------------------------
// Soft-path bounds of a job of its own code, eta and rho

function automatic int engine_points(int n, int k, int rho);
  return n - k - rho;
endfunction

// Length of one backward-forward iteration, d
function automatic int engine_step(int n, int k, int rho);
  return ceil_div(engine_points(n, k, rho) + 2, 2) + 4;
endfunction

// Root counter pace
function automatic int engine_pace(int n);
  return ceil_div(n, 18);
endfunction

function automatic int engine_group(int n, int k, int eta, int rho);
  int group;
  group = (1 << brc_model_eta_job(n, k, eta, rho)) / P;
  return (group < 1) ? 1 : group;
endfunction

// Interval bound J: the first vector's forward pass at least its bound F, every iteration at
// the larger of d and the root counter's pace
function automatic int engine_interval_bound(int n, int k, int eta, int rho);
  int points;
  int cost;
  int first;
  points = engine_points(n, k, rho);
  cost   = engine_step(n, k, rho);
  if (engine_pace(n) > cost) cost = engine_pace(n);
  first = (points + 2) * (points + 2) / 4 + 4 * points + 31;
  if (points * cost > first) first = points * cost;
  return first + (engine_group(n, k, eta, rho) - 1) * cost + 25;
endfunction

// Decision bound D
function automatic int engine_decision_bound(int n, int k, int eta, int rho);
  return engine_interval_bound(n, k, eta, rho) - 9 + engine_pace(n);
endfunction

// Correction and commit C
function automatic int engine_corr_bound(int n, int k, int rho);
  return brc_model_corr_latency(n, k, rho) + 4;
endfunction

// Selection and re-encoding charge R + (n - k) + 1,024
function automatic int engine_prep_charge(int n, int k);
  return ceil4(n) + (n - k) + 1024;
endfunction

// Run time S charged from the start in the interpolators
function automatic int engine_run_charge(int n, int k, int eta, int rho, int budget);
  int bound;
  bound = engine_decision_bound(n, k, eta, rho) + engine_corr_bound(n, k, rho);
  return (budget > bound) ? budget : bound;
endfunction

// Recommended EXPIRE_GUARD minimum for the build's engine count
function automatic int engine_guard(int n);
  return ceil4(n) + ((SOFT_ENGINES > 1) ? 172 : 169);
endfunction

// Cycles from the last input beat to the admission decision: the verdict, then the fifth cycle
function automatic int engine_decision_delay(int n, int k);
  return verdict_delay(n, k) + 5;
endfunction

function automatic int engine_out_beats(brc_word w);
  return ceil_div(w.prof.out_parity ? w.n : w.k, 4);
endfunction

// Interpolator start to the decision, and the whole soft latency on an idle engine
function automatic int engine_t_int(int n, int k, int eta, int rho);
  return brc_model_interp_latency(n, k, brc_model_eta_job(n, k, eta, rho), rho, P);
endfunction

function automatic int engine_t_soft(brc_word w);
  return brc_model_soft_latency_out(w.n, w.k, brc_model_eta_job(w.n, w.k, w.prof.eta, w.exp_rho),
                                    w.exp_rho, P, w.prof.out_parity);
endfunction

// ------------------------------------------------------------------------
// Profiles, words and records

task automatic engine_profile(int profile, int n, int k, int eta, int deadline, int guard,
                              int budget, bit soft_en = 1, bit retain = 0);
  brc_tb_profile_t prof;
  prof = tb_profile_of(PROFILE_RESET0);
  prof.n = n;
  prof.k = k;
  prof.eta = eta;
  prof.deadline = deadline;
  prof.guard = guard;
  prof.budget = budget;
  prof.enable = 1;
  prof.soft_en = soft_en;
  prof.retain = retain;
  prof.out_parity = 0;
  program_profile(profile, prof);
endtask

// Word with the codeword and LLRs of another, on its own stream, profile and tag
function automatic brc_word engine_clone(brc_word source, int stream, int profile);
  brc_word w;
  w = stim.new_word(stream, profile);
  w.cw = source.cw;
  w.cw_is_codeword = source.cw_is_codeword;
  w.llr = source.llr;
  w.inj_errors = source.inj_errors;
  w.inj_erasures = source.inj_erasures;
  stim.predict(w);
  return w;
endfunction

function automatic brc_word engine_soft_word(int stream, int profile, int index, int erasures,
                                             brc_soft_need_e need);
  brc_word w;
  w = soft_word_at(stream, profile, index, erasures);
  w.soft_need = need;
  return w;
endfunction

// Word with the given erasures that the model decodes at some index above 0, trying the highest
// indices first
function automatic brc_word engine_erased_word(int stream, int profile, int erasures,
                                               brc_soft_need_e need);
  brc_word w;
  int top;
  top = (1 << brc_model_eta_job(stim.prof[profile].n, stim.prof[profile].k, stim.prof[profile].eta,
                                erasures)) - 1;
  if (top < 1) top = 1;
  for (int attempt = 0; attempt < 64; attempt++) begin
    int index;
    index = top - (attempt / 4) % top;
    w = soft_word(stream, profile, index ^ (index >> 1), erasures);
    if (!w.soft_possible) continue;
    w.soft_model();
    if (w.soft_rc == 1 && w.soft_tv > 0) begin
      w.soft_need = need;
      return w;
    end
  end
  sb.fail($sformatf("testbench: no word with %0d erasures that the model decodes", erasures));
  w.soft_need = need;
  return w;
endfunction

// Send a word so that its last beat is accepted at the given edge, unless the input stalls
task automatic engine_send_last_at(brc_word w, longint last_edge);
  int beats;
  beats = ceil4(w.n);
  if (tb_cycle > last_edge - beats)
    $display(
        "[%0d] engine: word %0d placed late, its last beat was wanted at %0d",
        tb_cycle,
        w.id,
        last_edge
    );
  send_at(w, last_edge - beats);
endtask

// Engine of each word, from its completion record
int engine_of[int];

// Pop every record held, compare it with its word and keep its engine bit
task automatic engine_pop_records(string where);
  int status;
  int held;
  int found;
  brc_record_t record;
  brc_word w;

  apb.read(REG_REC_STATUS, status);
  held = status & 'hFF;
  if (((status >> 16) & 'hFFFF) != 0)
    sb.fail($sformatf("%s: %0d records dropped", where, (status >> 16) & 'hFFFF));
  for (int r = 0; r < held; r++) begin
    read_record(record);
    apb.write(REG_REC_POP, 1);
    found = -1;
    for (int i = sb.done.size() - 1; i >= 0 && found < 0; i--)
    if (sb.done[i].stream == int'(record.stream) && sb.done[i].tag == int'(record.tag)) found = i;
    if (found < 0) begin
      sb.fail(
          $sformatf(
          "%s: record for stream %0d tag 0x%04h matches no word", where, record.stream, record.tag
          ));
      continue;
    end
    w = sb.done[found];
    check_record(record, w);
    if (!w.exp_soft && record.soft_engine != 0)
      sb.fail($sformatf(
              "%s: %s: record engine %0d for a word not admitted",
              where,
              w.describe(),
              record.soft_engine
              ));
    if (w.exp_soft && int'(record.soft_engine) >= SOFT_ENGINES)
      sb.fail($sformatf(
              "%s: %s: record engine %0d in a build with %0d engines",
              where,
              w.describe(),
              record.soft_engine,
              SOFT_ENGINES
              ));
    engine_of[w.id] = int'(record.soft_engine);
  end
endtask

function automatic int engine_bound(brc_word w);
  if (!engine_of.exists(w.id)) begin
    sb.fail($sformatf("%s: no completion record read", w.describe()));
    return -1;
  end
  return engine_of[w.id];
endfunction

// Require the engine a job was bound to, in builds with more than one engine
function automatic void engine_expect(brc_word w, int engine, string why);
  int seen;
  if (SOFT_ENGINES < 2) return;
  seen = engine_bound(w);
  if (seen >= 0 && seen != engine)
    sb.fail($sformatf("%s: bound to engine %0d, expected %0d (%s)", w.describe(), seen, engine, why
            ));
endfunction

function automatic string engine_line(brc_word w);
  return $sformatf("%s, engine %0d", soft_line(w), engine_of.exists(w.id) ? engine_of[w.id] : -1);
endfunction

// Wait until the count of soft results moves, or give up
task automatic engine_wait_result(int limit, output bit seen);
  int done;
  longint from;
  done = sb.soft_corrected + sb.soft_failed + sb.soft_expired;
  from = tb_cycle;
  while (sb.soft_corrected + sb.soft_failed + sb.soft_expired == done && tb_cycle - from < limit)
    @(posedge clk);
  seen = sb.soft_corrected + sb.soft_failed + sb.soft_expired != done;
endtask

// Read SLOT_STATE of every combine slot and require the given state
task automatic engine_slots_are(int state, string where);
  int value;
  for (int s = 0; s < SLOT_COUNT; s++) begin
    apb.read(slot_reg_addr(s, SLOT_REG_STATE), value);
    if ((value & 'h3) != state)
      sb.fail($sformatf(
              "%s: SLOT_STATE %0d reads 0x%08h, expected state %0d", where, s, value, state));
  end
endtask

// ------------------------------------------------------------------------
// Scenarios

// Saturated soft queue of worst (458, 410) words: each result lets one more word in, so that
// every engine always has a job waiting. The engines start half an interval apart, so that
// their results do not meet on the output.
task automatic test_engine_saturate();
  brc_word words[$];
  longint finish[brc_soft_pkg::SOFT_ENGINES_MAX][$];
  longint all_finish[$];
  int interval_spec;
  int jobs;
  int next;
  int worst[brc_soft_pkg::SOFT_ENGINES_MAX];
  int worst_all;
  real mean_all;
  real mean_required;
  bit seen;

  max_cycles = 400000;
  jobs = 5 * SOFT_ENGINES + 2;
  void'($value$plusargs("jobs=%d", jobs));
  interval_spec = brc_model_interp_occupancy(458, 410, 10, 0, P) + 25;
  engine_profile(0, 458, 410, 10, 60000, engine_guard(458), 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.clear_soft();
  engine_of.delete();
  for (int i = 0; i < jobs; i++)
    words.push_back(engine_soft_word(i % STREAMS, 0, 1023 - rng.range(0, 60), 0, SOFT_RESULT));
  $display("[%0d] engine_saturate: %0d worst words on %0d engines, I + 25 = %0d", tb_cycle, jobs,
           SOFT_ENGINES, interval_spec);

  // Start the engines half an interval apart, then fill the queue
  send_all(words[0:0]);
  if (SOFT_ENGINES > 1) wait_cycles(interval_spec / 2);
  next = (SOFT_ENGINES > 1) ? 5 : 4;
  send_all(words[1:next-1]);
  while (next < jobs) begin
    engine_wait_result(4 * ENGINE_REQUIRED_LATENCY, seen);
    if (!seen) begin
      sb.fail("engine_saturate: no soft result for too long");
      break;
    end
    send_all('{words[next]});
    $display("[%0d] engine_saturate: word %0d sent after a result, %s", tb_cycle, next,
             sb.soft_summary());
    next++;
    engine_pop_records("engine_saturate");
  end
  drain(60000);
  engine_pop_records("engine_saturate");

  // Results by the engine that each record names
  foreach (words[i]) begin
    int engine;
    if (words[i].t_last_out < 0 || words[i].exp_outcome != OUTCOME_CORRECTED) continue;
    engine = engine_bound(words[i]);
    if (engine < 0) continue;
    finish[engine].push_back(words[i].t_last_out);
    all_finish.push_back(words[i].t_last_out);
  end
  if (all_finish.size() != jobs)
    sb.fail($sformatf("engine_saturate: %0d of %0d words soft corrected", all_finish.size(), jobs));

  for (int e = 0; e < SOFT_ENGINES; e++) begin
    finish[e].sort();
    worst[e] = 0;
    for (int i = 1; i < finish[e].size(); i++)
    if (finish[e][i] - finish[e][i-1] > worst[e]) worst[e] = int'(finish[e][i] - finish[e][i-1]);
    $display(
        "engine_saturate: engine %0d: %0d results, worst spacing %0d (I + 25 = %0d, required %0d)",
        e, finish[e].size(), worst[e], interval_spec, ENGINE_REQUIRED_INTERVAL);
    if (finish[e].size() < 2)
      sb.fail($sformatf("engine_saturate: engine %0d gave %0d results", e, finish[e].size()));
    if (worst[e] > ENGINE_REQUIRED_INTERVAL)
      sb.fail($sformatf(
              "engine_saturate: engine %0d results %0d cycles apart, above %0d",
              e,
              worst[e],
              ENGINE_REQUIRED_INTERVAL
              ));
    if (worst[e] > interval_spec)
      sb.fail($sformatf(
              "engine_saturate: engine %0d results %0d cycles apart, above I + 25 = %0d",
              e,
              worst[e],
              interval_spec
              ));
  end

  // Two engines give two results every interval
  all_finish.sort();
  worst_all = 0;
  for (int i = 1; i < all_finish.size(); i++)
    if (all_finish[i] - all_finish[i-1] > worst_all)
      worst_all = int'(all_finish[i] - all_finish[i-1]);
  mean_all = (all_finish.size() > 1) ?
      real'(all_finish[$] - all_finish[0]) / (all_finish.size() - 1) : 0.0;
  mean_required = real'(ENGINE_REQUIRED_INTERVAL) / SOFT_ENGINES;
  $display(
      "engine_saturate: %0d engines: mean spacing of all results %0.1f (required %0.1f), worst %0d",
      SOFT_ENGINES, mean_all, mean_required, worst_all);
  if (all_finish.size() < 2 || mean_all > mean_required)
    sb.fail($sformatf(
            "engine_saturate: mean result spacing %0.1f above %0.1f", mean_all, mean_required));
endtask

// Worst (458, 410) words 3,800 cycles apart: each finds its own engine idle while the other
// engine is busy with the word before it, because that engine's start estimate B lies a charge
// Q past its job's start. Every latency stays within T_soft.
task automatic test_engine_latency();
  brc_word words[$];
  longint start;
  int spacing;
  int both_busy;
  int worst;

  max_cycles = 200000;
  spacing = 3800;
  engine_profile(0, 458, 410, 10, 30000, engine_guard(458), 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  engine_of.delete();
  for (int i = 0; i < 8; i++)
    words.push_back(engine_soft_word(i, 0, 1023 - rng.range(0, 30), 0, SOFT_RESULT));
  wait_input_ready();
  start = tb_cycle + 2;
  both_busy = 0;
  $display("[%0d] engine_latency: %0d worst words %0d cycles apart", tb_cycle, words.size(),
           spacing);
  fork
    foreach (words[i]) send_at(words[i], start + longint'(i) * spacing);

    // Sample the busy bits of both engines while both hold a job
    for (int i = 1; i < words.size(); i++) begin
      int status;
      wait_edge(start + longint'(i) * spacing + 2000);
      apb.read(REG_STATUS, status);
      if (status[2] && status[3]) both_busy++;
    end
  join
  drain(40000);
  engine_pop_records("engine_latency");

  worst = 0;
  foreach (words[i]) begin
    int bound;
    bound = engine_t_soft(words[i]);
    $display("engine_latency: %s, T_soft %0d", engine_line(words[i]), bound);
    if (words[i].t_last_out < 0) continue;
    if (words[i].latency > worst) worst = words[i].latency;
    if (words[i].latency > bound)
      sb.fail($sformatf(
              "%s: soft latency %0d above T_soft %0d", words[i].describe(), words[i].latency, bound
              ));
    if (i > 0) engine_expect(words[i], 1 - engine_bound(words[i-1]), "the other engine is busy");
  end
  $display("engine_latency: worst %0d cycles (required %0d), both engines seen busy %0d times",
           worst, ENGINE_REQUIRED_LATENCY, both_busy);
  if (worst > ENGINE_REQUIRED_LATENCY)
    sb.fail($sformatf("engine_latency: %0d cycles above %0d", worst, ENGINE_REQUIRED_LATENCY));
  if (both_busy == 0) sb.fail("engine_latency: STATUS never showed both engines busy");
endtask

// A long job on engine 0 and two short jobs of later words of the same stream on engine 1.
// The short ones finish first and wait, so they leave right behind the long one.
task automatic test_engine_out_of_order();
  brc_word long_job;
  brc_word short_jobs[2];
  brc_word tail;
  brc_word other;
  longint behind;
  int guard;

  max_cycles = 200000;
  guard = engine_guard(458);
  engine_profile(0, 458, 410, 10, 12000, guard, 0);
  engine_profile(1, 458, 410, 2, 12000, guard, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  engine_of.delete();
  sb.check_deadline = 1;

  long_job = engine_soft_word(5, 0, 1000 + rng.range(0, 23), 0, SOFT_RESULT);
  foreach (short_jobs[i]) short_jobs[i] = engine_soft_word(5, 1, 3 - i, 0, SOFT_RESULT);
  tail  = passing_word(5, 0);
  other = passing_word(6, 0);
  $display("[%0d] engine_out_of_order: eta 10 job, two eta 2 jobs and a passing word on stream 5",
           tb_cycle);
  send_all('{long_job, short_jobs[0], short_jobs[1], tail, other});
  drain(30000);
  engine_pop_records("engine_out_of_order");

  $display("engine_out_of_order: %s", engine_line(long_job));
  foreach (short_jobs[i]) $display("engine_out_of_order: %s", engine_line(short_jobs[i]));
  $display("engine_out_of_order: %s", soft_line(tail));
  engine_expect(long_job, 0, "both engines idle");
  foreach (short_jobs[i]) engine_expect(short_jobs[i], 1, "engine 0 holds the long job");

  // A short job that finished first starts on the output as soon as the word ahead ends
  if (SOFT_ENGINES > 1) begin
    behind = long_job.t_last_out;
    foreach (short_jobs[i]) begin
      if (short_jobs[i].t_last_out - behind > engine_out_beats(
              short_jobs[i]
          ) + ENGINE_RELEASE_SLACK)
        sb.fail($sformatf(
                "%s: left %0d cycles after the word ahead, not right behind it",
                short_jobs[i].describe(),
                short_jobs[i].t_last_out - behind
                ));
      behind = short_jobs[i].t_last_out;
    end
  end
endtask

// Two jobs of one (32, 16) word, eta 6 on engine 0 and eta 4 on engine 1, spaced by the
// difference of their latencies so that both commits land in about the same cycle. Both words
// retain a combine slot, which the correction frees. A third job, on engine 0 behind the first,
// expires near the commits when a word with a short deadline joins its stream.
task automatic test_engine_same_cycle();
  brc_word base;
  brc_word probe;
  brc_word first;
  brc_word second;
  brc_word victim;
  brc_word follower;
  int latency_first;
  int latency_second;
  int latency_hard;
  int guard;
  int follower_deadline;
  int trials;
  int expired;
  int overlap_trials;
  int beside_trials;
  longint target;

  max_cycles = 300000;
  guard = engine_guard(32);
  engine_profile(0, 32, 16, 6, 4000, guard, 0, 1, 1);
  engine_profile(1, 32, 16, 4, 4000, guard, 0, 1, 1);
  engine_profile(2, 32, 16, 4, 4000, guard, 0);
  engine_profile(3, 32, 16, 4, 4000, guard, 0, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  engine_of.delete();
  apb.write(REG_IRQ_STATUS, 32'h1FF);

  // Find a word that both profiles decode at one index
  for (int attempt = 0; attempt < 8; attempt++) begin
    base  = engine_soft_word(1, 1, 11, 0, SOFT_RESULT);
    probe = engine_clone(base, 1, 0);
    probe.soft_model();
    if (probe.soft_rc == 1 && probe.soft_tv == base.soft_tv) break;
  end
  if (probe.soft_rc != 1 || probe.soft_tv != base.soft_tv)
    sb.fail("testbench: no (32, 16) word decodes at one index with eta 4 and eta 6");

  // Measure each job alone, and a word on the hard path
  first = engine_clone(base, 1, 0);
  first.soft_need = SOFT_RESULT;
  send_one_by_one('{first});
  second = engine_clone(base, 2, 1);
  second.soft_need = SOFT_RESULT;
  send_one_by_one('{second});
  follower = make_word(4, 3, 1, 0);
  send_one_by_one('{follower});
  latency_first  = first.latency;
  latency_second = second.latency;
  latency_hard   = follower.latency;
  engine_pop_records("engine_same_cycle");
  engine_slots_are(SLOT_STATE_FREE, "engine_same_cycle after the lone jobs");
  follower_deadline = latency_hard + guard + 40;
  engine_profile(3, 32, 16, 4, follower_deadline, guard, 0, 0);
  $display(
      "[%0d] engine_same_cycle: eta 6 job %0d cycles, eta 4 job %0d, hard path %0d; follower DEADLINE %0d",
      tb_cycle, latency_first, latency_second, latency_hard, follower_deadline);

  trials = 9;
  expired = 0;
  overlap_trials = 0;
  beside_trials = 0;
  for (int trial = 0; trial < trials; trial++) begin
    int offset;
    int gap;
    int slot_value;

    offset = trial - trials / 2;
    gap = latency_first - latency_second + offset;
    first = engine_clone(base, 1, 0);
    first.soft_need = SOFT_RESULT;
    second = engine_clone(base, 2, 1);
    second.soft_need = SOFT_RESULT;
    victim = engine_soft_word(3, 2, 13, 0, SOFT_ANY);
    follower = make_word(3, 3, 1, 0);
    engine_watch_clear();
    engine_watch = 1;
    wait_input_ready();

    // Aim the victim's expiry into the commits: Ug is the follower's deadline less both words'
    // output and its guard
    fork
      begin
        send_all('{first});
        engine_send_last_at(second, first.t_last_in + gap);
        send_all('{victim});
        target = first.t_last_in + latency_first - engine_out_beats(first) - 2 * ceil4(32) +
            2 * (trial % 3) - 2;
        engine_send_last_at(follower, target + 3 + engine_out_beats(victim) + engine_out_beats(
                            follower) + guard - follower_deadline);
      end
      begin
        // Both retained slots wait for the soft outcome
        while (second.t_last_in < 0) @(posedge clk);
        wait_edge(second.t_last_in + latency_second / 2);
        for (int s = 0; s < 2; s++) begin
          apb.read(slot_reg_addr(s, SLOT_REG_STATE), slot_value);
          if ((slot_value & 'h3) != SLOT_STATE_PENDING)
            sb.fail(
                $sformatf(
                "engine_same_cycle: SLOT_STATE %0d reads 0x%08h while its job runs", s, slot_value
                ));
        end
      end
    join
    drain_quiet(20000);
    engine_watch = 0;
    engine_pop_records("engine_same_cycle");
    engine_slots_are(SLOT_STATE_FREE, "engine_same_cycle");
    engine_expect(first, 0, "both engines idle");
    engine_expect(second, 1, "engine 0 holds the first job");
    if (victim.exp_reason == REASON_EXPIRED) expired++;
    if (engine_commit_overlap > 0) overlap_trials++;
    if (engine_abort_beside_commit > 0) beside_trials++;
    $display(
        "engine_same_cycle: trial %0d, second word %0d cycles after the first (aimed %0d): victim %s %s on engine %0d; commit overlap %0d cycles, abort beside a commit %0d; %s",
        trial, second.t_last_in - first.t_last_in, gap, victim.exp_outcome.name(),
        victim.exp_reason.name(), engine_of.exists(victim.id) ? engine_of[victim.id] : -1,
        engine_commit_overlap, engine_abort_beside_commit, engine_watch_line());
  end
  $display(
      "engine_same_cycle: both commits in one cycle in %0d of %0d trials, an abort beside the other engine's commit in %0d, victim expired in %0d",
      overlap_trials, trials, beside_trials, expired);
  if (overlap_trials > 0) $display("engine_same_cycle: same cycle reached");
  else $display("engine_same_cycle: same cycle not reached");
  if (expired == 0) sb.fail("engine_same_cycle: the third job never expired");
endtask

// As many pending jobs as the block holds, all on one stream, expiring together. Long
// (512, 504) jobs hold each corrector while two short (32, 24) jobs fill each engine's
// interpolators, four more wait, and then an APPLY lowers the shortest DEADLINE below the
// backlog that the jobs hold, which expires every pending job in one cycle.
task automatic test_engine_expire_ten();
  brc_word jobs[$];
  int capacity;
  int guard;
  int follower_deadline;
  int joined_beats;
  int wait_from[$];
  int fill_from;
  int follower_at[$];
  int best;
  int trial;

  max_cycles = 300000;
  capacity = 4 + 3 * SOFT_ENGINES;
  guard = engine_guard(512);
  engine_profile(0, 512, 504, 1, 20000, guard, 0);
  engine_profile(1, 32, 24, 1, 20000, guard, 0);
  joined_beats = SOFT_ENGINES * ceil_div(504, 4) + (2 * SOFT_ENGINES + 5) * ceil_div(24, 4);
  // The lowered DEADLINE leaves a backlog limit well below the beats that the held words of
  // the stream bring, so the APPLY waits and the total backlog test takes every pending job
  follower_deadline = 3 + joined_beats + guard;
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  apb.write(REG_IRQ_STATUS, 32'h1FF);
  $display("[%0d] engine_expire_ten: up to %0d pending jobs, lowered DEADLINE %0d", tb_cycle,
           capacity, follower_deadline);

  fill_from = 380;
  wait_from = '{620, 700};
  follower_at = '{120, 200};
  best = 0;
  trial = 0;
  foreach (wait_from[w]) begin
    foreach (follower_at[l]) begin
      longint first_last;
      int admitted;
      int expired;
      int corrected;

      engine_profile(2, 32, 24, 1, 20000, guard, 0, 0);
      jobs.delete();
      for (int i = 0; i < SOFT_ENGINES; i++) jobs.push_back(engine_soft_word(3, 0, 1, 0, SOFT_ANY));
      for (int i = 0; i < 2 * SOFT_ENGINES + 4; i++)
      jobs.push_back(engine_soft_word(3, 1, 1, 0, SOFT_ANY));
      engine_watch_clear();
      engine_watch = 1;
      wait_input_ready();

      // Long jobs, the jobs that fill the interpolators once the long ones have left the
      // queue, the waiting jobs once the fills are in, then the follower
      send_all(jobs[0:SOFT_ENGINES-1]);
      first_last = jobs[0].t_last_in;
      send_at(jobs[SOFT_ENGINES], first_last + fill_from);
      send_all(jobs[SOFT_ENGINES+1:3*SOFT_ENGINES-1]);
      send_at(jobs[3*SOFT_ENGINES], first_last + wait_from[w]);
      send_all(jobs[3*SOFT_ENGINES+1:$]);
      while (tb_cycle < first_last + wait_from[w] + follower_at[l]) @(posedge clk);
      engine_profile(2, 32, 24, 1, follower_deadline, guard, 0, 0);
      drain_quiet(30000);
      engine_watch = 0;
      engine_pop_records("engine_expire_ten");

      admitted  = 0;
      expired   = 0;
      corrected = 0;
      foreach (jobs[i]) begin
        if (jobs[i].exp_soft) admitted++;
        if (jobs[i].exp_reason == REASON_EXPIRED) expired++;
        if (jobs[i].exp_outcome == OUTCOME_CORRECTED) corrected++;
      end
      if (expired > best) best = expired;
      $display(
          "engine_expire_ten: trial %0d, waiting jobs from +%0d, APPLY of DEADLINE %0d at +%0d: %0d admitted, %0d expired, %0d corrected; %s",
          trial, wait_from[w], follower_deadline, wait_from[w] + follower_at[l], admitted,
          expired, corrected, engine_watch_line());
      foreach (jobs[i]) $display("engine_expire_ten:   %s", engine_line(jobs[i]));
      trial++;
    end
  end
  $display(
      "engine_expire_ten: at most %0d jobs pending at once and expired together (capacity %0d)",
      best, capacity);
  if (best < capacity)
    sb.fail($sformatf(
            "engine_expire_ten: only %0d of %0d pending jobs expired together", best, capacity));
endtask

// Start of a job in the interpolators, measured on an idle engine with a job of the same code:
// its latency less the interpolation, correction and output bounds
task automatic engine_measure_prep(int stream, int profile, output int prep);
  brc_word w;
  w = engine_erased_word(stream, profile, 46, SOFT_RESULT);
  send_one_by_one('{w});
  prep = w.latency - engine_t_int(w.n, w.k, w.prof.eta, 46) - brc_model_corr_latency(w.n, w.k, 46) -
      brc_model_out_latency(w.n, w.k, 0);
  $display("[%0d] engine: rho 46 job alone %0d cycles, start in the interpolators about +%0d",
           tb_cycle, w.latency, prep);
endtask

// DEADLINE that puts Ug - 3 of a word alone in its stream the given cycles after its admission
// decision
function automatic int engine_deadline_for(int n, int k, int after_decision, int guard);
  return engine_decision_delay(n, k) + after_decision + 3 + ceil_div(k, 4) + guard;
endfunction

// (512, 464), eta 10: engine 0 interpolates a rho 0 job with about 150 cycles to go, engine 1's
// corrector holds a rho 46 job with a second one decided behind it, and a new rho 46 job is
// admitted against Ug - 3 = its decision + 3,300
task automatic test_engine_dr35_corr();
  brc_word long_job;
  brc_word held[2];
  brc_word late;
  int guard;
  int prep;
  int deadline;
  int interp_long;
  longint start_long;
  longint decision_late;
  longint start_held;

  max_cycles = 200000;
  guard = engine_guard(512);
  deadline = engine_deadline_for(512, 464, 3300, guard);
  engine_profile(0, 512, 464, 10, 30000, guard, 0);
  engine_profile(1, 512, 464, 10, deadline, guard, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  engine_of.delete();
  engine_measure_prep(0, 0, prep);
  interp_long = brc_model_interp_occupancy(512, 464, 10, 0, P);

  long_job = engine_soft_word(1, 0, 1023 - rng.range(0, 20), 0, SOFT_RESULT);
  foreach (held[i]) held[i] = engine_erased_word(2 + i, 0, 46, SOFT_RESULT);
  late = engine_erased_word(4, 1, 46, SOFT_RESULT);
  wait_input_ready();
  send_all('{long_job});
  start_long = long_job.t_last_in + prep;
  decision_late = start_long + interp_long - 150;
  start_held = decision_late - 900;
  $display(
      "[%0d] engine_dr35_corr: rho 0 job starts about %0d, new job decided at %0d, first rho 46 job starts about %0d; new job DEADLINE %0d",
      tb_cycle, start_long, decision_late, start_held, deadline);
  engine_send_last_at(held[0], start_held - prep);
  send_all('{held[1]});
  engine_send_last_at(late, decision_late - engine_decision_delay(512, 464));
  drain(30000);
  engine_pop_records("engine_dr35_corr");

  $display("engine_dr35_corr: %s", engine_line(long_job));
  foreach (held[i]) $display("engine_dr35_corr: %s", engine_line(held[i]));
  $display("engine_dr35_corr: %s, decided %0d cycles after the long job's estimated start",
           engine_line(late), late.t_last_in + engine_decision_delay(512, 464) - start_long);
  engine_expect(long_job, 0, "both engines idle");
  foreach (held[i]) engine_expect(held[i], 1, "engine 0 interpolates the rho 0 job");
  $display(
      "engine_dr35_corr: new job bound to engine %0d, its Ug - 3 %0d cycles after its decision",
      engine_of.exists(late.id) ? engine_of[late.id] : -1, 3300);
endtask

// (512, 464), eta 10: engine 0's corrector holds a rho 46 job with a second decided behind it,
// and both interpolators are idle. A new rho 46 job must go to the idle engine 1, whose
// estimate is its preparation alone; its Ug - 3 lies 80 cycles past that estimate and before
// its finish on engine 0.
task automatic test_engine_dr35_idle();
  brc_word held[2];
  brc_word late;
  int guard;
  int prep;
  int deadline;
  int room;
  int interp_short;
  longint corr_first;

  max_cycles = 200000;
  guard = engine_guard(512);
  room = engine_prep_charge(512, 464) + engine_run_charge(512, 464, 10, 46, 0) + 80;
  deadline = engine_deadline_for(512, 464, room, guard);
  engine_profile(0, 512, 464, 10, 30000, guard, 0);
  engine_profile(1, 512, 464, 10, deadline, guard, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  engine_of.delete();
  engine_measure_prep(0, 0, prep);
  interp_short = engine_t_int(512, 464, 10, 46);

  foreach (held[i]) held[i] = engine_erased_word(1 + i, 0, 46, SOFT_RESULT);
  late = engine_erased_word(3, 1, 46, SOFT_RESULT);
  wait_input_ready();

  // The second job is decided after the first enters the corrector, which ties the estimates
  send_all('{held[0]});
  corr_first = held[0].t_last_in + prep + interp_short;
  $display("[%0d] engine_dr35_idle: first job in the corrector about %0d, new job DEADLINE %0d",
           tb_cycle, corr_first, deadline);
  engine_send_last_at(held[1], corr_first + 100 - engine_decision_delay(512, 464));
  engine_send_last_at(late, corr_first + 860 - engine_decision_delay(512, 464));
  drain(30000);
  engine_pop_records("engine_dr35_idle");

  foreach (held[i]) $display("engine_dr35_idle: %s", engine_line(held[i]));
  $display("engine_dr35_idle: %s", engine_line(late));
  foreach (held[i]) engine_expect(held[i], 0, "engine 0 wins the tie");
  engine_expect(late, 1, "engine 1 is idle and engine 0's corrector is two jobs deep");
endtask

// Reset with both engines holding a job, then a register read and a decoder beat in the first
// cycle after it
task automatic engine_reset_round(int round, int reset_after);
  brc_word words[$];
  brc_word first;
  int lost;
  int status;
  int rdata;
  int apb_edge;
  longint release_edge;

  words.push_back(engine_soft_word(0, 0, 1023 - round, 0, SOFT_ANY));
  words.push_back(engine_soft_word(1, 0, 1020 - round, 0, SOFT_ANY));
  for (int i = 0; i < 4; i++) words.push_back(passing_word(2 + i, 0));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  send_all(words);
  wait_edge(words[1].t_last_in + reset_after);
  apb.read(REG_STATUS, status);
  $display("[%0d] engine_reset_mid: round %0d, STATUS 0x%08h before the reset", tb_cycle, round,
           status);
  if (round == 0 && SOFT_ENGINES > 1 && !(status[2] && status[3]))
    sb.fail($sformatf("engine_reset_mid: STATUS 0x%08h, both engines should be busy", status));

  @(posedge clk);
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  det.abort = 1;
  wait_cycles(4);
  lost = sb.flush();
  stim.reset_profiles();
  $display(
      "[%0d] engine_reset_mid: reset %0d cycles after the second job's input, %0d words dropped",
      tb_cycle, reset_after, lost);

  // Release with a failing word and a STATUS read waiting
  first = engine_soft_word(7, 0, 1000 + round, 0, SOFT_RESULT);
  @(negedge clk);
  rst_n = 1'b1;
  det.abort = 0;
  release_edge = tb_cycle;

  // Let the interfaces see the release before offering, still inside the first cycle
  #1;
  fork
    det.send(first, 1);
    begin
      apb_if.psel = 1'b1;
      apb_if.penable = 1'b0;
      apb_if.pwrite = 1'b0;
      apb_if.paddr = APB_ADDR_W'(REG_STATUS);
      apb_if.pwdata = '0;
      apb_if.pstrb = '0;
      @(negedge clk);
      apb_if.penable = 1'b1;
      apb_edge = 1;
      do begin
        @(posedge clk);
        apb_edge++;
      end while (!apb_if.pready && apb_edge < 50);
      rdata = int'(apb_if.prdata);
      if (apb_edge != RESET_APB_DONE_EDGE || apb_if.pslverr)
        sb.fail($sformatf(
                "engine_reset_mid: first STATUS read done at edge %0d, pslverr %0d",
                apb_edge,
                apb_if.pslverr
                ));
      if (rdata != 0)
        sb.fail($sformatf("engine_reset_mid: STATUS reads 0x%08h after reset", rdata));
      @(negedge clk);
      apb.idle();
    end
  join
  $display("[%0d] engine_reset_mid: first beat accepted at edge %0d after the release", tb_cycle,
           first.t_first_in - release_edge + 1);
  if (first.t_first_in - release_edge + 1 < 3)
    sb.fail($sformatf(
            "engine_reset_mid: first beat accepted at edge %0d, before edge 3",
            first.t_first_in - release_edge + 1
            ));
  drain(30000);
  $display("engine_reset_mid: %s", soft_line(first));
endtask

task automatic test_engine_reset_mid();
  brc_word words[$];
  int prep;

  max_cycles = 300000;
  engine_of.delete();
  prep = soft_t_prep(458, 410, 10);

  // Both in the interpolators, one in correction or commit, both re-encoding
  engine_reset_round(0, prep + 1500);
  engine_reset_round(1, prep + brc_model_interp_latency(458, 410, 10, 0, P) + 300);
  engine_reset_round(2, rng.range(300, 600));

  // Soft traffic on both engines again, on the reset profiles
  words.push_back(engine_soft_word(10, 0, 1023, 0, SOFT_RESULT));
  words.push_back(engine_soft_word(11, 0, 1001, 0, SOFT_RESULT));
  for (int i = 0; i < 4; i++) words.push_back(passing_word(12 + i, 0));
  $display("[%0d] engine_reset_mid: traffic after the resets", tb_cycle);
  send_all(words);
  drain(30000);
  engine_pop_records("engine_reset_mid");
  foreach (words[i]) $display("engine_reset_mid: %s", engine_line(words[i]));
  engine_expect(words[0], 0, "both engines idle");
  engine_expect(words[1], 1, "engine 0 holds the first job");
endtask

// A long job on engine 0 expires while engine 1 commits a short job. An APPLY that lowers the
// shortest DEADLINE below the held backlog lands inside the commit and expires the long job.
task automatic test_engine_abort_commit();
  brc_word long_job;
  brc_word short_job;
  int guard;
  int latency_short;
  int lowered_deadline;
  int offsets[$];
  int beside;

  max_cycles = 300000;
  guard = engine_guard(458);
  // The lowered DEADLINE leaves a backlog limit of 50 beats, below the held word of the long job
  lowered_deadline = ceil_div(410, 4) + guard + 20 + 50;
  engine_profile(0, 458, 410, 10, 20000, guard, 0);
  engine_profile(1, 458, 410, 2, 20000, guard, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  engine_of.delete();
  apb.write(REG_IRQ_STATUS, 32'h1FF);

  short_job = engine_soft_word(1, 1, 3, 0, SOFT_RESULT);
  send_one_by_one('{short_job});
  latency_short = short_job.latency;
  $display("[%0d] engine_abort_commit: eta 2 job alone %0d cycles, lowered DEADLINE %0d",
           tb_cycle, latency_short, lowered_deadline);

  offsets = '{-30, 0, 30};
  beside  = 0;
  foreach (offsets[i]) begin
    longint target;
    engine_profile(2, 458, 410, 2, 20000, guard, 0, 0);
    long_job  = engine_soft_word(2, 0, 1000 + rng.range(0, 23), 0, SOFT_EXPIRE);
    short_job = engine_soft_word(1, 1, 3, 0, SOFT_RESULT);
    engine_watch_clear();
    engine_watch = 1;
    wait_input_ready();
    send_all('{long_job, short_job});

    // Middle of the short job's commit, ahead of its output
    target = short_job.t_last_in + latency_short - brc_model_out_latency(458, 410, 0) -
        (ceil4(458) + 6) / 2 + offsets[i];
    while (tb_cycle < target - 2) @(posedge clk);
    engine_profile(2, 458, 410, 2, lowered_deadline, guard, 0, 0);
    drain(30000);
    engine_watch = 0;
    engine_pop_records("engine_abort_commit");
    engine_expect(long_job, 0, "both engines idle");
    engine_expect(short_job, 1, "engine 0 holds the long job");
    if (engine_abort_beside_commit > 0) beside++;
    $display(
        "engine_abort_commit: expiry aimed %0d cycles from the commit's middle: %0d abort cycles beside the other commit; %s",
        offsets[i], engine_abort_beside_commit, engine_watch_line());
    $display("engine_abort_commit: %s", engine_line(long_job));
    $display("engine_abort_commit: %s", engine_line(short_job));
  end
  $display("engine_abort_commit: abort beside the other engine's commit in %0d of %0d runs",
           beside, offsets.size());
endtask

`BRC_TB_TEST("engine_saturate", test_engine_saturate())
`BRC_TB_TEST("engine_latency", test_engine_latency())
`BRC_TB_TEST("engine_out_of_order", test_engine_out_of_order())
`BRC_TB_TEST("engine_same_cycle", test_engine_same_cycle())
`BRC_TB_TEST("engine_expire_ten", test_engine_expire_ten())
`BRC_TB_TEST("engine_dr35_corr", test_engine_dr35_corr())
`BRC_TB_TEST("engine_dr35_idle", test_engine_dr35_idle())
`BRC_TB_TEST("engine_reset_mid", test_engine_reset_mid())
`BRC_TB_TEST("engine_abort_commit", test_engine_abort_commit())
