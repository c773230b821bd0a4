// Soft admission bound scenarios

// ------------------------------------------------------------------------
// Admission terms

// Interval between jobs entering the interpolators, I + 25
function automatic int admit_interval(int n, int k, int eta);
  return brc_model_interp_occupancy(n, k, brc_model_eta_job(n, k, eta, 0), 0, P) + 25;
endfunction

// Estimated start of a job on an idle engine, counted from its admission: R + (n - k) + 1,024
function automatic int admit_front(int n, int k);
  return ceil4(n) + (n - k) + 1024;
endfunction

// Admission decision after the last input beat: the hard verdict at L = (n - k) + C + 6 from
// the eop row, a few cycles for the eop row and up to eight for the decision
function automatic int admit_verdict(int n, int k);
  return (n - k) + ceil_div(ceil4(n), 2) + 6 + 12;
endfunction

// Start spacing of back-to-back words of one code in the hard decoder
function automatic int admit_word_time(int n, int k);
  int spacing;
  spacing = ceil4(n);
  if (n - k > spacing) spacing = n - k;
  return (spacing > 4) ? spacing : 4;
endfunction

// Guarded urgency of a word alone in its stream, from its last input beat
function automatic int admit_urgency(int n, int k, int deadline, int guard);
  return deadline - ceil_div(k, 4) - guard;
endfunction

// ------------------------------------------------------------------------
// Runs of failed words against the admission bound

// Send runs of failed words back to back, each word on a stream of its own, and check that
// every admitted job is corrected and none expires. A short run starts on an idle soft path;
// a long one keeps brc_corr busy, so that jobs wait behind it.
//
// An estimate that charges each job ahead only I + 25 finishes SOFT_BUDGET after the later of
// the job's own selection and re-encoding and the first job's start plus I + 25 for each job
// ahead. brc_corr can take up to T_corr for every job ahead. DEADLINE puts the guarded urgency
// of every word at its own estimate plus share_percent of what that estimate leaves out for
// three jobs ahead, 3 (T_corr - I - 25), which for the fourth word of a run lies between the
// two finishes.
task automatic admit_bound_run(string name, int n, int k, int eta, int share_percent);
  brc_word run[$];
  brc_word words[$];
  int sizes[$];
  int eta_job;
  int interval;
  int t_int;
  int t_corr;
  int front;
  int verdict;
  int word_time;
  int guard;
  int budget;
  int deadline;
  int urgency;
  int fourth_estimate;
  int fourth_worst;
  int fourth_urgency;
  int admitted;
  int corrected;
  int refused;
  int expired;
  int stream;

  max_cycles = 600000;
  eta_job = brc_model_eta_job(n, k, eta, 0);
  interval = admit_interval(n, k, eta);
  t_int = brc_model_interp_latency(n, k, eta_job, 0, P);
  t_corr = brc_model_corr_latency(n, k, 0);
  front = admit_front(n, k);
  verdict = admit_verdict(n, k);
  word_time = admit_word_time(n, k);
  guard = soft_guard_min(n);
  budget = soft_budget_min(n, k, eta);
  urgency = verdict + front + budget + 3 * (t_corr - interval) * share_percent / 100;
  deadline = urgency + ceil_div(k, 4) + guard;

  // Fourth word of a run from idle, from the first word's last input beat
  fourth_estimate = verdict + front + ((word_time > interval) ? word_time : interval) * 3 + budget;
  fourth_worst = verdict + front + t_int + 4 * t_corr;
  fourth_urgency = 3 * word_time + urgency;
  $display("%s: (%0d,%0d) eta %0d eta_job %0d P %0d: I + 25 = %0d, T_corr = %0d, T_int = %0d",
           name, n, k, eta, eta_job, P, interval, t_corr, t_int);
  $display(
      "%s: fourth word of a run finishes at +%0d charging I + 25, at +%0d at T_corr a job; its Ug is +%0d",
      name, fourth_estimate, fourth_worst, fourth_urgency);
  $display(
      "%s: DEADLINE %0d EXPIRE_GUARD %0d SOFT_BUDGET %0d; a word's own estimate +%0d, its Ug +%0d",
      name, deadline, guard, budget, verdict + front + budget, admit_urgency(n, k, deadline, guard
      ));
  if (interval >= t_corr)
    sb.fail($sformatf("%s: the corrector is not the slower stage at (%0d,%0d)", name, n, k));
  if (fourth_urgency <= fourth_estimate || fourth_urgency >= fourth_worst)
    sb.fail($sformatf("%s: testbench: Ug of the fourth word outside the two finishes", name));
  soft_profile(0, n, k, eta, deadline, guard, budget);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.clear_soft();

  sizes  = '{4, 6, 16, 5, 24};
  stream = 0;
  foreach (sizes[r]) begin
    run.delete();
    for (int j = 0; j < sizes[r]; j++) begin
      brc_word w;
      w = soft_word_at(stream, 0, (1 << eta_job) - 1 - rng.range(0, (1 << eta_job) / P - 1));
      w.soft_need = (j == 0) ? SOFT_RESULT : SOFT_ANY;
      run.push_back(w);
      stream = (stream + 1) % STREAMS;
    end
    wait_input_ready();
    $display("[%0d] %s: run %0d of %0d failed words", tb_cycle, name, r, sizes[r]);
    send_all(run);
    drain_quiet(60000);
    admit_run_report(name, run, verdict);
    foreach (run[j]) words.push_back(run[j]);
  end

  // Tally and check every word
  admitted  = 0;
  corrected = 0;
  refused   = 0;
  expired   = 0;
  foreach (words[i]) begin
    brc_word w;
    w = words[i];
    if (w.t_last_out < 0) continue;
    if (!w.exp_soft) begin
      refused++;
      continue;
    end
    admitted++;
    if (w.exp_reason == REASON_EXPIRED) begin
      expired++;

      // Every word has a stream of its own and later words have later deadlines, so X cannot
      // grow after an admission unless a word of an earlier run is still in the block
      if (backlog_may_rise(w, admit_earliest(w), w.out.t_first))
        $display("%s: %s expired after other streams ahead of it gained words", name, w.describe());
      else
        sb.fail($sformatf("%s: admitted and then expired, latency %0d", w.describe(), w.latency));
    end else if (w.exp_outcome != OUTCOME_CORRECTED) begin
      sb.fail($sformatf(
              "%s: admitted but left %s %s", w.describe(), w.exp_outcome.name(), w.exp_reason.name()
              ));
    end else begin
      corrected++;
    end
  end
  $display("%s: %0d failed words, admitted %0d, corrected %0d, refused %0d, expired %0d", name,
           words.size(), admitted, corrected, refused, expired);
  $display("%s: %s", name, sb.soft_summary());
  if (refused == 0) sb.fail($sformatf("%s: no word was refused", name));
endtask

// Print each word of a run with the admitted jobs still in flight at its admission
function automatic void admit_run_report(string name, brc_word run[$], int verdict);
  longint decided;
  int ahead;
  string outcome;

  foreach (run[j]) begin
    brc_word w;
    w = run[j];
    decided = w.t_last_in + verdict;
    ahead = 0;
    for (int i = 0; i < j; i++) if (run[i].exp_soft && run[i].t_last_out > decided) ahead++;
    if (!w.exp_soft) outcome = "refused";
    else if (w.exp_reason == REASON_EXPIRED) outcome = "admitted, EXPIRED";
    else outcome = $sformatf("admitted, %s", w.exp_outcome.name());
    $display("%s:   word %0d stream %0d at +%0d: %0d admitted ahead; %s, latency %0d", name, j,
             w.stream, w.t_last_in - run[0].t_last_in, ahead, outcome, w.latency);
  end
endfunction

// ------------------------------------------------------------------------
// Scenarios

// (512, 504), eta 6: I + 25 = 316 against T_corr = 728. The fourth word of a run finishes at
// +3,410 charging I + 25 and at +4,498 at T_corr a job, and DEADLINE puts its Ug at +3,773.
task automatic test_soft_dr20();
  admit_bound_run("soft_dr20", 512, 504, 6, 75);
endtask

// (498, 482), eta 3: one vector an interpolator, I + 25 = 201 against T_corr = 763. The fourth
// word finishes at +3,124 charging I + 25 and at +4,534 at T_corr a job, and DEADLINE puts its
// Ug at +3,317.
task automatic test_soft_dr20_b();
  admit_bound_run("soft_dr20_b", 498, 482, 3, 25);
endtask
