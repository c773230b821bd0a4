// Soft traffic of four mixed profiles

localparam int FINISH_WORDS = 150;
localparam int FINISH_STREAMS = 8;
localparam int FINISH_DEADLINE = 20000;
localparam int FINISH_GUARD = 600;
localparam int FINISH_BUDGET_MAX = 2999;

// Profiles 0 to 3: code, eta, threshold, largest erasure count of a failed word, OUT_PARITY
function automatic budget_code_t finish_code(int profile);
  case (profile)
    0: return '{512, 504, 6, 2, 2, 0};
    1: return '{96, 48, 3, 2, 10, 1};
    2: return '{458, 410, 4, 2, 0, 0};
    default: return '{20, 10, 2, 2, 2, 1};
  endcase
endfunction

// Profiles of a group that puts a (20, 10) job ahead of a (458, 410) job ahead of a (512, 504)
// job on each engine
localparam int FINISH_GROUP[6] = '{3, 3, 2, 2, 0, 0};

int finish_tally[PROFILES][6];

// Failed word that runs every test vector, so that its job holds the engine longest
function automatic brc_word finish_full_walk(int stream, int profile);
  brc_word w;
  int parity;
  parity = stim.prof[profile].n - stim.prof[profile].k;
  for (int attempt = 0; attempt < 20; attempt++) begin
    w = make_word(stream, profile, parity / 2 + 1 + rng.range(0, parity / 4), 0);
    if (!w.soft_possible) continue;
    w.soft_model();
    if (w.soft_rc != 1) break;
  end
  w.soft_need = SOFT_ANY;
  return w;
endfunction

// Beyond the hard radius half of the time, as a word that the soft path corrects late or one
// that it cannot correct
function automatic brc_word finish_word(int stream, int profile);
  if (rng.chance(50)) return passing_word(stream, profile);
  if (rng.chance(50)) return budget_failed_word(stream, profile, finish_code(profile));
  return finish_full_walk(stream, profile);
endfunction

// Profile of each word: at random, or with groups of the sharpened order spread through the
// run
function automatic void finish_profiles(bit sharp, ref int profiles[$], ref bit failed[$]);
  int group_at;
  profiles.delete();
  failed.delete();
  group_at = sharp ? rng.range(4, 12) : FINISH_WORDS;
  while (profiles.size() < FINISH_WORDS) begin
    if (profiles.size() >= group_at) begin
      for (int j = 0; j < 6 && profiles.size() < FINISH_WORDS; j++) begin
        profiles.push_back(FINISH_GROUP[j]);
        failed.push_back(1);
      end
      group_at = profiles.size() + rng.range(8, 24);
    end else begin
      profiles.push_back(rng.range(0, PROFILES - 1));
      failed.push_back(0);
    end
  end
endfunction

function automatic void finish_count(brc_word w);
  int p;
  p = w.profile;
  if (!w.soft_possible) return;
  if (!w.exp_soft) finish_tally[p][TALLY_REFUSED]++;
  else begin
    finish_tally[p][TALLY_ADMITTED]++;
    if (w.exp_reason == REASON_EXPIRED) finish_tally[p][TALLY_EXPIRED]++;
    else if (w.exp_outcome == OUTCOME_CORRECTED) finish_tally[p][TALLY_CORRECTED]++;
    else finish_tally[p][TALLY_SOFT_FAILED]++;
  end
endfunction

// Four soft profiles on DEADLINE 20,000 and EXPIRE_GUARD 600 with SOFT_BUDGET below 3,000,
// then 150 words back to back on eight streams
task automatic finish_run(bit sharp);
  brc_word words[$];
  brc_word w;
  budget_code_t code;
  int profiles[$];
  bit failed[$];
  int budget;
  int stream;
  string name;

  name = sharp ? "soft_finish_sharp" : "soft_finish_mixed";
  max_cycles = 200000;
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  sb.clear_soft();
  foreach (finish_tally[p, i]) finish_tally[p][i] = 0;

  // Program the profiles
  for (int p = 0; p < PROFILES; p++) begin
    code = finish_code(p);
    budget = rng.range(0, FINISH_BUDGET_MAX);
    soft_profile(p, code.n, code.k, code.eta, FINISH_DEADLINE,
                 FINISH_GUARD, budget, code.parity, code.thresh);
    $display("[%0d] %s: profile %0d (%0d,%0d) eta %0d SOFT_BUDGET %0d (D + C %0d) OUT_PARITY %0d",
             tb_cycle, name, p, code.n, code.k, code.eta, budget,
             spec_bound_budget(code.n, code.k, code.eta, 0),
             code.parity);
  end

  // Build the words
  finish_profiles(sharp, profiles, failed);
  foreach (profiles[i]) begin
    stream = rng.range(0, FINISH_STREAMS - 1);
    if (failed[i]) w = finish_full_walk(stream, profiles[i]);
    else w = finish_word(stream, profiles[i]);
    words.push_back(w);
  end

  // Send them back to back
  wait_input_ready();
  $display("[%0d] %s: %0d words on %0d streams", tb_cycle, name, words.size(), FINISH_STREAMS);
  send_all(words);
  drain_quiet(60000);

  // Summary of the run
  foreach (words[i]) finish_count(words[i]);
  for (int p = 0; p < PROFILES; p++)
    $display(
        "%s: profile %0d (%0d,%0d): admitted %0d, corrected %0d, soft failed %0d, refused %0d, expired %0d",
        name, p, finish_code(p).n, finish_code(p).k, finish_tally[p][TALLY_ADMITTED],
        finish_tally[p][TALLY_CORRECTED], finish_tally[p][TALLY_SOFT_FAILED],
        finish_tally[p][TALLY_REFUSED], finish_tally[p][TALLY_EXPIRED]);
  report_distribution(name, words);
  $display("[%0d] %s: %s", tb_cycle, name, sb.soft_summary());
  if (sb.soft_corrected == 0) sb.fail($sformatf("%s: no word was soft corrected", name));
endtask

task automatic test_soft_finish_mixed();
  finish_run(0);
endtask

task automatic test_soft_finish_sharp();
  finish_run(1);
endtask

`BRC_TB_TEST("soft_finish_mixed", test_soft_finish_mixed())
`BRC_TB_TEST("soft_finish_sharp", test_soft_finish_sharp())

// ------------------------------------------------------------------------
// Mixed codes on one engine at the admission estimate's two open cases

localparam int GAP_DEADLINE = 20000;
localparam int GAP_GUARD = 600;
localparam int GAP_ROUND_LIMIT = 30000;

int gap_late_corrected;

// Profiles of the brc_psel case: a long correction, a short tail and a long walk, with a
// (458, 410) job to fill engine 1 in the two-engine build
function automatic budget_code_t gap_psel_code(int profile);
  case (profile)
    0: return '{512, 464, 1, 2, 0, 0};
    1: return '{20, 16, 1, 2, 0, 0};
    2: return '{300, 276, 10, 2, 0, 0};
    default: return '{458, 410, 10, 2, 0, 0};
  endcase
endfunction

// Profiles of the preparation case: a walk whose charge J is within a few cycles of its run,
// a small charge, and a 48-parity job that spends its time in re-encoding
function automatic budget_code_t gap_prep_code(int profile);
  case (profile)
    0: return '{198, 186, 10, 2, 0, 0};
    1: return '{20, 16, 1, 2, 0, 0};
    2: return '{512, 464, 1, 2, 0, 0};
    default: return '{458, 410, 10, 2, 0, 0};
  endcase
endfunction

// Word that the model decodes at the last index of its walk, so that every interpolator runs
// its whole range before the job reaches brc_corr
function automatic brc_word gap_word(int stream, int profile, int erasures = 0);
  int eta_job;
  eta_job = brc_model_eta_job(stim.prof[profile].n, stim.prof[profile].k, stim.prof[profile].eta,
                              erasures);
  return soft_word_at(stream, profile, (1 << eta_job) - 1, erasures);
endfunction

// Selection and re-encoding bound from the decision, R + (n - k) + 1,024
function automatic int gap_prep_bound(budget_code_t code);
  return ceil4(code.n) + code.n - code.k + 1024;
endfunction

function automatic string gap_terms(budget_code_t code, int rho);
  return $sformatf(
      "(%0d,%0d) eta %0d rho %0d: J %0d D %0d C %0d prep %0d",
      code.n,
      code.k,
      code.eta,
      rho,
      spec_interval(code.n, code.k, code.eta, rho),
      spec_decision(code.n, code.k, code.eta, rho),
      spec_correction(code.n, code.k, rho),
      gap_prep_bound(code)
  );
endfunction

task automatic gap_program(string name, bit prep);
  budget_code_t code;
  for (int p = 0; p < PROFILES; p++) begin
    code = prep ? gap_prep_code(p) : gap_psel_code(p);
    soft_profile(p, code.n, code.k, code.eta, GAP_DEADLINE, GAP_GUARD, 0, code.parity,
                 code.thresh);
    $display("[%0d] %s: profile %0d %s", tb_cycle, name, p, gap_terms(code, 0));
  end
endtask

// Wait for the round's words, then read their records for the engines they were bound to
task automatic gap_settle(string name, brc_word words[$], brc_word late);
  drain_quiet(GAP_ROUND_LIMIT);
  model_push_done(words);
  pop_all_records(name);
  if (late.exp_soft && late.exp_outcome == OUTCOME_CORRECTED) gap_late_corrected++;
  wait_cycles(200);
endtask

function automatic string gap_left(brc_word w, brc_word first);
  return $sformatf("+%0d on engine %0d", w.t_last_out - first.t_last_in, w.rec_engine);
endfunction

// One round of the brc_psel case. A (512, 464) job L is corrected while two short jobs end
// their walks behind it, S1 of the same code with 40 erasures and S2 of (20, 16), so that
// brc_psel holds both. A (20, 16) job W then waits for S1 to enter brc_corr, which happens
// only at the end of L's commit, and the (300, 276) job X is admitted at the given offset
// from L's last input beat. X cannot start before S2 enters brc_corr, at the end of S1's
// commit. The (458, 410) job H goes to engine 1 with two engines, so that S1, S2 and W are
// bound to engine 0. X is bound to engine 0 because both estimates are then E_prep, or
// engine 0's is the smaller.
task automatic gap_psel_round(string name, int round, int offset);
  brc_word words[$];
  brc_word lead;
  brc_word s1;
  brc_word s2;
  brc_word hold;
  brc_word late;
  brc_word fill;
  longint hold_at;

  lead = gap_word(0, 0);
  fill = (SOFT_ENGINES > 1) ? gap_word(1, 3) : null;
  s1   = gap_word(2, 0, 40);
  s2   = gap_word(3, 1);
  hold = gap_word(4, 1);
  late = gap_word(5, 2);

  // X may meet four waiting jobs in the early rounds and be refused
  late.soft_need = SOFT_ANY;
  words = '{lead, s1, s2, hold, late};
  if (fill != null) words.push_back(fill);

  // Send L, H, S1 and S2 back to back
  wait_input_ready();
  det.send(lead);
  if (fill != null) det.send(fill);
  det.send(s1);
  det.send(s2);

  // Send W once L has surely left the queue, which keeps four jobs or fewer waiting
  hold_at = lead.t_last_in + HARD_LATENCY_MAX + gap_prep_bound(gap_psel_code(0));
  send_at(hold, hold_at);
  send_at(late, lead.t_last_in + offset);
  $display("[%0d] %s: round %0d, X sent at +%0d from L's last input beat", tb_cycle, name, round,
           offset);

  gap_settle(name, words, late);
  $display("%s: round %0d: L left at %s, S1 %s, S2 %s, W %s, X input at +%0d, left at %s%s",
           name, round, gap_left(lead, lead), gap_left(s1, lead), gap_left(s2, lead),
           gap_left(hold, lead), late.t_last_in - lead.t_last_in, gap_left(late, lead),
           (fill != null) ? $sformatf(", H %s", gap_left(fill, lead)) : "");
endtask

// One round of the preparation case. R, a (198, 186) walk, runs in the interpolators while
// the (20, 16) job W1 waits READY and the (512, 464) job W2 with 46 erasures waits behind it
// to be re-encoded. X, a second (512, 464) job of 46 erasures, is admitted at the given
// offset from R's last input beat, charged W1's and W2's Q behind R's start plus its J.
task automatic gap_prep_round(string name, int round, int offset);
  brc_word words[$];
  brc_word walk;
  brc_word front;
  brc_word behind;
  brc_word late;
  brc_word fill;

  walk  = gap_word(0, 0);
  fill  = (SOFT_ENGINES > 1) ? gap_word(1, 3) : null;
  front = gap_word(2, 1);
  behind = gap_word(3, 2, 46);
  late  = gap_word(4, 2, 46);
  late.soft_need = SOFT_ANY;
  words = '{walk, front, behind, late};
  if (fill != null) words.push_back(fill);

  wait_input_ready();
  det.send(walk);
  if (fill != null) det.send(fill);
  det.send(front);
  det.send(behind);
  send_at(late, walk.t_last_in + offset);
  $display("[%0d] %s: round %0d, X sent at +%0d from R's last input beat", tb_cycle, name, round,
           offset);

  gap_settle(name, words, late);
  $display("%s: round %0d: R left at %s, W1 %s, W2 %s, X input at +%0d, left at %s%s", name,
           round, gap_left(walk, walk), gap_left(front, walk), gap_left(behind, walk),
           late.t_last_in - walk.t_last_in, gap_left(late, walk),
           (fill != null) ? $sformatf(", H %s", gap_left(fill, walk)) : "");
endtask

// Rounds with X at offsets that step across the window in which the case forms. The window
// moves with the real preparation and correction times, which are known only as upper
// bounds, so the offsets cover it from its earliest position to its latest.
task automatic gap_run(bit prep);
  string name;
  int first;
  int step;
  int rounds;

  name = prep ? "soft_finish_prep" : "soft_finish_psel";
  max_cycles = 1000000;
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  sb.check_deadline = 1;
  sb.clear_soft();
  gap_late_corrected = 0;
  gap_program(name, prep);
  if (prep) $display("%s: W2 and X %s", name, gap_terms(gap_prep_code(2), 46));
  else $display("%s: S1 %s", name, gap_terms(gap_psel_code(0), 40));

  first  = prep ? 200 : 1500;
  step   = 150;
  rounds = prep ? 12 : 14;
  void'($value$plusargs("gap_first=%d", first));
  void'($value$plusargs("gap_step=%d", step));
  void'($value$plusargs("gap_rounds=%d", rounds));

  for (int round = 0; round < rounds; round++) begin
    if (prep) gap_prep_round(name, round, first + round * step);
    else gap_psel_round(name, round, first + round * step);
  end

  $display("[%0d] %s: %s, X corrected in %0d of %0d rounds", tb_cycle, name, sb.soft_summary(),
           gap_late_corrected, rounds);
  if (gap_late_corrected == 0) sb.fail($sformatf("%s: X was corrected in no round", name));
endtask

task automatic test_soft_finish_psel();
  gap_run(0);
endtask

task automatic test_soft_finish_prep();
  gap_run(1);
endtask

`BRC_TB_TEST("soft_finish_psel", test_soft_finish_psel())
`BRC_TB_TEST("soft_finish_prep", test_soft_finish_prep())
