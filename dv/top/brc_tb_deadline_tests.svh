// Deadline and admission bound scenarios

localparam int DEADLINE_GUARD = 284;
localparam int DEADLINE_JOB_DEADLINE = 30000;
localparam int DEADLINE_REACH = 1000;

// Cycle of a word's admission decision: its hard verdict, then the fifth cycle after it
function automatic longint admit_exact(brc_word w);
  return w.t_last_in + verdict_delay(w.n, w.k) + 5;
endfunction

// Guarded urgency of a stream whose words are all known: each word's deadline, less its guard
// and the output beats of the words up to it, at the lowest
function automatic longint planned_urgency(brc_word words[$]);
  longint lowest;
  int beats;
  lowest = 64'h7FFF_FFFF_FFFF_FFFF;
  beats  = 0;
  foreach (words[i]) begin
    beats += out_beats(words[i]);
    if (word_deadline(words[i]) - beats - words[i].prof.guard < lowest)
      lowest = word_deadline(words[i]) - beats - words[i].prof.guard;
  end
  return lowest;
endfunction

// Check that words that must be back to back on the input left no gap
function automatic bit back_to_back(string name, brc_word words[$]);
  int spacing;
  for (int i = 1; i < words.size(); i++) begin
    spacing = int'(words[i].t_last_in - words[i-1].t_last_in);
    if (spacing != ceil4(words[i].n)) begin
      sb.fail($sformatf(
              "%s: testbench: %s ended %0d cycles after the word before it, planned %0d",
              name,
              words[i].describe(),
              spacing,
              ceil4(
                  words[i].n
              )
              ));
      return 0;
    end
  end
  return 1;
endfunction

// ------------------------------------------------------------------------
// DR-36: (512, 464) with rho 46, where the root counter's pace sets every iteration

localparam int DR36_N = 512;
localparam int DR36_K = 464;
localparam int DR36_ETA = 10;
localparam int DR36_RHO = 46;
localparam int DR36_ROOM = 20;

// Estimated finish of a job at its decision, on an engine that is idle or holds one earlier
// job that is still waiting, with SOFT_BUDGET 0
function automatic longint dr36_estimate(longint decided, bit behind, longint first_decided,
                                         bit former);
  longint finish;
  int front;
  int run_time;
  int charge;
  int correction;
  front = admit_front(DR36_N, DR36_K);
  correction = spec_correction(DR36_N, DR36_K, DR36_RHO);
  run_time = spec_bound_budget(DR36_N, DR36_K, DR36_ETA, DR36_RHO);
  charge = spec_charge(DR36_N, DR36_K, DR36_ETA, DR36_RHO);

  // The bounds of release 1.2 charged the N forward iterations at d each
  if (former)
    run_time = spec_step(
        DR36_N, DR36_K, DR36_RHO
    ) * (DR36_N - DR36_K - DR36_RHO) + 25 - 9 + ceil_div(
        DR36_N, 18
    ) + correction;
  finish = decided + front + run_time;
  if (behind) begin
    if (first_decided + front + charge + run_time > finish)
      finish = first_decided + front + charge + run_time;
    if (decided + charge + correction > finish) finish = decided + charge + correction;
  end
  return finish;
endfunction

// Word with rho erasures that fails the hard verdict and that the model corrects. With two
// parity symbols left the hard decoder often miscorrects, so many words are tried. Every vector
// has an interpolator of its own, so the chosen index does not change the timing.
function automatic brc_word dr36_word(int stream, int profile);
  brc_word w;
  for (int attempt = 0; attempt < 200; attempt++) begin
    w = soft_word(stream, profile, rng.range(0, 3), DR36_RHO);
    if (!w.soft_possible) continue;
    w.soft_model();
    if (w.soft_rc == 1) break;
  end
  if (!w.soft_possible || w.soft_rc != 1)
    sb.fail($sformatf(
            "soft_dr36: testbench: no rho %0d word found that the model corrects", DR36_RHO));
  w.soft_need = SOFT_ANY;
  return w;
endfunction

// One pair: a first job with DR36_ROOM cycles of room, and a second one word later whose
// estimate lies room cycles inside its limit, or outside it when room is negative
task automatic dr36_pair(int run, int room);
  brc_word first;
  brc_word second;
  longint first_decided;
  longint decided;
  longint estimate[2];
  longint former[2];
  longint limit[2];
  longint finish;
  int backlog;
  int guard;
  int beats;
  int spacing;
  int deadline[2];
  bit two_engines;
  bit expect_admit;
  string what;

  guard = soft_guard_min(DR36_N);
  beats = ceil_div(DR36_K, 4);
  spacing = ceil4(DR36_N);
  two_engines = SOFT_ENGINES > 1;

  // Plan the deadlines from the planned spacing; the checks below use the actual one
  first_decided = verdict_delay(DR36_N, DR36_K) + 5;
  decided = first_decided + spacing;
  estimate[0] = dr36_estimate(first_decided, 0, first_decided, 0);
  deadline[0] = int'(estimate[0] + DR36_ROOM + 3 + beats + guard);
  estimate[1] = dr36_estimate(decided, !two_engines, first_decided, 0);
  deadline[1] = int'(estimate[1] + room + 3 + beats + guard - spacing);

  // The first word's beats count ahead of the second when its urgency is not later
  if (deadline[0] <= deadline[1] + spacing) deadline[1] += beats;
  soft_profile(0, DR36_N, DR36_K, DR36_ETA, deadline[0], guard, 0);
  soft_profile(1, DR36_N, DR36_K, DR36_ETA, deadline[1], guard, 0);
  first  = dr36_word(2 * run + 1, 0);
  second = dr36_word(2 * run + 2, 1);
  wait_input_ready();
  $display("[%0d] soft_dr36 run %0d: two rho %0d words back to back, DEADLINE %0d and %0d",
           tb_cycle, run, DR36_RHO, deadline[0], deadline[1]);
  send_all('{first, second});
  drain(20000);
  if (!back_to_back("soft_dr36", '{first, second})) return;

  // Estimates and limits at the actual decisions, with the corrected bounds and the former ones
  first_decided = admit_exact(first);
  decided = admit_exact(second);
  estimate[0] = dr36_estimate(first_decided, 0, first_decided, 0);
  former[0] = dr36_estimate(first_decided, 0, first_decided, 1);
  estimate[1] = dr36_estimate(decided, !two_engines, first_decided, 0);
  former[1] = dr36_estimate(decided, !two_engines, first_decided, 1);
  limit[0] = word_deadline(first) - beats - guard - 3;
  backlog = (word_deadline(first) <= word_deadline(second)) ? beats : 0;
  limit[1] = word_deadline(second) - beats - guard - 3 - backlog;
  foreach (limit[i]) begin
    brc_word w;
    w = (i == 0) ? first : second;
    $display(
        "soft_dr36 run %0d: %s: estimate +%0d (former bounds +%0d), limit +%0d, room %0d; %s %s, latency %0d",
        run, w.describe(), estimate[i] - w.t_last_in, former[i] - w.t_last_in,
        limit[i] - w.t_last_in, limit[i] - estimate[i], w.exp_outcome.name(), w.exp_reason.name(),
        w.latency);
  end

  // Check each decision against the corrected estimate, and each admitted job's finish
  foreach (limit[i]) begin
    brc_word w;
    w = (i == 0) ? first : second;
    expect_admit = estimate[i] <= limit[i];
    what = expect_admit ? "admitted" : "refused";
    if (limit[i] - estimate[i] < 4 && estimate[i] - limit[i] < 4) begin
      sb.fail($sformatf(
              "soft_dr36: testbench: %s decided within 4 cycles of its limit", w.describe()));
    end else if (w.exp_soft != expect_admit) begin
      sb.fail($sformatf(
              "soft_dr36: %s: %s, the corrected estimate +%0d against the limit +%0d says %s",
              w.describe(),
              w.exp_soft ? "admitted" : "refused",
              estimate[i] - w.t_last_in,
              limit[i] - w.t_last_in,
              what
              ));
    end
    if (!w.exp_soft) continue;
    finish = estimate[i] + brc_model_out_latency(DR36_N, DR36_K, 0);
    if (w.exp_outcome != OUTCOME_CORRECTED)
      sb.fail($sformatf(
              "soft_dr36: %s: admitted but left %s %s",
              w.describe(),
              w.exp_outcome.name(),
              w.exp_reason.name()
              ));
    if (w.t_last_out > finish)
      sb.fail($sformatf(
              "soft_dr36: %s: last output beat at +%0d, after the estimate and the output (+%0d)",
              w.describe(),
              w.latency,
              finish - w.t_last_in
              ));
  end
endtask

task automatic test_soft_dr36();
  int interval;
  int decision;
  int correction;
  int spec_time;

  max_cycles = 200000;
  interval = spec_interval(DR36_N, DR36_K, DR36_ETA, DR36_RHO);
  decision = spec_decision(DR36_N, DR36_K, DR36_ETA, DR36_RHO);
  correction = spec_correction(DR36_N, DR36_K, DR36_RHO);
  spec_time = brc_model_interp_latency(
      DR36_N, DR36_K, brc_model_eta_job(DR36_N, DR36_K, DR36_ETA, DR36_RHO), DR36_RHO, P) +
      brc_model_corr_latency(DR36_N, DR36_K, DR36_RHO);
  $display(
      "[%0d] soft_dr36: (%0d,%0d) rho %0d: J %0d, D %0d, C %0d, D + C %0d against T_int + T_corr %0d, %0d soft engines",
      tb_cycle, DR36_N, DR36_K, DR36_RHO, interval, decision, correction, decision + correction,
      spec_time, SOFT_ENGINES);
  if (decision + correction < spec_time)
    sb.fail("soft_dr36: D + C below the job's own T_int + T_corr");
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  dr36_pair(0, -DR36_ROOM);
  dr36_pair(1, DR36_ROOM);
  $display("soft_dr36: %s", sb.soft_summary());
endtask

// ------------------------------------------------------------------------
// DR-37: streams whose guarded urgency falls while other streams hold output beats ahead
//
// The words that pull the urgency have a DEADLINE far below the jobs', more than the 12 cycles
// within which every deadline holds in general. No word with an earlier latest start joins after
// them, so every deadline must still hold.

// Profile of the soft jobs, and short-deadline profiles for the words that pull the urgency
task automatic dr37_profiles(int deadlines[$]);
  int budget;
  budget = soft_budget_min(458, 410, 10);
  soft_profile(0, 458, 410, 10, DEADLINE_JOB_DEADLINE, DEADLINE_GUARD, budget);
  foreach (deadlines[i]) soft_profile(i + 1, 458, 410, 10, deadlines[i], DEADLINE_GUARD, budget);
endtask

// Cycles from a job's last input beat to the point where the words that pull its stream's
// urgency join. The job is in the interpolators by then, so it is not expired at once as a
// waiting job that cannot finish.
function automatic int dr37_join();
  return soft_t_prep(458, 410, 10) + brc_model_out_latency(458, 410, 0) + 200;
endfunction

// Cycles from a passing word's last input beat to its first output beat on an idle block
task automatic dr37_first_out(output int cycles);
  brc_word w;
  w = passing_word(0, 0);
  send_all('{w});
  drain_quiet(2000);
  cycles = int'(w.out.t_first - w.t_last_in);
endtask

// Send words back to back so that the first one's last beat is taken at the given cycle
task automatic dr37_send_from(brc_word words[$], longint last_beat);
  send_at(words[0], last_beat - ceil4(words[0].n));
  if (words[0].t_last_in != last_beat)
    sb.fail($sformatf(
            "testbench: %s: last beat at %0d, planned %0d",
            words[0].describe(),
            words[0].t_last_in,
            last_beat
            ));
  for (int i = 1; i < words.size(); i++) det.send(words[i]);
endtask

// Streams A and B each hold a soft job in the interpolators, or B's job waits behind A's with
// one engine. A word with a short deadline joins each stream, so that both streams reach their
// guarded urgency U in the same cycle, while a word of a third stream is on the port. Without
// the beats of A counted for B, the port sends that word, then A's two words and B's two, and
// B's second word misses its deadline.
task automatic test_deadline_dr37_pair();
  brc_word jobs[2];
  brc_word followers[2];
  brc_word other;
  longint reach;
  longint urgency[2];
  int first_out;
  int spacing;
  int beats;
  int join_at;
  int deadlines[$];

  max_cycles = 200000;
  spacing = ceil4(458);
  beats = ceil_div(410, 4);
  join_at = dr37_join();
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;

  // Each follower's deadline puts U at join_at + DEADLINE_REACH after the first job's last beat
  deadlines.push_back(DEADLINE_REACH + 2 * beats + DEADLINE_GUARD);
  deadlines.push_back(deadlines[0] - spacing);
  dr37_profiles(deadlines);
  dr37_first_out(first_out);

  for (int s = 0; s < 2; s++) begin
    jobs[s] = soft_word_at(1 + s, 0, 1023 - 20 * s);
    jobs[s].soft_need = SOFT_EXPIRE;
    followers[s] = passing_word(1 + s, 1 + s);
  end
  other = passing_word(3, 0);
  wait_input_ready();
  $display(
      "[%0d] deadline_dr37_pair: jobs on streams 1 and 2, words with DEADLINE %0d and %0d behind them at +%0d, a stream 3 word leaving just before U",
      tb_cycle, deadlines[0], deadlines[1], join_at);
  send_all('{jobs[0], jobs[1]});
  reach = jobs[0].t_last_in + join_at + DEADLINE_REACH;
  dr37_send_from('{followers[0], followers[1]}, jobs[0].t_last_in + join_at);

  // Place the third stream's word so that its first output beat comes just before U
  dr37_send_from('{other}, reach - 5 - first_out);
  drain(30000);
  if (!back_to_back("deadline_dr37_pair", '{jobs[0], jobs[1]})) return;
  if (!back_to_back("deadline_dr37_pair", '{followers[0], followers[1]})) return;

  urgency[0] = planned_urgency('{jobs[0], followers[0]});
  urgency[1] = planned_urgency('{jobs[1], followers[1]});
  $display("deadline_dr37_pair: Ug at +%0d and +%0d; stream 3 word out from U + %0d",
           urgency[0] - jobs[0].t_last_in, urgency[1] - jobs[0].t_last_in,
           other.out.t_first - reach);
  foreach (jobs[s])
    $display(
        "deadline_dr37_pair: stream %0d: job out from U + %0d to U + %0d, its follower to U + %0d (deadline U + %0d)",
        jobs[s].stream,
        jobs[s].out.t_first - reach,
        jobs[s].t_last_out - reach,
        followers[s].t_last_out - reach,
        word_deadline(
            followers[s]
        ) - reach
    );
  if (urgency[0] != reach || urgency[1] != reach)
    sb.fail("deadline_dr37_pair: testbench: the two streams do not reach their urgency at U");
endtask

// Stream B holds a soft job with four words behind it whose deadlines bring its urgency just
// ahead of stream A's, whose job has one word with a short deadline behind it. Without B's
// beats counted for A, A expires while B's released backlog drains ahead of it, and A's second
// word misses its deadline.
task automatic test_deadline_dr37_drain();
  brc_word jobs[2];
  brc_word later[$];
  brc_word stream_b[$];
  longint urgency_a;
  longint urgency_b;
  longint reach;
  int spacing;
  int beats;
  int join_at;
  int deadlines[$];

  max_cycles = 200000;
  spacing = ceil4(458);
  beats = ceil_div(410, 4);
  join_at = dr37_join();
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;

  // Four words of B, then the word of A. The first of B's words sets B's urgency at join_at +
  // DEADLINE_REACH after job A's last beat, and A's word sets A's 50 cycles later.
  deadlines.push_back(DEADLINE_REACH + 50 - 4 * spacing + 2 * beats + DEADLINE_GUARD);
  deadlines.push_back(DEADLINE_REACH + 2 * beats + DEADLINE_GUARD);
  dr37_profiles(deadlines);

  for (int s = 0; s < 2; s++) begin
    jobs[s] = soft_word_at(1 + s, 0, 1023 - 20 * s);
    jobs[s].soft_need = SOFT_EXPIRE;
  end
  for (int i = 0; i < 4; i++) later.push_back(passing_word(2, 2));
  later.push_back(passing_word(1, 1));
  wait_input_ready();
  $display(
      "[%0d] deadline_dr37_drain: jobs on streams 1 and 2; at +%0d four DEADLINE %0d words of stream 2 and a DEADLINE %0d word of stream 1",
      tb_cycle, join_at, deadlines[1], deadlines[0]);
  send_all('{jobs[0], jobs[1]});
  reach = jobs[0].t_last_in + join_at + DEADLINE_REACH;
  dr37_send_from(later, jobs[0].t_last_in + join_at);
  drain(30000);
  if (!back_to_back("deadline_dr37_drain", '{jobs[0], jobs[1]})) return;
  if (!back_to_back("deadline_dr37_drain", later)) return;

  stream_b.push_back(jobs[1]);
  for (int i = 0; i < 4; i++) stream_b.push_back(later[i]);
  urgency_a = planned_urgency('{jobs[0], later[4]});
  urgency_b = planned_urgency(stream_b);
  $display("deadline_dr37_drain: Ug of stream 2 at +%0d, of stream 1 at +%0d",
           urgency_b - jobs[0].t_last_in, urgency_a - jobs[0].t_last_in);
  foreach (jobs[s])
    $display(
        "deadline_dr37_drain: %s: out from %0d to %0d after stream 2's Ug",
        jobs[s].describe(),
        jobs[s].out.t_first - reach,
        jobs[s].t_last_out - reach
    );
  foreach (later[i])
    $display(
        "deadline_dr37_drain: %s: out from %0d to %0d after stream 2's Ug, deadline at %0d",
        later[i].describe(),
        later[i].out.t_first - reach,
        later[i].t_last_out - reach,
        word_deadline(
            later[i]
        ) - reach
    );
  if (urgency_b != reach || urgency_a != reach + 50)
    sb.fail("deadline_dr37_drain: testbench: the streams do not reach their urgency as planned");
endtask

// ------------------------------------------------------------------------
// Deadline run with 4% of the words failing, the figure of one engine against two

task automatic test_deadline4_soft();
  int count;
  count = 640;
  void'($value$plusargs("words=%d", count));
  soft_deadline_run("deadline4_soft", count, 2, 4);
endtask

`BRC_TB_TEST("soft_dr36", test_soft_dr36())
`BRC_TB_TEST("deadline_dr37_pair", test_deadline_dr37_pair())
`BRC_TB_TEST("deadline_dr37_drain", test_deadline_dr37_drain())
`BRC_TB_TEST("deadline4_soft", test_deadline4_soft())
