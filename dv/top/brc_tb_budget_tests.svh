// Admission budget and mixed-profile scenarios

// ------------------------------------------------------------------------
// Charge Q of a waiting job, for its own code, eta and rho
function automatic int spec_charge(int n, int k, int eta, int rho);
  int charge;
  charge = spec_interval(n, k, eta, rho);
  if (spec_correction(n, k, rho) + 4 > charge) charge = spec_correction(n, k, rho) + 4;
  if (admit_front(n, k) > charge) charge = admit_front(n, k);
  return charge;
endfunction

// ------------------------------------------------------------------------
// Budget scenario state

localparam int BUDGET_MAX = 65535;

// Words in flight, for the slot reserve
bit budget_track = 1'b0;
int budget_peak = 0;

always @(posedge clk) begin
  int count;
  if (budget_track && sb != null) begin
    count = sb.outstanding();
    if (count > budget_peak) budget_peak = count;
  end
end

// Per-profile tallies over a scenario: admitted, corrected, soft failed, refused, expired,
// and expiries the bound rules out
int budget_tally[PROFILES][6];
localparam int TALLY_ADMITTED = 0;
localparam int TALLY_CORRECTED = 1;
localparam int TALLY_SOFT_FAILED = 2;
localparam int TALLY_REFUSED = 3;
localparam int TALLY_EXPIRED = 4;
localparam int TALLY_BOUND_EXPIRED = 5;

int budget_stream = 0;

function automatic int next_budget_stream();
  int stream;
  stream = budget_stream;
  budget_stream = (budget_stream + 1) % STREAMS;
  return stream;
endfunction

// Settings of one profile in a sweep
typedef struct {
  int n;
  int k;
  int eta;
  int thresh;
  int erasures_max;
  bit parity;
} budget_code_t;

task automatic budget_program(int profile, budget_code_t code, int budget, int deadline, int guard);
  soft_profile(profile, code.n, code.k, code.eta, deadline, guard, budget, code.parity,
               code.thresh);
  $display(
      "[%0d] budget: profile %0d (%0d,%0d) eta %0d threshold %0d parity %0d: SOFT_BUDGET %0d DEADLINE %0d EXPIRE_GUARD %0d (T_int + T_corr %0d, D + C %0d)",
      tb_cycle, profile, code.n, code.k, code.eta, code.thresh, code.parity, budget, deadline,
      guard, soft_budget_min(code.n, code.k, code.eta), spec_bound_budget(code.n, code.k, code.eta,
                                                                          0));
endtask

// Failed word of a profile: mostly one built to be decoded at a late index, else one with
// more strong errors than the radius. The model settles each outcome, so a word that decodes
// at another index is kept.
function automatic brc_word budget_failed_word(int stream, int profile, budget_code_t code);
  brc_word w;
  int erasures;
  int eta_job;
  int index;
  erasures = (code.erasures_max > 0) ? rng.range(1, code.erasures_max) : 0;
  w = null;
  if (rng.chance(80)) begin
    eta_job = brc_model_eta_job(code.n, code.k, code.eta, erasures);
    index   = (1 << eta_job) - 1 - rng.range(0, (1 << eta_job) / 2 - 1);
    for (int attempt = 0; attempt < 8 && w == null; attempt++) begin
      w = soft_word(stream, profile, index ^ (index >> 1), erasures);
      if (!w.soft_possible) w = null;
    end
  end
  if (w == null) w = failing_word(stream, profile);
  w.soft_need = SOFT_ANY;
  return w;
endfunction

// One run: failed words of the given profiles back to back, each on a stream of its own,
// then a passing word of the same profile behind each on its stream, and passing words of
// every profile on other streams
task automatic budget_run(string name, int order[$], budget_code_t codes[PROFILES],
                          ref brc_word words[$]);
  brc_word run[$];
  brc_word held[$];
  int streams[$];
  int stream;
  int profile;

  foreach (order[i]) begin
    stream = next_budget_stream();
    streams.push_back(stream);
    run.push_back(budget_failed_word(stream, order[i], codes[order[i]]));
  end
  foreach (order[i]) held.push_back(passing_word(streams[i], order[i]));
  for (int i = 0; i < 3; i++) begin
    profile = order[rng.range(0, order.size()-1)];
    held.push_back(passing_word(next_budget_stream(), profile));
  end
  foreach (held[i]) run.push_back(held[i]);

  wait_input_ready();
  $display("[%0d] %s: run of %0d failed words, profiles %p, streams %p, then %0d passing words",
           tb_cycle, name, order.size(), order, streams, held.size());
  budget_peak  = 0;
  budget_track = 1;
  send_all(run);
  drain_quiet(120000);
  budget_track = 0;
  budget_check_run(name, run, order.size());
  foreach (run[i]) words.push_back(run[i]);
endtask

// ------------------------------------------------------------------------
// Checks of a run against the admission rules

// Earliest cycle at which a word's admission is decided, and the latest
function automatic longint admit_decided(brc_word w);
  return w.t_last_in + admit_verdict(w.n, w.k);
endfunction

// Admitted jobs still pending when j's admission was decided; only those can delay j
function automatic void jobs_ahead(brc_word run[$], int j, ref brc_word ahead[$]);
  ahead.delete();
  for (int i = 0; i < j; i++)
  if (run[i].exp_soft && run[i].t_last_out > admit_decided(run[j]) - 12) ahead.push_back(run[i]);
endfunction

// Upper bound of the estimate E_j from the jobs ahead: B is at most TIME plus one charge, W
// the charges of the jobs ahead, and K at most TIME plus D + C of each started job. Each
// engine's estimate counts only the jobs bound to it, so the bound holds for the chosen engine.
function automatic longint estimate_bound(brc_word w, brc_word ahead[$], int budget);
  longint time_now;
  longint prep_end;
  longint queue_end;
  longint corr_end;
  int charge_max;
  time_now   = admit_decided(w);
  prep_end   = time_now + admit_front(w.n, w.k) + budget;
  charge_max = 0;
  queue_end  = 0;
  corr_end   = 0;
  foreach (ahead[i]) begin
    int charge;
    charge = spec_charge(ahead[i].n, ahead[i].k, ahead[i].prof.eta, ahead[i].exp_rho);
    if (charge > charge_max) charge_max = charge;
    queue_end += charge;
    corr_end += charge + spec_bound_budget(
        ahead[i].n, ahead[i].k, ahead[i].prof.eta, ahead[i].exp_rho
    );
  end
  queue_end = time_now + queue_end + charge_max + budget;
  corr_end  = time_now + corr_end + spec_correction(w.n, w.k, w.exp_rho);
  if (queue_end > prep_end) prep_end = queue_end;
  if (corr_end > prep_end) prep_end = corr_end;
  return prep_end;
endfunction

// Guarded urgency of a word's stream when the word joins it, for the first word of its
// stream in a run
function automatic longint guarded_urgency(brc_word w);
  return w.t_last_in + w.prof.deadline - out_beats(w) - w.prof.guard;
endfunction

// Delay that jobs of other profiles ahead may add, by the specification's allowance
function automatic int other_profile_delay(brc_word w, brc_word ahead[$]);
  int delay;
  int own_decision;
  int own_front;
  delay = 0;
  own_decision = spec_decision(w.n, w.k, w.prof.eta, w.exp_rho);
  own_front = admit_front(w.n, w.k);
  foreach (ahead[i]) begin
    int decision;
    int front;
    if (ahead[i].n == w.n && ahead[i].k == w.k && ahead[i].prof.eta == w.prof.eta) continue;
    decision = spec_decision(ahead[i].n, ahead[i].k, ahead[i].prof.eta, ahead[i].exp_rho);
    front = admit_front(ahead[i].n, ahead[i].k);
    if (decision > own_decision) delay += decision - own_decision;
    if (front > own_front) delay += front - own_front;
  end
  return delay;
endfunction

// A later word of the stream that lowers its guarded urgency while j is pending
function automatic bit urgency_lowered(brc_word run[$], int j);
  longint own;
  longint joined;
  int beats;
  own   = guarded_urgency(run[j]);
  beats = 0;
  foreach (run[i]) begin
    if (i <= j || run[i].stream != run[j].stream || run[i].t_last_in < 0) continue;
    if (run[i].t_first_in > run[j].t_last_out) continue;
    beats += out_beats(run[i]);
    joined = run[i].t_last_in + run[i].prof.deadline - run[i].prof.guard - out_beats(run[j]) -
        beats;
    if (joined < own) return 1;
  end
  return 0;
endfunction

// Tally each failed word, require admission where the estimate has room on an idle soft path,
// and flag every admitted job that expired although the bound rules say it could not
function automatic void budget_check_run(string name, brc_word run[$], int failed);
  brc_word ahead[$];
  brc_word w;
  longint estimate;
  longint urgency;
  int budget;
  int bound_budget;
  int delay;
  int reserve_free;
  int backlog;
  bit mixed;
  bit bounded;
  string state;
  string others;

  reserve_free = OBUF_SLOTS - budget_peak;
  for (int j = 0; j < failed; j++) begin
    w = run[j];
    if (w.t_last_out < 0 || !w.soft_possible) continue;
    jobs_ahead(run, j, ahead);
    budget = w.prof.budget;
    bound_budget = spec_bound_budget(w.n, w.k, w.prof.eta, w.exp_rho);
    if (budget < bound_budget) budget = bound_budget;

    // Estimate the finish with the larger of SOFT_BUDGET and D + C
    estimate = estimate_bound(w, ahead, budget);
    urgency = guarded_urgency(w);
    delay = other_profile_delay(w, ahead);
    mixed = 0;
    foreach (ahead[i])
    if (ahead[i].n != w.n || ahead[i].k != w.k || ahead[i].prof.eta != w.prof.eta) mixed = 1;
    others = "";
    if (mixed) others = " (other codes)";

    if (!w.exp_soft) begin
      budget_tally[w.profile][TALLY_REFUSED]++;
      state = "refused";

      // On an idle soft path the estimate is known, and a word with room must be admitted. The
      // room is counted below Ug - 3 - X, so the beats that other streams may hold ahead of it
      // are taken off.
      if (ahead.size() == 0) begin
        backlog =
            backlog_ceiling(w.stream, urgency_ceiling(w), admit_earliest(w), admit_decided(w));
        if (estimate + 16 + backlog <= urgency)
          sb.fail($sformatf(
                  "%s: %s: refused on an idle soft path with estimate at most +%0d, Ug +%0d and at most %0d beats of other streams ahead (SOFT_BUDGET %0d DEADLINE %0d EXPIRE_GUARD %0d)",
                  name,
                  w.describe(),
                  estimate - w.t_last_in,
                  urgency - w.t_last_in,
                  backlog,
                  w.prof.budget,
                  w.prof.deadline,
                  w.prof.guard
                  ));
      end
    end else begin
      budget_tally[w.profile][TALLY_ADMITTED]++;
      if (w.exp_reason == REASON_EXPIRED) begin
        budget_tally[w.profile][TALLY_EXPIRED]++;
        state = "EXPIRED";
        // The limit Ug - 3 - X also falls when X grows after the admission. The job is still
        // bound when no stream that may be served first gained a word, or when the estimate
        // leaves room for the most that the other streams can hold.
        bounded = !urgency_lowered(run, j) && reserve_free > 4 + 2 &&
            (!mixed || estimate + delay <= urgency);
        if (bounded && backlog_may_rise(w, admit_earliest(w), w.out.t_first)) begin
          backlog = backlog_peak(w, admit_earliest(w), w.out.t_first);
          bounded = estimate + delay + 16 + backlog <= urgency;
        end
        if (bounded) begin
          budget_tally[w.profile][TALLY_BOUND_EXPIRED]++;
          sb.fail($sformatf(
                  "%s: %s: admitted and expired although the estimate bounds it: SOFT_BUDGET %0d (D + C %0d) DEADLINE %0d EXPIRE_GUARD %0d, %0d jobs ahead, estimate at most +%0d, other-profile delay %0d, Ug +%0d, left at +%0d",
                  name,
                  w.describe(),
                  w.prof.budget,
                  bound_budget,
                  w.prof.deadline,
                  w.prof.guard,
                  ahead.size(),
                  estimate - w.t_last_in,
                  delay,
                  urgency - w.t_last_in,
                  w.latency
                  ));
        end
      end else if (w.exp_outcome == OUTCOME_CORRECTED) begin
        budget_tally[w.profile][TALLY_CORRECTED]++;
        state = "corrected";
      end else begin
        budget_tally[w.profile][TALLY_SOFT_FAILED]++;
        state = w.exp_reason.name();
      end
    end
    $display(
        "%s:   word %0d stream %0d tag 0x%04h profile %0d (%0d,%0d) rho %0d at +%0d: %0d jobs ahead%s, estimate <= +%0d, Ug +%0d; %s, latency %0d of %0d",
        name, w.id, w.stream, w.tag, w.profile, w.n, w.k, w.exp_rho,
        w.t_last_in - run[0].t_last_in, ahead.size(), others, estimate - w.t_last_in,
        urgency - w.t_last_in, state, w.latency, w.prof.deadline);
  end
  $display("%s: peak %0d words in flight of %0d slots", name, budget_peak, OBUF_SLOTS);
endfunction

function automatic void budget_report(string name, budget_code_t codes[PROFILES]);
  for (int p = 0; p < PROFILES; p++) begin
    if (budget_tally[p][TALLY_ADMITTED] + budget_tally[p][TALLY_REFUSED] == 0) continue;
    $display(
        "%s: profile %0d (%0d,%0d) eta %0d: admitted %0d, corrected %0d, soft failed %0d, refused %0d, expired %0d, expired against the bound %0d",
        name, p, codes[p].n, codes[p].k, codes[p].eta, budget_tally[p][TALLY_ADMITTED],
        budget_tally[p][TALLY_CORRECTED], budget_tally[p][TALLY_SOFT_FAILED],
        budget_tally[p][TALLY_REFUSED], budget_tally[p][TALLY_EXPIRED],
        budget_tally[p][TALLY_BOUND_EXPIRED]);
  end
endfunction

function automatic void budget_clear();
  foreach (budget_tally[p, i]) budget_tally[p][i] = 0;
endfunction

// DEADLINE that leaves a word's guarded urgency room for its own estimate and the given
// number of jobs of the same code ahead of it
function automatic int budget_deadline(budget_code_t code, int budget, int guard, int jobs_ahead);
  int per_job;
  int floor_budget;
  int room;
  int deadline;
  per_job = spec_charge(code.n, code.k, code.eta, 0) +
      spec_bound_budget(code.n, code.k, code.eta, 0);
  floor_budget = spec_bound_budget(code.n, code.k, code.eta, 0);
  room = (budget > floor_budget) ? budget : floor_budget;
  room = admit_front(code.n, code.k) + room + jobs_ahead * per_job;
  deadline = admit_verdict(code.n, code.k) + room + ceil_div(code.parity ? code.n : code.k, 4) +
      guard + 64;
  return (deadline < (1 << 20)) ? deadline : (1 << 20) - 1;
endfunction

// Lowest DEADLINE the specification allows with a given guard
function automatic int tight_deadline(int guard);
  return HARD_LATENCY_MAX + 64 + guard;
endfunction

function automatic void budget_list(budget_code_t code, ref int budgets[$]);
  int advice;
  int bound;
  int values [$];
  advice = soft_budget_min(code.n, code.k, code.eta);
  bound  = spec_bound_budget(code.n, code.k, code.eta, 0);
  values = '{0, advice - 1, advice, bound, BUDGET_MAX};
  budgets.delete();
  foreach (values[i]) begin
    int value;
    value = (values[i] > BUDGET_MAX) ? BUDGET_MAX : values[i];
    if (!(value inside {budgets})) budgets.push_back(value);
  end
endfunction

// ------------------------------------------------------------------------
// Scenarios

// SOFT_BUDGET swept from 0 to the register's maximum, one profile at a time, then four
// profiles at once, each with its own budget
task automatic test_soft_budget_sweep();
  budget_code_t sweep[5];
  budget_code_t codes[PROFILES];
  budget_code_t code;
  brc_word words[$];
  int budgets[$];
  int guard;
  int deadline;
  int order[$];
  int lists[PROFILES][$];
  int sweep_codes;
  string name;

  max_cycles  = 3000000;
  sweep_codes = 5;
  void'($value$plusargs("codes=%d", sweep_codes));
  sweep[0] = '{458, 410, 10, 2, 0, 0};
  sweep[1] = '{512, 504, 6, 2, 2, 0};
  sweep[2] = '{255, 223, 8, 2, 0, 0};
  sweep[3] = '{204, 172, 8, 3, 24, 0};
  sweep[4] = '{96, 48, 4, 2, 20, 1};
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  sb.clear_soft();
  budget_clear();
  $display("[%0d] soft_budget_sweep: %0d codes one at a time, then four profiles at once",
           tb_cycle, sweep_codes);

  // One profile at a time, on profile 0
  for (int c = 0; c < sweep_codes && c < 5; c++) begin
    code = sweep[c];
    codes[0] = code;
    budget_list(code, budgets);
    foreach (budgets[b]) begin
      guard = soft_guard_min(code.n) + ((b % 2) ? 200 : 0);
      deadline = budget_deadline(code, budgets[b], guard, 2);
      name = $sformatf("soft_budget_sweep (%0d,%0d) SOFT_BUDGET %0d", code.n, code.k, budgets[b]);
      budget_program(0, code, budgets[b], deadline, guard);
      // Three jobs of the largest code keep the run within its time, four of the others
      if (code.n == 458) order = '{0, 0, 0};
      else order = '{0, 0, 0, 0};
      budget_run(name, order, codes, words);
    end

    // A budget of 0 and a DEADLINE that admits a job on the estimate the register gives but
    // leaves it too little time
    guard = soft_guard_min(code.n);
    deadline = admit_verdict(code.n, code.k) + admit_front(code.n, code.k) + spec_correction(
        code.n, code.k, 0) + ceil_div(code.parity ? code.n : code.k, 4) + guard + 100;
    name = $sformatf("soft_budget_sweep (%0d,%0d) SOFT_BUDGET 0, short DEADLINE", code.n, code.k);
    budget_program(0, code, 0, deadline, guard);
    order = '{0, 0};
    budget_run(name, order, codes, words);

    // The lowest DEADLINE allowed: nothing is admitted, and every word keeps its deadline
    guard = soft_guard_min(code.n);
    name  = $sformatf("soft_budget_sweep (%0d,%0d) lowest DEADLINE", code.n, code.k);
    budget_program(0, code, spec_bound_budget(code.n, code.k, code.eta, 0), tight_deadline(guard),
                   guard);
    order = '{0, 0, 0};
    budget_run(name, order, codes, words);
    budget_report($sformatf("soft_budget_sweep (%0d,%0d)", code.n, code.k), codes);
    budget_clear();
  end

  // Four profiles at once, each on a budget of its own list
  codes[0] = sweep[0];
  codes[1] = sweep[1];
  codes[2] = sweep[3];
  codes[3] = sweep[4];
  for (int p = 0; p < PROFILES; p++) budget_list(codes[p], lists[p]);
  for (int phase = 0; phase < 2; phase++) begin
    for (int p = 0; p < PROFILES; p++) begin
      int budget;
      budget = lists[p][(3*phase+2*p+1)%lists[p].size()];
      guard  = soft_guard_min(codes[p].n) + ((phase == 1) ? 300 : 0);
      budget_program(p, codes[p], budget, budget_deadline(codes[p], budget, guard, 3), guard);
    end
    if (phase % 2) order = '{3, 2, 1, 0, 3};
    else order = '{0, 1, 2, 3, 2};
    name = $sformatf("soft_budget_sweep four profiles, set %0d", phase);
    budget_run(name, order, codes, words);
  end
  budget_report("soft_budget_sweep four profiles", codes);

  report_distribution("soft_budget_sweep", words);
  $display("soft_budget_sweep: %s", sb.soft_summary());
  if (sb.soft_corrected == 0) sb.fail("soft_budget_sweep: no word was soft corrected");
  if (sb.soft_not_admitted == 0) sb.fail("soft_budget_sweep: no word was refused");
endtask

// Soft jobs of different codes queued behind each other on the recommended budgets, first with
// room for three jobs ahead of the largest charge, then with room for about one
task automatic test_soft_mixed_profiles();
  budget_code_t codes[PROFILES];
  brc_word words[$];
  int orders[9][5];
  int order[$];
  int guard;
  int budget;
  int deadline;
  int worst;
  int runs;
  string name;

  max_cycles = 3000000;
  runs = 9;
  void'($value$plusargs("runs=%d", runs));
  codes[0] = '{458, 410, 10, 2, 0, 0};
  codes[1] = '{512, 504, 6, 2, 0, 0};
  codes[2] = '{255, 223, 8, 2, 0, 0};
  codes[3] = '{204, 172, 8, 3, 20, 0};
  // Profiles of each run in order, -1 ending a short run
  orders = '{
      '{0, 1, -1, -1, -1},
      '{1, 0, -1, -1, -1},
      '{0, 1, 0, -1, -1},
      '{1, 0, 1, -1, -1},
      '{2, 0, 3, -1, -1},
      '{3, 1, 2, 0, -1},
      '{0, 2, 1, 3, -1},
      '{1, 1, 0, 0, -1},
      '{2, 3, 0, 1, 2}
  };
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  sb.clear_soft();
  budget_clear();

  // Charge of the largest job, with its D + C and the other-profile allowance
  worst = 0;
  for (int p = 0; p < PROFILES; p++) begin
    int per_job;
    per_job = spec_charge(codes[p].n, codes[p].k, codes[p].eta, 0) + 2 * spec_bound_budget(
        codes[p].n, codes[p].k, codes[p].eta, 0) + admit_front(codes[p].n, codes[p].k);
    if (per_job > worst) worst = per_job;
  end
  $display("[%0d] soft_mixed_profiles: %0d runs, largest charge with allowance %0d", tb_cycle,
           runs, worst);

  for (int pass = 0; pass < 2; pass++) begin
    for (int p = 0; p < PROFILES; p++) begin
      guard  = soft_guard_min(codes[p].n) + 100 * p;
      budget = spec_bound_budget(codes[p].n, codes[p].k, codes[p].eta, 0);
      if (pass == 0) deadline = budget_deadline(codes[p], budget, guard, 0) + 3 * worst;
      else deadline = budget_deadline(codes[p], budget, guard, 1);
      budget_program(p, codes[p], budget, deadline, guard);
    end
    for (int r = 0; r < runs && r < 9; r++) begin
      order.delete();
      for (int i = 0; i < 5; i++) if (orders[r][i] >= 0) order.push_back(orders[r][i]);
      name = $sformatf("soft_mixed_profiles pass %0d run %0d", pass, r);
      budget_run(name, order, codes, words);
    end
    budget_report($sformatf("soft_mixed_profiles pass %0d", pass), codes);
    budget_clear();
  end

  report_distribution("soft_mixed_profiles", words);
  $display("soft_mixed_profiles: %s", sb.soft_summary());
  if (sb.soft_corrected == 0) sb.fail("soft_mixed_profiles: no word was soft corrected");
endtask
