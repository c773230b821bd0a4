// Soft-path scenarios

// Store read data on its way from brc_obuf to the commit (brc_top's cm_rd_data in builds with the
// soft path). tb.f defines BRC_TB_COMMIT_RDATA as its hierarchical name.

localparam int SOFT_REQUIRED_LATENCY = 8500;
localparam int SOFT_REQUIRED_INTERVAL = 5100;
localparam int SOFT_STRONG_MIN = 12;

// ------------------------------------------------------------------------
// Soft latency terms

function automatic int ceil_div(int value, int divisor);
  return (value + divisor - 1) / divisor;
endfunction

// Selection and re-encoding, T_sel + T_reenc: the model's T_soft less its other terms
function automatic int soft_t_prep(int n, int k, int eta_job);
  return brc_model_soft_latency_out(n, k, eta_job, 0, P, 0) -
      brc_model_interp_latency(n, k, eta_job, 0, P) - brc_model_corr_latency(n, k, 0) -
      brc_model_out_latency(n, k, 0);
endfunction

// ------------------------------------------------------------------------
// Admission terms, for a job of its own code, eta and rho

// One backward-forward iteration, d
function automatic int spec_step(int n, int k, int rho);
  return ceil_div(n - k - rho + 2, 2) + 4;
endfunction

// Interval bound J. Every iteration is charged at s, the slower of d and the root counter's
// pace, and the first vector's forward pass at least its bound F.
function automatic int spec_interval(int n, int k, int eta, int rho);
  int points;
  int group;
  int cost;
  int first;
  points = n - k - rho;
  group  = (1 << brc_model_eta_job(n, k, eta, rho)) / P;
  if (group < 1) group = 1;
  cost = spec_step(n, k, rho);
  if (ceil_div(n, 18) > cost) cost = ceil_div(n, 18);
  first = (points + 2) * (points + 2) / 4 + 4 * points + 31;
  if (points * cost > first) first = points * cost;
  return first + (group - 1) * cost + 25;
endfunction

// Decision bound D, from the start in brc_interp
function automatic int spec_decision(int n, int k, int eta, int rho);
  return spec_interval(n, k, eta, rho) - 9 + ceil_div(n, 18);
endfunction

// Correction and commit C
function automatic int spec_correction(int n, int k, int rho);
  return brc_model_corr_latency(n, k, rho) + 4;
endfunction

// SOFT_BUDGET from which the admission estimate bounds a job's finish: the job reaches
// brc_corr within D of its start and leaves it within C
function automatic int spec_bound_budget(int n, int k, int eta, int rho);
  return spec_decision(n, k, eta, rho) + spec_correction(n, k, rho);
endfunction

// SOFT_BUDGET at the job's own bound D + C, and the advised EXPIRE_GUARD. A smaller SOFT_BUDGET
// is charged as D + C.
function automatic int soft_budget_min(int n, int k, int eta);
  return spec_bound_budget(n, k, eta, 0);
endfunction

// With two engines up to ten pending jobs expire one a cycle, so the last word is final three
// cycles later than with one
function automatic int soft_guard_min(int n);
  return ceil4(n) + ((SOFT_ENGINES > 1) ? 172 : 169);
endfunction

// ------------------------------------------------------------------------
// Soft profiles and words

task automatic soft_profile(int profile, int n, int k, int eta, int deadline, int guard, int budget,
                            bit parity = 0, int thresh = 2);
  brc_tb_profile_t prof;
  prof = tb_profile_of(PROFILE_RESET0);
  prof.n = n;
  prof.k = k;
  prof.eta = eta;
  prof.thresh = thresh;
  prof.deadline = deadline;
  prof.guard = guard;
  prof.budget = budget;
  prof.enable = 1;
  prof.soft_en = 1;
  prof.retain = 0;
  prof.out_parity = parity;
  program_profile(profile, prof);
endtask

function automatic int strong_llr(int bit_value);
  return stim.llr_for(bit_value, rng.range(SOFT_STRONG_MIN, 16));
endfunction

// Word that fails the hard verdict and that the soft decoder corrects by taking the second
// symbol at every rank of fix_mask. Ranked symbols carry one weak bit each, with reliability
// rising by rank, or all tied so that position decides. As many strong errors as the soft
// radius allows sit elsewhere, so that no lower test vector passes.
function automatic brc_word soft_word(int stream, int profile, int fix_mask, int erasures = 0,
                                      int tied = 0);
  brc_word w;
  int parity;
  int eta_job;
  int radius;
  int positions[$];
  int ranked[$];
  int errors[$];
  int erased[$];
  int pos;
  int pattern;
  int bit_value;
  int weak_bit;
  int reliability;

  w = stim.new_word(stream, profile);
  parity = w.n - w.k;
  eta_job = brc_model_eta_job(w.n, w.k, w.prof.eta, erasures);
  radius = (parity - erasures) / 2;

  // Strong LLRs everywhere
  for (int i = 0; i < w.n; i++)
  for (int b = 0; b < 10; b++) w.llr[10*i+b] = strong_llr((w.cw[i] >> b) & 1);

  // Positions of erasures, ranked or tied symbols, and errors
  stim.pick_positions(w.n, erasures + eta_job + tied + radius, positions);
  foreach (positions[j]) begin
    if (j < erasures) erased.push_back(positions[j]);
    else if (j < erasures + eta_job + tied) ranked.push_back(positions[j]);
    else errors.push_back(positions[j]);
  end

  // With ties the ranks follow position, lowest first
  if (tied > 0) ranked.sort();
  foreach (ranked[r]) begin
    pos = ranked[r];
    weak_bit = rng.range(0, 9);
    reliability = (tied > 0) ? 3 : r + 1;
    bit_value = (w.cw[pos] >> weak_bit) & 1;
    if (r < eta_job && fix_mask[r]) bit_value = bit_value ^ 1;
    w.llr[10*pos+weak_bit] = stim.llr_for(bit_value, reliability);
  end
  foreach (errors[j]) begin
    pos = errors[j];
    pattern = rng.range(1, 1023);
    for (int b = 0; b < 10; b++) w.llr[10*pos+b] = strong_llr(((w.cw[pos] ^ pattern) >> b) & 1);
  end
  foreach (erased[j]) stim.make_erasure(w, erased[j]);

  w.inj_errors   = radius + $countones(fix_mask);
  w.inj_erasures = erasures;
  stim.predict(w);
  return w;
endfunction

// Soft word whose chosen test vector has the given index, checked with the model
function automatic brc_word soft_word_at(int stream, int profile, int index, int erasures = 0,
                                         int tied = 0);
  brc_word w;
  for (int attempt = 0; attempt < 8; attempt++) begin
    w = soft_word(stream, profile, index ^ (index >> 1), erasures, tied);
    if (!w.soft_possible) continue;
    w.soft_model();
    if (w.soft_rc == 1 && w.soft_tv == index) break;
  end
  if (!w.soft_possible || w.soft_rc != 1 || w.soft_tv != index)
    sb.fail($sformatf(
            "testbench: no word found that the model decodes at index %0d (rc %0d index %0d)",
            index,
            w.soft_rc,
            w.soft_tv
            ));
  w.soft_need = SOFT_RESULT;
  return w;
endfunction

// Channel word that fails the hard verdict and can be admitted
function automatic brc_word channel_failure(int stream, int profile, int kind);
  brc_word w;
  int tries;
  tries = 0;
  do begin
    w = stim.new_word(stream, profile);
    if (kind == MODEL_CHANNEL_AWGN) stim.channel(w, kind, 600, 100);
    else stim.channel(w, kind, 650, rng.range(300, 500));
    stim.predict(w);
    tries++;
  end while (!w.soft_possible && tries < 200);
  if (!w.soft_possible) sb.fail("testbench: channel gave no admissible failing word");
  return w;
endfunction

// Send words one at a time with the soft engine idle in between
task automatic send_one_by_one(brc_word words[$], int limit = 30000);
  foreach (words[i]) begin
    send_all('{words[i]});
    drain_quiet(limit);
  end
endtask

// Wait until every accepted word has left
task automatic drain_quiet(longint limit);
  longint start;
  start = tb_cycle;
  while (sb.outstanding() > 0 && tb_cycle - start < limit) @(posedge clk);
  if (sb.outstanding() > 0) sb.report_pending();
  wait_cycles(8);
endtask

// Send a word so that its first beat is offered at the given edge or later
task automatic send_at(brc_word w, longint target);
  while (tb_cycle < target) @(posedge clk);
  det.send(w);
endtask

function automatic string soft_line(brc_word w);
  return $sformatf(
      "%s: rho %0d, %s %s path %b, model index %0d, latency %0d",
      w.describe(),
      w.exp_rho,
      w.exp_outcome.name(),
      w.exp_reason.name(),
      {
        1'b0, w.exp_soft
      },
      w.soft_tv,
      w.latency
  );
endfunction

// ------------------------------------------------------------------------
// Scenarios

// Worst words one at a time on an idle engine: rho 0 and the chosen vector late in the last
// interpolator's range, so that every interpolator walks its whole range
task automatic test_soft_latency();
  brc_word words[$];
  int indices[$];
  int bound;
  int worst;
  int budget;
  int guard;

  max_cycles = 300000;
  guard = soft_guard_min(458);
  budget = soft_budget_min(458, 410, 10);
  soft_profile(0, 458, 410, 10, 30000, guard, budget);
  soft_profile(1, 512, 464, 10, 30000, soft_guard_min(512), soft_budget_min(512, 464, 10));
  indices = '{1023, 1022, 1000, 961, 897};
  foreach (indices[i]) words.push_back(soft_word_at(i, 0, indices[i]));
  words.push_back(soft_word_at(8, 1, 1023));
  words.push_back(soft_word_at(9, 1, 960));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display(
      "[%0d] soft_latency: %0d words sent one at a time, chosen indices in the last interpolator",
           tb_cycle, words.size());
  send_one_by_one(words);

  worst = 0;
  foreach (words[i]) begin
    bound = brc_model_soft_latency_out(words[i].n, words[i].k, words[i].soft_eta_job, 0, P, 0);
    $display("soft latency: %0d cycles, (%0d,%0d) index %0d, specification bound %0d",
             words[i].latency, words[i].n, words[i].k, words[i].soft_tv, bound);
    if (words[i].t_last_out < 0 || !words[i].exp_soft) continue;
    if (words[i].latency > bound)
      sb.fail($sformatf(
              "%s: soft latency %0d above the specification's %0d",
              words[i].describe(),
              words[i].latency,
              bound
              ));
    if (words[i].n == 458 && words[i].latency > worst) worst = words[i].latency;
  end
  if (worst > SOFT_REQUIRED_LATENCY)
    sb.fail($sformatf("soft latency %0d at (458, 410) above %0d", worst, SOFT_REQUIRED_LATENCY));
  $display("soft latency: %0d cycles worst at (458, 410), eta 10, P %0d (required %0d)", worst, P,
           SOFT_REQUIRED_LATENCY);
endtask

// Saturated soft queue: a new failing word follows every soft result, so that three or four
// jobs always wait and nothing else uses the output
task automatic test_soft_interval();
  brc_word words[$];
  longint outs[$];
  int spacing;
  int worst;
  longint total;
  int jobs;
  int next_stream;
  int interval_spec;

  max_cycles = 400000;
  jobs = 11;
  interval_spec = brc_model_interp_occupancy(458, 410, 10, 0, P) + 25;
  soft_profile(0, 458, 410, 10, 60000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  for (int i = 0; i < jobs; i++) words.push_back(soft_word_at(i, 0, 1023 - rng.range(0, 60)));
  $display("[%0d] soft_interval: %0d worst words, four back to back, then one per result",
           tb_cycle, jobs);
  send_all(words[0:3]);
  next_stream = 4;
  while (next_stream < jobs) begin
    int done;
    longint waited_from;
    done = sb.soft_corrected + sb.soft_failed + sb.soft_expired;
    waited_from = tb_cycle;
    while (sb.soft_corrected + sb.soft_failed + sb.soft_expired == done &&
           tb_cycle - waited_from < 4 * SOFT_REQUIRED_LATENCY)
    @(posedge clk);
    if (sb.soft_corrected + sb.soft_failed + sb.soft_expired == done) begin
      sb.fail($sformatf("soft_interval: no soft result for %0d cycles", tb_cycle - waited_from));
      break;
    end
    send_all('{words[next_stream]});
    next_stream++;
  end
  drain(60000);

  // Spacing between consecutive results
  foreach (words[i])
    if (words[i].t_last_out >= 0 && words[i].exp_soft) outs.push_back(words[i].t_last_out);
  outs.sort();
  worst = 0;
  total = 0;
  for (int i = 1; i < outs.size(); i++) begin
    spacing = int'(outs[i] - outs[i-1]);
    total += spacing;
    if (spacing > worst) worst = spacing;
  end
  if (outs.size() < jobs) sb.fail($sformatf("soft_interval: only %0d soft results", outs.size()));
  if (outs.size() > 1)
    $display(
        "soft interval: %0d cycles worst, %0.1f mean over %0d jobs (required %0d, I + 25 = %0d)",
        worst,
        real'(total) / (outs.size() - 1),
        outs.size(),
        SOFT_REQUIRED_INTERVAL,
        interval_spec
    );
  if (worst > SOFT_REQUIRED_INTERVAL)
    sb.fail($sformatf("soft interval %0d above %0d", worst, SOFT_REQUIRED_INTERVAL));
  if (worst > interval_spec)
    sb.fail($sformatf(
            "soft interval %0d above the specification's I + 25 = %0d", worst, interval_spec));
endtask

// Deadline run with the soft path over 32 streams, a share of the words failing the hard
// verdict. The deadline lets a failed word wait for one job ahead of it.
task automatic soft_deadline_run(string name, int count, int awgn_percent, int failing_percent);
  brc_word words[$];
  brc_word round[$];
  longint stalls_before;
  int failed;
  int late;
  int guard;
  int budget;
  int deadline;
  int admitted;

  max_cycles = 2000000;
  guard = soft_guard_min(458);
  budget = soft_budget_min(458, 410, 10);
  deadline = brc_model_soft_latency_out(458, 410, 10, 0, P, 0) + guard +
      brc_model_interp_occupancy(458, 410, 10, 0, P) + 25;
  soft_profile(0, 458, 410, 10, deadline, guard, budget);

  // Build the words round by round, a word on every stream in random order
  failed = 0;
  while (words.size() < count) begin
    round.delete();
    for (int s = 0; s < STREAMS; s++) begin
      brc_word w;
      int kind;
      kind = rng.range(0, 99);
      if (kind < awgn_percent) w = channel_failure(s, 0, MODEL_CHANNEL_AWGN);
      else if (kind < failing_percent) w = channel_failure(s, 0, MODEL_CHANNEL_BURST);
      else w = passing_word(s, 0);
      if (w.exp_outcome == OUTCOME_UNCORRECTABLE) failed++;
      round.push_back(w);
    end
    shuffle_words(round);
    foreach (round[i]) if (words.size() < count) words.push_back(round[i]);
  end
  $display(
      "[%0d] %s: %0d words over 32 streams, %0d fail hard decoding (%0.1f%%), DEADLINE %0d EXPIRE_GUARD %0d SOFT_BUDGET %0d",
      tb_cycle, name, words.size(), failed, 100.0 * failed / words.size(), deadline, guard, budget);

  sb.clear_soft();
  sb.check_deadline = 1;
  det.gap_percent = 0;
  det.random_tail_user = 1;
  out.set_mode(READY_ALWAYS);
  wait_input_ready();
  stalls_before = det.stall_cycles;
  send_all(words);
  drain(100000);

  late = 0;
  foreach (words[i])
    if (words[i].t_last_out >= 0 && words[i].latency > words[i].prof.deadline) late++;
  admitted = sb.soft_corrected + sb.soft_failed + sb.soft_expired + sb.soft_integrity;
  report_distribution(name, words);
  $display("%s: %s", name, sb.soft_summary());
  $display("%s: input stall cycles %0d, words past their deadline %0d", name,
           det.stall_cycles - stalls_before, late);
  $display("%s: %0d soft engines: admitted %0d, corrected %0d, refused %0d, expired %0d", name,
           SOFT_ENGINES, admitted, sb.soft_corrected, sb.soft_not_admitted, sb.soft_expired);

  // Back-to-back words hold three or four store slots and a soft job holds one more, so with
  // eight slots the free count is at the reserve of four and every job expires
  if (sb.soft_corrected == 0 && OBUF_SLOTS > 8)
    sb.fail($sformatf("%s: no word was soft corrected", name));
endtask

task automatic test_deadline5_soft();
  int count;
  count = 1500;
  void'($value$plusargs("words=%d", count));
  soft_deadline_run("deadline5_soft", count, 3, 5);
endtask

// Failing channel words decoded one at a time; their LLRs and results go to a file for the
// brute-force Chase check
task automatic test_chase();
  int profiles[4][5] = '{
      '{458, 410, 6, MODEL_CHANNEL_AWGN, 20},
      '{458, 410, 5, MODEL_CHANNEL_BURST, 10},
      '{200, 152, 7, MODEL_CHANNEL_AWGN, 12},
      '{60, 44, 6, MODEL_CHANNEL_AWGN, 60}
  };
  string path;
  int file;
  int written;
  brc_word w;
  brc_record_t record;
  string line;
  string kind_name;
  int count;

  max_cycles = 2000000;
  if (!$value$plusargs("chase_out=%s", path)) path = "chase_words.txt";

  // Cap the failing words of each profile
  if ($value$plusargs("words=%d", count))
    for (int p = 0; p < PROFILES; p++) if (profiles[p][4] > count) profiles[p][4] = count;
  file = $fopen(path, "w");
  if (file == 0) begin
    sb.fail($sformatf("chase: cannot open %s", path));
    return;
  end
  for (int p = 0; p < PROFILES; p++)
    soft_profile(p, profiles[p][0], profiles[p][1], profiles[p][2], 60000, 600, 30000, 1);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  written = 0;
  for (int p = 0; p < PROFILES; p++) begin
    kind_name = (profiles[p][3] == MODEL_CHANNEL_AWGN) ? "AWGN" : "burst";
    $display("[%0d] chase: %0d failing words of (%0d,%0d), eta %0d, %s", tb_cycle, profiles[p][4],
             profiles[p][0], profiles[p][1], profiles[p][2], kind_name);
    for (int i = 0; i < profiles[p][4]; i++) begin
      w = stim.new_word(rng.range(0, 31), p);
      do begin
        w = stim.new_word(w.stream, p);
        stim.channel(w, profiles[p][3], (profiles[p][0] == 458) ? 600 : 550, rng.range(100, 300));
        stim.predict(w);
      end while (!w.soft_possible);
      w.soft_need = SOFT_RESULT;
      send_all('{w});
      drain_quiet(40000);

      // Chosen index from the record
      read_record(record);
      check_record(record, w);
      apb.write(REG_REC_POP, 1);
      if (w.out == null) continue;
      $fdisplay(file,
                "word %0d n %0d k %0d eta %0d thresh %0d outcome %0d reason %0d soft %0d tv %0d",
                w.id, w.n, w.k, w.prof.eta, w.prof.thresh, w.out.side.outcome, w.out.side.reason,
                w.out.side.path.soft_dec, record.tv_index);
      line = "llr";
      for (int j = 0; j < 10 * w.n; j++) line = {line, $sformatf(" %0d", w.llr[j])};
      $fdisplay(file, "%s", line);
      line = "result";
      for (int j = 0; j < w.n; j++) begin
        int index;
        index = w.n - 1 - j;
        line  = {line, $sformatf(" %0d", (index < w.out.sym.size()) ? w.out.sym[index] : -1)};
      end
      $fdisplay(file, "%s", line);
      written++;
    end
  end
  $fdisplay(file, "end %0d", written);
  $fclose(file);
  $display("[%0d] chase: %0d words written to %s, %s", tb_cycle, written, path, sb.soft_summary());
endtask

// Reliability ties: ranks follow position among equal reliabilities
task automatic test_soft_ties();
  brc_word words[$];
  brc_word w;

  max_cycles = 400000;
  soft_profile(0, 458, 410, 10, 30000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  soft_profile(1, 200, 152, 6, 30000, soft_guard_min(200), soft_budget_min(200, 152, 6));
  words.push_back(soft_word_at(1, 0, 1, 0, 20));
  words.push_back(soft_word_at(2, 0, 7, 0, 38));
  words.push_back(soft_word_at(3, 0, 300, 0, 30));
  words.push_back(soft_word_at(4, 0, 513, 6, 25));
  words.push_back(soft_word_at(5, 1, 33, 0, 30));
  words.push_back(soft_word_at(6, 1, 62, 3, 40));

  // Every bit of a long run at one magnitude, with errors the hard decoder cannot fix
  for (int i = 0; i < 4; i++) begin
    w = stim.new_word(7 + i, 0);
    stim.make_ties(w, 200, 4);
    stim.inject(w, 26 + i, 0);
    stim.predict(w);
    if (w.soft_possible) w.soft_need = SOFT_RESULT;
    words.push_back(w);
  end
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] soft_ties: %0d words with tied reliabilities, one at a time", tb_cycle,
           words.size());
  send_one_by_one(words);
  foreach (words[i]) $display("soft_ties: %s", soft_line(words[i]));
  $display("soft_ties: %s", sb.soft_summary());
endtask

// Erasure counts around the admission limit: n - k - eta + 1 to n - k - 2 are decoded with
// fewer test vectors, n - k - 1 is not admitted, more than n - k fail at once. With n - k
// erasures the hard verdict always passes, so that count has no failing word.
task automatic test_soft_erasures();
  brc_word words[$];
  brc_word w;
  int parity;
  int rho_soft[$];
  int rho_hard[$];

  max_cycles = 400000;
  soft_profile(0, 458, 410, 10, 30000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  parity   = 48;
  rho_soft = '{30, 39, 40, 42, 44, 45, 46};
  foreach (rho_soft[i]) begin
    int eta_job;
    eta_job = brc_model_eta_job(458, 410, 10, rho_soft[i]);
    w = soft_word_at(i, 0, (1 << eta_job) - 1 - rng.range(0, (1 << eta_job) / 2), rho_soft[i]);
    words.push_back(w);
  end
  rho_hard = '{47, 47, 49, 60, 120};
  foreach (rho_hard[i]) begin
    w = make_word(10 + i, 0, 1 + (i % 2), rho_hard[i]);
    w.soft_need = SOFT_NOT_ADMITTED;
    if (w.exp_outcome != OUTCOME_UNCORRECTABLE)
      sb.fail($sformatf("testbench: %s passes the hard verdict", w.describe()));
    words.push_back(w);
  end
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] soft_erasures: %0d words, rho %0d to %0d", tb_cycle, words.size(), rho_soft[0],
           rho_hard[rho_hard.size()-1]);
  send_one_by_one(words);
  foreach (words[i]) begin
    $display("soft_erasures: %s", soft_line(words[i]));
    if (words[i].exp_rho > parity - 2 && words[i].exp_soft)
      sb.fail($sformatf("%s: admitted with rho %0d", words[i].describe(), words[i].exp_rho));
  end
endtask

// Expiry in the middle of interpolation while the next job waits. A passing word with a short
// deadline joins the stream of a job once the job is in the interpolators, and pulls the
// stream's guarded urgency into the job's backward-forward iterations. A job of another stream
// waits in READY behind it and must take the interpolators at once.
task automatic expire_iter_run(string what, int stream, int follower_profile, int join_at,
                               int index);
  brc_word held;
  brc_word follower;
  brc_word waiting;
  brc_word other;
  int front;
  int t_int;
  int t_out;
  int start_bound;
  int gap;
  longint urgency;

  t_int = brc_model_interp_latency(458, 410, 10, 0, P);
  t_out = brc_model_out_latency(458, 410, 0);
  front = soft_t_prep(458, 410, 10) + t_out;
  start_bound = t_int + brc_model_corr_latency(458, 410, 0) + t_out + 25 + 8;

  held = soft_word_at(stream, 0, 1023);
  held.soft_need = SOFT_EXPIRE;
  waiting = soft_word_at(stream + 1, 0, index);
  follower = make_word(stream, follower_profile, 3, 0);
  $display("[%0d] soft_expire_iter: %s, a DEADLINE %0d word joins at +%0d", tb_cycle, what,
           stim.prof[follower_profile].deadline, join_at);

  // With two engines a job of a third stream takes the other engine, so that the waiting job
  // is bound behind the held one, whose engine has the earlier start estimate
  if (SOFT_ENGINES > 1) begin
    other = soft_word_at(stream + 2, 0, index);
    send_all('{held, other, waiting});
  end else begin
    send_all('{held, waiting});
  end
  send_at(follower, held.t_last_in + join_at);
  drain(60000);
  $display("soft_expire_iter: %s", soft_line(held));
  $display("soft_expire_iter: %s", soft_line(follower));
  $display("soft_expire_iter: %s", soft_line(waiting));

  // Urgency of the follower, less the output of both words and its guard
  urgency = follower.t_last_in + stim.prof[follower_profile].deadline - 2 * ceil_div(410, 4) -
      stim.prof[follower_profile].guard;

  // Check the expiry against the interpolation window and the urgency
  if (held.exp_reason != REASON_EXPIRED || !waiting.exp_soft) return;
  gap = int'(waiting.t_last_out - held.t_last_out);
  $display(
      "soft_expire_iter: urgency at +%0d, job left %0d cycles after its input, next job %0d cycles later (bound %0d)",
      urgency - held.t_last_in, held.latency, gap, start_bound);
  if (held.latency < front || held.latency > front + t_int)
    sb.fail($sformatf(
            "%s: expired after %0d cycles, not during interpolation", held.describe(), held.latency
            ));
  if (held.t_last_out < urgency + ceil_div(410, 4))
    sb.fail($sformatf(
            "%s: left at %0d, before its stream's urgency %0d",
            held.describe(),
            held.t_last_out,
            urgency
            ));
  if (gap > start_bound)
    sb.fail($sformatf(
            "%s: next job left %0d cycles after the expiry, bound %0d",
            held.describe(),
            gap,
            start_bound
            ));
endtask

task automatic test_soft_expire_iter();
  int front;

  max_cycles = 400000;
  front = soft_t_prep(458, 410, 10) + brc_model_out_latency(458, 410, 0);
  soft_profile(0, 458, 410, 10, 40000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  soft_profile(1, 458, 410, 10, 1500, soft_guard_min(458), soft_budget_min(458, 410, 10));
  soft_profile(2, 458, 410, 10, 3000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // Expire early in the iterations, just past the first vector, then near their middle
  expire_iter_run("expiry early in the iterations", 1, 1, front + 200, 1000);
  expire_iter_run("expiry in the middle of the iterations", 9, 2, front + 300, 900);
endtask

// Expiry swept over the stages of a soft job. A passing word with a short deadline joins the
// job's stream and pulls the stream's urgency to a chosen cycle, from selection to the commit.
// While the job waits it is expired at once when it cannot finish, so for the later stages the
// word joins after the job has entered the interpolators. The next pair starts as soon as the
// stream is empty, so that the freed store slot is taken again at once.
task automatic test_soft_expire_sweep();
  brc_word calibration;
  brc_word job;
  brc_word follower;
  int guard;
  int base;
  int front;
  int join_at;
  int offsets[$];
  int deadline;
  int expired;
  int finished;
  int fine_expired;
  int fine_finished;
  int fine_from;
  int fine_step;

  max_cycles = 800000;
  fine_step  = 5;
  void'($value$plusargs("fine_step=%d", fine_step));
  guard = soft_guard_min(458);
  front = soft_t_prep(458, 410, 10) + brc_model_out_latency(458, 410, 0);
  soft_profile(0, 458, 410, 10, 30000, guard, soft_budget_min(458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // Measure the job's own latency once
  calibration = soft_word_at(0, 0, 1023);
  send_one_by_one('{calibration});
  base = calibration.latency;
  $display("[%0d] soft_expire_sweep: calibration latency %0d", tb_cycle, base);

  // Urgency offsets from the job's last input beat: waiting, interpolation, the decision, then
  // across the start of the commit in small steps
  offsets = '{150, 400, 800, front + 600, 3000, 5000};
  for (int delta = -40; delta <= 40; delta += 40) offsets.push_back(base - 1210 + delta);
  fine_from = offsets.size();
  for (int delta = -40; delta <= 40; delta += fine_step) offsets.push_back(base - 240 + delta);

  expired = 0;
  finished = 0;
  fine_expired = 0;
  fine_finished = 0;
  foreach (offsets[i]) begin
    // The follower's guarded urgency is its deadline less both words' output and its guard
    join_at  = (offsets[i] < front + 600) ? 0 : front + 200;
    deadline = offsets[i] - join_at - ceil_div(458, 4) + 2 * ceil_div(410, 4) + guard;
    if (deadline < HARD_LATENCY_MAX + guard) deadline = HARD_LATENCY_MAX + guard;
    soft_profile(1, 458, 410, 10, deadline, guard, soft_budget_min(458, 410, 10));
    job = soft_word_at(3, 0, 1023 - rng.range(0, 30));
    job.soft_need = SOFT_ANY;
    follower = make_word(3, 1, rng.range(0, 20), 0);
    send_all('{job});
    send_at(follower, job.t_last_in + join_at);
    drain_quiet(30000);
    if (job.exp_reason == REASON_EXPIRED) expired++;
    else if (job.exp_soft) finished++;
    if (i >= fine_from) begin
      if (job.exp_reason == REASON_EXPIRED) fine_expired++;
      else if (job.exp_soft) fine_finished++;
    end
    $display(
        "soft_expire_sweep: urgency at +%0d (DEADLINE %0d, joins at +%0d): job %s %s latency %0d, follower latency %0d",
        offsets[i], deadline, follower.t_last_in - job.t_last_in, job.exp_outcome.name(),
        job.exp_reason.name(), job.latency, follower.latency);
  end
  $display(
      "soft_expire_sweep: %0d expired, %0d finished; around the commit %0d expired, %0d finished",
      expired, finished, fine_expired, fine_finished);
  if (fine_expired == 0 || fine_finished == 0)
    sb.fail("soft_expire_sweep: the sweep did not cross the commit");
endtask

// APPLY while soft jobs of the old profile are in flight
task automatic test_soft_apply();
  brc_word old_words[$];
  brc_word new_words[$];
  brc_tb_profile_t prof;
  int in_flight;

  max_cycles = 400000;
  soft_profile(0, 458, 410, 10, 60000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  for (int i = 0; i < 3; i++) old_words.push_back(soft_word_at(i, 0, 1023 - 100 * i));
  $display("[%0d] soft_apply: three soft jobs of (458,410), then APPLY of (200,152)", tb_cycle);
  send_all(old_words);

  prof = stim.prof[0];
  prof.n = 200;
  prof.k = 152;
  prof.eta = 6;
  prof.thresh = 3;
  prof.deadline = 60000;
  prof.guard = soft_guard_min(200);
  prof.budget = soft_budget_min(200, 152, 6);
  program_profile(0, prof);
  in_flight = sb.outstanding();
  $display("[%0d] soft_apply: applied with %0d old words in flight", tb_cycle, in_flight);
  if (in_flight < 3)
    sb.fail($sformatf("soft_apply: only %0d old words in flight at APPLY", in_flight));

  // Only one more job fits the queue while the old ones wait
  for (int i = 0; i < 3; i++) new_words.push_back(soft_word_at(3 + i, 0, 63 - 20 * i));
  send_all(new_words[0:0]);
  drain(80000);
  send_one_by_one(new_words[1:2]);
  foreach (old_words[i]) $display("soft_apply: %s", soft_line(old_words[i]));
  foreach (new_words[i]) $display("soft_apply: %s", soft_line(new_words[i]));
endtask

// Four jobs queued and a fifth failure, which is not admitted; one more once the first job
// has entered the interpolators. The four waiting places are shared by the engines, so the
// fifth is refused at any engine count.
task automatic test_soft_queue_full();
  brc_word words[$];
  brc_word late;

  max_cycles = 400000;
  soft_profile(0, 458, 410, 10, 100000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  for (int i = 0; i < 5; i++) words.push_back(soft_word_at(i, 0, 1023 - 37 * i));
  words[4].soft_need = SOFT_NOT_ADMITTED;
  late = soft_word_at(5, 0, 700);
  $display("[%0d] soft_queue_full: five failing words back to back", tb_cycle);
  fork
    send_all(words);
    send_at(late, tb_cycle + 3000);
  join
  drain(100000);
  foreach (words[i]) $display("soft_queue_full: %s", soft_line(words[i]));
  $display("soft_queue_full: %s", soft_line(late));
endtask

// Failing words faster than the soft path at a tight deadline. The first phase sets SOFT_BUDGET
// to the job's own bound D + C and the second far below it, which admission raises to D + C, so
// in both every admitted job finishes and none expires. In the third a word with a short
// deadline joins the stream of each failed word once its job is queued, and the job must
// expire for that word to leave in time.
task automatic test_soft_saturate();
  brc_word words[$];
  brc_word jobs[$];
  int budgets[3];
  int expired_total;
  int status;
  int count;

  max_cycles = 900000;
  count = 240;
  void'($value$plusargs("words=%d", count));
  apb.write(REG_IRQ_STATUS, 32'hFF);
  budgets = '{soft_budget_min(458, 410, 10), 2500, soft_budget_min(458, 410, 10)};
  soft_profile(1, 458, 410, 10, 3000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  expired_total = 0;
  for (int phase = 0; phase < 3; phase++) begin
    words.delete();
    jobs.delete();
    soft_profile(0, 458, 410, 10, SOFT_REQUIRED_LATENCY, soft_guard_min(458), budgets[phase]);

    // Build the words, in the last phase with a follower behind each failure
    for (int i = 0; i < count; i++) begin
      if (i % 10 == 3) begin
        words.push_back(soft_word_at(i % 32, 0, 1023 - rng.range(0, 200)));
        jobs.push_back(words[words.size()-1]);
      end else if (phase == 2 && i % 10 == 6) begin
        words.push_back(passing_word((i - 3) % 32, 1));
      end else begin
        words.push_back(passing_word(i % 32, 0));
      end
      words[words.size()-1].soft_need = SOFT_ANY;
    end
    det.gap_percent = 0;
    out.set_mode(READY_ALWAYS);
    sb.clear_soft();
    $display("[%0d] soft_saturate: %0d words, a failure every 10, SOFT_BUDGET %0d%s", tb_cycle,
             words.size(), stim.prof[0].budget,
             (phase == 2) ? ", a DEADLINE 3000 word behind each failure" : "");
    send_all(words);
    drain(60000);
    report_distribution("soft_saturate", words);
    $display("soft_saturate: %s", sb.soft_summary());
    expired_total += sb.soft_expired;

    // Check that admitted jobs finish, or expire ahead of a follower. A job admitted against
    // Ug - 3 - X may expire when X grows later, which needs a word that joins a stream served
    // before the job's.
    foreach (jobs[j]) begin
      if (!jobs[j].exp_soft) continue;
      if (phase < 2 && jobs[j].exp_reason == REASON_EXPIRED) begin
        if (backlog_may_rise(jobs[j], admit_earliest(jobs[j]), jobs[j].out.t_first)) begin
          $display("soft_saturate: %s expired after other streams ahead of it gained words",
                   jobs[j].describe());
        end else begin
          sb.fail($sformatf(
                  "%s: admitted with SOFT_BUDGET %0d and then expired, latency %0d",
                  jobs[j].describe(),
                  budgets[phase],
                  jobs[j].latency
                  ));
        end
      end
      if (phase == 2 && jobs[j].exp_reason != REASON_EXPIRED)
        sb.fail($sformatf(
                "%s: finished with reason %s, but a follower's urgency was before its estimate",
                jobs[j].describe(),
                jobs[j].exp_reason.name()
                ));
    end
    if (phase < 2 && sb.soft_corrected == 0)
      sb.fail($sformatf("soft_saturate: no job corrected with SOFT_BUDGET %0d", budgets[phase]));
    if (phase == 2 && sb.soft_expired == 0) sb.fail("soft_saturate: no job expired");

    // Check that EXPIRED stays clear while nothing has expired
    if (phase == 1) begin
      apb.read(REG_IRQ_STATUS, status);
      if (expired_total == 0 && status[IRQ_EXPIRED])
        sb.fail("IRQ_STATUS EXPIRED set with no expiry");
    end
  end
  apb.read(REG_IRQ_STATUS, status);
  if (!status[IRQ_EXPIRED]) sb.fail("IRQ_STATUS EXPIRED not set after expiries");
  cov.sample_irq(IRQ_EXPIRED);
endtask

// Reset while soft jobs run, with an input beat and an APB write in the first cycle after it
task automatic soft_reset_at(int reset_after);
  brc_word words[$];
  brc_word first;
  int lost;
  int value;

  for (int i = 0; i < 2; i++) words.push_back(soft_word_at(i, 0, 1023 - i));
  for (int i = 0; i < 4; i++) words.push_back(passing_word(2 + i, 0));

  // With the reset profile's budget a second job is not admitted behind the first
  words[1].soft_need = SOFT_ANY;
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  send_all(words);
  wait_cycles(reset_after);
  @(posedge clk);
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  det.abort = 1;
  wait_cycles(4);
  lost = sb.flush();
  stim.reset_profiles();
  $display("[%0d] soft_reset_mid: reset %0d cycles after the input, %0d words dropped", tb_cycle,
           reset_after, lost);

  // Release at a falling edge with a failing word and an APB write waiting
  first = soft_word_at(7, 0, 1023);
  @(negedge clk);
  rst_n = 1'b1;
  det.abort = 0;

  // Let the interfaces see the release before offering, still inside the first cycle
  #1;
  fork
    det.send(first, 1);
    begin
      apb_if.psel = 1'b1;
      apb_if.penable = 1'b0;
      apb_if.pwrite = 1'b1;
      apb_if.paddr = APB_ADDR_W'(REG_SHADOW + REG_PROFILE_STRIDE * 1 + PROF_DEADLINE);
      apb_if.pwdata = 32'd7777;
      apb_if.pstrb = 4'hF;
      @(negedge clk);
      apb_if.penable = 1'b1;
      do @(posedge clk); while (!apb_if.pready);
      if (apb_if.pslverr) sb.fail("apb: write in the first cycle after reset got pslverr");
      @(negedge clk);
      apb.idle();
      apb.read(REG_SHADOW + REG_PROFILE_STRIDE * 1 + PROF_DEADLINE, value);
      if (value != 7777) sb.fail($sformatf("shadow written after reset reads %0d", value));
      apb.write(REG_SHADOW + REG_PROFILE_STRIDE * 1 + PROF_DEADLINE, stim.prof[1].deadline);
    end
  join
  $display("[%0d] soft_reset_mid: first word after reset accepted at cycle %0d", tb_cycle,
           first.t_first_in);
  if (first.t_first_in < 0) sb.fail("soft_reset_mid: the word offered after reset was not sent");
  drain(30000);
  $display("soft_reset_mid: %s", soft_line(first));
endtask

task automatic test_soft_reset_mid();
  brc_word words[$];
  int t_front;

  max_cycles = 400000;
  t_front = soft_t_prep(458, 410, 10);

  // In the interpolators, then in correction or commit
  soft_reset_at(t_front + 1500);
  soft_reset_at(t_front + brc_model_interp_latency(458, 410, 10, 0, P) + 300);
  soft_reset_at(rng.range(50, 400));

  // Soft traffic again on the reset profile
  words.delete();
  for (int i = 0; i < 3; i++) words.push_back(soft_word_at(10 + i, 0, 1023 - 3 * i));
  $display("[%0d] soft_reset_mid: traffic after the resets", tb_cycle);
  send_one_by_one(words);
  foreach (words[i]) $display("soft_reset_mid: %s", soft_line(words[i]));
endtask

// Read-back fault during the commit: reason integrity, every lane erased, IRQ_INTEGRITY
task automatic test_soft_integrity();
  brc_word w;
  brc_word clean;
  int status;
  bit released;

  max_cycles = 300000;
  soft_profile(0, 458, 410, 10, 30000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_INTEGRITY);

`ifdef BRC_TB_COMMIT_RDATA
  w = soft_word_at(3, 0, 517);
  w.soft_need = SOFT_INTEGRITY;
  w.integrity_any_data = 1;
  $display("[%0d] soft_integrity: forcing the store read data during the commit", tb_cycle);
  released = 0;
  fork
    send_all('{w});
    begin
      // Force from the end of selection and re-encoding until the word starts to leave
      while (w.t_last_in < 0) @(posedge clk);
      wait_cycles(soft_t_prep(458, 410, 10));
      force `BRC_TB_COMMIT_RDATA = '1;
      while (!(out_if.tvalid === 1'b1) && tb_cycle < w.t_last_in + 20000) @(posedge clk);
      release `BRC_TB_COMMIT_RDATA;
      released = 1;
    end
  join
  drain(30000);
  $display("soft_integrity: %s", soft_line(w));
  apb.read(REG_IRQ_STATUS, status);
  if (!status[IRQ_INTEGRITY]) sb.fail("IRQ_STATUS INTEGRITY not set after a read-back fault");
  wait_cycles(2);
  if (irq !== 1'b1) sb.fail("irq_o low with INTEGRITY pending and enabled");
  cov.sample_irq(IRQ_INTEGRITY);

  // The next job commits cleanly
  clean = soft_word_at(4, 0, 300);
  send_one_by_one('{clean});
  $display("soft_integrity: %s", soft_line(clean));
`else
  w = soft_word_at(3, 0, 517);
  send_one_by_one('{w});
  sb.fail(
      "soft_integrity: the store read data path is not defined (BRC_TB_COMMIT_RDATA), no fault forced");
`endif
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);
endtask

// Soft jobs every 5,100 cycles with DEADLINE 8,500: every one is admitted and none expires
task automatic test_soft_dr17();
  brc_word words[$];
  longint start;
  int worst;

  max_cycles = 300000;
  soft_profile(0, 458, 410, 10, SOFT_REQUIRED_LATENCY, soft_guard_min(458), soft_budget_min(
               458, 410, 10));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  for (int i = 0; i < 8; i++) words.push_back(soft_word_at(i, 0, 1023 - rng.range(0, 100)));
  wait_input_ready();
  start = tb_cycle + 2;
  $display("[%0d] soft_dr17: %0d worst words, one every %0d cycles, DEADLINE %0d", tb_cycle,
           words.size(), SOFT_REQUIRED_INTERVAL, SOFT_REQUIRED_LATENCY);
  foreach (words[i]) send_at(words[i], start + longint'(i) * SOFT_REQUIRED_INTERVAL);
  drain(40000);
  worst = 0;
  foreach (words[i]) begin
    $display("soft_dr17: %s", soft_line(words[i]));
    if (words[i].latency > worst) worst = words[i].latency;
  end
  $display("soft_dr17: worst latency %0d, %s", worst, sb.soft_summary());
endtask

// Single stream at full rate with 5% failures: the slot reserve expires soft jobs early, the
// input never stalls and the stream stays in order to the end
task automatic test_soft_single_stream();
  brc_word words[$];
  brc_word w;
  longint stalls_before;
  int count;
  int failed;
  int last_third;
  int corrected_late;

  max_cycles = 1000000;
  count = 1500;
  void'($value$plusargs("words=%d", count));
  failed = 0;
  for (int i = 0; i < count; i++) begin
    if (rng.chance(5)) begin
      w = channel_failure(0, 0, rng.chance(50) ? MODEL_CHANNEL_AWGN : MODEL_CHANNEL_BURST);
      failed++;
    end else begin
      w = passing_word(0, 0);
    end
    words.push_back(w);
  end
  $display("[%0d] soft_single_stream: %0d words on stream 0, %0d failing", tb_cycle, words.size(),
           failed);
  sb.clear_soft();

  // Deadlines are guaranteed only for traffic spread over many streams
  sb.check_deadline = 0;
  det.gap_percent = 0;
  det.random_tail_user = 1;
  out.set_mode(READY_ALWAYS);
  wait_input_ready();
  stalls_before = det.stall_cycles;
  send_all(words);
  drain(100000);
  sb.check_deadline = 1;

  last_third = 0;
  corrected_late = 0;
  foreach (words[i]) begin
    if (i < 2 * count / 3) continue;
    if (words[i].exp_soft) last_third++;
    if (words[i].exp_soft && words[i].exp_outcome == OUTCOME_CORRECTED) corrected_late++;
  end
  report_distribution("soft_single_stream", words);
  $display("soft_single_stream: %s", sb.soft_summary());
  $display(
      "soft_single_stream: last third %0d admitted, %0d soft corrected; input stall cycles %0d",
      last_third, corrected_late, det.stall_cycles - stalls_before);
  if (det.stall_cycles != stalls_before)
    sb.fail($sformatf(
            "soft_single_stream: input stalled for %0d cycles", det.stall_cycles - stalls_before));
  if (corrected_late == 0) sb.fail("soft_single_stream: nothing soft corrected in the last third");
endtask
