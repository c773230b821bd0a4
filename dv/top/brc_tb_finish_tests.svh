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
