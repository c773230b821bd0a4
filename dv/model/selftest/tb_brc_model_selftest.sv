// Reference model self-test

module tb_brc_model_selftest;
  import brc_model_pkg::*;

  localparam int CODES = 6;
  localparam int CODE_N[CODES] = '{458, 200, 512, 60, 64, 6};
  localparam int CODE_K[CODES] = '{410, 152, 464, 44, 32, 3};
  localparam int HARD_TRIALS = 60;
  localparam int THRESH = 2;

  int unsigned rng_state;
  int failures;

  // Draw from a seeded xorshift generator
  function automatic int unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(input int limit);
    return int'(next_random() % int'(limit));
  endfunction

  function automatic void fail(input string what);
    failures++;
    $display("ERROR: %s", what);
  endfunction

  // Random message and its codeword
  function automatic void random_codeword(input int n, input int k, output int cw[512]);
    int msg[512];
    for (int j = 0; j < 512; j++) begin
      msg[j] = j < k ? below(1024) : 0;
    end
    if (brc_model_encode(n, k, msg, cw) != 0) begin
      fail($sformatf("encode (%0d,%0d) refused", n, k));
    end
    for (int j = 0; j < k; j++) begin
      if (cw[n - k + j] != msg[j]) begin
        fail($sformatf("encode (%0d,%0d) message not systematic at %0d", n, k, j));
      end
    end
  endfunction

  // Noiseless LLRs of a codeword with every bit at magnitude 15
  function automatic void clean_llr(input int n, input int cw[512], output int llr[5120]);
    for (int t = 0; t < 5120; t++) begin
      llr[t] = 15;
    end
    for (int i = 0; i < n; i++) begin
      for (int b = 0; b < 10; b++) begin
        llr[10 * i + b] = cw[i][b] ? -15 : 15;
      end
    end
  endfunction

  function automatic int count_diff(input int n, input int a[512], input int b[512]);
    int diff = 0;
    for (int i = 0; i < n; i++) begin
      if (a[i] != b[i]) diff++;
    end
    return diff;
  endfunction

  // Field, limits and symbol metrics
  task automatic check_directed();
    int msg[512];
    int cw[512];
    int syn[48];
    int llr[5120];
    int hard[512];
    int rel[512];
    int weak_bit[512];
    int erased[512];
    int pos[48];
    int rank[48];

    $display("[selftest] directed checks");

    // Check the profile limits
    for (int j = 0; j < 512; j++) msg[j] = 0;
    if (brc_model_encode(60, 12, msg, cw) != -1) fail("(60,12) accepted with k < n-k");
    if (brc_model_encode(60, 59, msg, cw) != -1) fail("(60,59) accepted with one parity symbol");
    if (brc_model_encode(513, 480, msg, cw) != -1) fail("n = 513 accepted");
    if (brc_model_encode(100, 51, msg, cw) != -1) fail("49 parity symbols accepted");

    // Check g(x) roots through a single-symbol message
    msg[0] = 1;
    void'(brc_model_encode(458, 410, msg, cw));
    if (brc_model_syndromes(458, 410, cw, syn) != 1) fail("unit message gives nonzero syndromes");

    // Check alpha^1 on a single error of value 1 at position 1
    for (int i = 0; i < 512; i++) cw[i] = 0;
    cw[1] = 1;
    void'(brc_model_syndromes(458, 410, cw, syn));
    if (syn[0] != 2 || syn[1] != 4 || syn[9] != 'h9) begin
      fail($sformatf("syndromes of x: %0h %0h %0h", syn[0], syn[1], syn[9]));
    end

    // Check the metrics of hand-made LLRs
    for (int t = 0; t < 5120; t++) llr[t] = 15;
    llr[10 * 0 + 3] = -16;
    llr[10 * 1 + 4] = 3;
    llr[10 * 1 + 7] = -3;
    llr[10 * 1 + 2] = 5;
    llr[10 * 2 + 0] = 1;
    llr[10 * 2 + 9] = -1;
    llr[10 * 3 + 5] = 0;
    brc_model_metrics(8, THRESH, llr, hard, rel, weak_bit, erased);
    if (hard[0] != 'h8 || rel[0] != 15 || weak_bit[0] != 0 || erased[0] != 0) begin
      fail($sformatf("metrics of -16: hard %0h rel %0d weak %0d", hard[0], rel[0], weak_bit[0]));
    end
    if (hard[1] != 'h80 || rel[1] != 3 || weak_bit[1] != 4 || erased[1] != 0) begin
      fail($sformatf("metrics of a tie: hard %0h rel %0d weak %0d", hard[1], rel[1], weak_bit[1]));
    end
    if (hard[2] != 'h200 || rel[2] != 1 || weak_bit[2] != 0 || erased[2] != 1) begin
      fail($sformatf("metrics of two weak bits: erased %0d", erased[2]));
    end
    if (hard[3] != 0 || rel[3] != 0 || weak_bit[3] != 5 || erased[3] != 0) begin
      fail("metrics of a zero LLR");
    end

    // Check selection order on reliability ties
    for (int t = 0; t < 5120; t++) llr[t] = 15;
    llr[10 * 9 + 1] = 4;
    llr[10 * 3 + 8] = -4;
    llr[10 * 7 + 0] = 1;
    llr[10 * 7 + 1] = 0;
    llr[10 * 5 + 6] = 9;
    void'(brc_model_unreliable_set(20, 16, 4, THRESH, llr, pos, rank));
    if (pos[0] != 7 || pos[1] != 3 || pos[2] != 9 || pos[3] != 5) begin
      fail($sformatf("unreliable set %0d %0d %0d %0d", pos[0], pos[1], pos[2], pos[3]));
    end
    if (rank[0] != -1 || rank[1] != 0 || rank[2] != 1 || rank[3] != 2) begin
      fail($sformatf("ranks %0d %0d %0d %0d", rank[0], rank[1], rank[2], rank[3]));
    end

    // Check that erased symbols are ordered by reliability too
    llr[10 * 2 + 4] = 1;
    llr[10 * 2 + 5] = -1;
    void'(brc_model_unreliable_set(20, 16, 4, THRESH, llr, pos, rank));
    if (pos[0] != 7 || pos[1] != 2 || pos[2] != 3 || pos[3] != 9) begin
      fail($sformatf("erased order %0d %0d %0d %0d", pos[0], pos[1], pos[2], pos[3]));
    end
    if (rank[0] != -1 || rank[1] != -1 || rank[2] != 0 || rank[3] != 1) begin
      fail($sformatf("ranks with erasures %0d %0d %0d %0d", rank[0], rank[1], rank[2], rank[3]));
    end
    if (brc_model_eta_job(458, 410, 10, 42) != 6) fail("eta_job at 42 erasures");
  endtask

  // Encoding and errors-and-erasures decoding within and beyond the radius
  task automatic check_hard(input int n, input int k);
    int par = n - k;
    int cw[512];
    int word[512];
    int erased[512];
    int out[512];
    int syn[48];
    int rc;
    int err_count;
    int rho;
    int erasures;
    int errors;
    int changed;
    int pos;
    int corrected = 0;
    int refused = 0;

    $display("[selftest] hard decoding (%0d,%0d)", n, k);
    for (int trial = 0; trial < HARD_TRIALS; trial++) begin
      random_codeword(n, k, cw);
      if (brc_model_syndromes(n, k, cw, syn) != 1) fail($sformatf("(%0d,%0d) codeword syndromes", n, k));

      // Place erasures, then errors on other symbols
      erasures = trial < HARD_TRIALS / 2 ? 0 : below(par + 1);
      errors = trial == 0 ? 0 : below((par - erasures) / 2 + 1);
      if (trial == 1) errors = par / 2;
      word = cw;
      for (int i = 0; i < 512; i++) erased[i] = 0;
      changed = 0;
      for (int m = 0; m < erasures; m++) begin
        do pos = below(n); while (erased[pos] != 0);
        erased[pos] = 1;
        if (below(2) != 0) begin
          word[pos] ^= 1 + below(1023);
          changed++;
        end
      end
      for (int m = 0; m < errors; m++) begin
        do pos = below(n); while (erased[pos] != 0 || word[pos] != cw[pos]);
        word[pos] ^= 1 + below(1023);
        changed++;
      end

      rc = brc_model_hard_decode(n, k, word, erased, out, err_count, rho);
      if (count_diff(n, out, cw) != 0 || rho != erasures || err_count != changed) begin
        fail($sformatf("(%0d,%0d) %0d errors %0d erasures: rc %0d, count %0d of %0d", n, k, errors,
                       erasures, rc, err_count, changed));
      end
      if ((changed == 0) != (rc == MODEL_CLEAN)) fail("clean verdict");
      if (changed != 0) corrected++;

      // Exceed the radius by one error
      errors = (par - erasures) / 2 + 1;
      for (int m = 0; m < errors && erasures + m < n; m++) begin
        do pos = below(n); while (erased[pos] != 0 || word[pos] != cw[pos]);
        word[pos] ^= 1 + below(1023);
      end
      rc = brc_model_hard_decode(n, k, word, erased, out, err_count, rho);
      if (rc == MODEL_CORRECTED) begin
        if (brc_model_syndromes(n, k, out, syn) != 1) fail("corrected word with nonzero syndromes");
      end else if (rc == MODEL_FAILED) begin
        refused++;
        if (count_diff(n, out, word) != 0 || err_count != 0) fail("failed word was changed");
      end else begin
        fail($sformatf("beyond the radius: rc %0d", rc));
      end
    end
    $display("[selftest]   %0d corrected within the radius, %0d of %0d refused beyond it", corrected,
             refused, HARD_TRIALS);
  endtask

  // Verdict corner cases at (458, 410)
  task automatic check_verdict_corners();
    int cw[512];
    int word[512];
    int erased[512];
    int out[512];
    int rc;
    int err_count;
    int rho;
    int misses = 0;
    int pos;

    $display("[selftest] verdict corners");
    for (int trial = 0; trial < 40; trial++) begin
      random_codeword(458, 410, cw);

      // 47 erasures and one error lie beyond the radius
      word = cw;
      for (int i = 0; i < 512; i++) erased[i] = 0;
      for (int m = 0; m < 47; m++) begin
        do pos = below(458); while (erased[pos] != 0);
        erased[pos] = 1;
        word[pos] ^= below(1024);
      end
      do pos = below(458); while (erased[pos] != 0);
      word[pos] ^= 1 + below(1023);
      rc = brc_model_hard_decode(458, 410, word, erased, out, err_count, rho);
      if (rc != MODEL_FAILED) misses++;

      // 48 erasures alone are corrected
      erased[pos] = 1;
      rc = brc_model_hard_decode(458, 410, word, erased, out, err_count, rho);
      if (rc == MODEL_FAILED || count_diff(458, out, cw) != 0) fail("48 erasures not filled");

      // 49 erasures fail at once
      do pos = below(458); while (erased[pos] != 0);
      erased[pos] = 1;
      rc = brc_model_hard_decode(458, 410, cw, erased, out, err_count, rho);
      if (rc != MODEL_TOO_MANY_ERASURES || rho != 49) fail("49 erasures");
    end
    if (misses != 0) fail($sformatf("47 erasures and one error corrected %0d times", misses));
  endtask

  // Soft decoding of a word within the hard radius matches the hard decoder
  task automatic check_soft_agrees(input int n, input int k, input int eta);
    int par = n - k;
    int cw[512];
    int llr[5120];
    int hard[512];
    int rel[512];
    int weak_bit[512];
    int erased[512];
    int hard_out[512];
    int soft_out[512];
    int used[512];
    int rc;
    int soft_rc;
    int err_count;
    int soft_count;
    int rho;
    int tv_index;
    int eta_job;
    int erasures;
    int errors;
    int pos;
    int bit_index;

    $display("[selftest] soft against hard within the radius (%0d,%0d) eta %0d", n, k, eta);
    for (int trial = 0; trial < 20; trial++) begin
      random_codeword(n, k, cw);
      clean_llr(n, cw, llr);
      for (int i = 0; i < 512; i++) used[i] = 0;
      erasures = below(par - 1);
      errors = below((par - erasures) / 2 + 1);

      // Erase with two weak bits, err by one confident wrong bit
      for (int m = 0; m < erasures; m++) begin
        do pos = below(n); while (used[pos] != 0);
        used[pos] = 1;
        llr[10 * pos + 2] = below(3) - 1;
        llr[10 * pos + 6] = below(3) - 1;
      end
      for (int m = 0; m < errors; m++) begin
        do pos = below(n); while (used[pos] != 0);
        used[pos] = 1;
        llr[10 * pos + below(10)] *= -1;
      end
      for (int m = 0; m < 2 * eta; m++) begin
        pos = below(n);
        bit_index = 10 * pos + below(10);
        if (used[pos] == 0) llr[bit_index] = llr[bit_index] < 0 ? -3 - below(8) : 3 + below(8);
      end

      brc_model_metrics(n, THRESH, llr, hard, rel, weak_bit, erased);
      rc = brc_model_hard_decode(n, k, hard, erased, hard_out, err_count, rho);
      soft_rc = brc_model_soft_decode(n, k, eta, THRESH, llr, soft_out, tv_index, soft_count, eta_job);
      if (rc > MODEL_CORRECTED || soft_rc != 1 || tv_index != 0 || soft_count != err_count ||
          count_diff(n, soft_out, hard_out) != 0 || count_diff(n, soft_out, cw) != 0) begin
        fail($sformatf("(%0d,%0d) %0d errors %0d erasures: hard %0d soft %0d index %0d", n, k, errors,
                       erasures, rc, soft_rc, tv_index));
      end
      if (eta_job != brc_model_eta_job(n, k, eta, rho)) fail("eta_job");
    end
  endtask

  // One interpolation point, wrong in vector 0 and right in vector 1
  task automatic check_soft_odd_points();
    int cw[512];
    int llr[5120];
    int out[512];
    int used[512];
    int rc;
    int tv_index;
    int err_count;
    int eta_job;
    int pos;
    int weak_pos;

    $display("[selftest] soft decoding with a single interpolation point");
    for (int trial = 0; trial < 20; trial++) begin
      random_codeword(60, 44, cw);
      clean_llr(60, cw, llr);
      for (int i = 0; i < 512; i++) used[i] = 0;

      // Erase 15 symbols, leaving one unreliable point
      for (int m = 0; m < 15; m++) begin
        do pos = below(60); while (used[pos] != 0);
        used[pos] = 1;
        llr[10 * pos + 1] = below(3) - 1;
        llr[10 * pos + 8] = below(3) - 1;
      end

      // Flip one bit of another symbol at low magnitude
      do weak_pos = below(60); while (used[weak_pos] != 0);
      pos = 10 * weak_pos + below(10);
      llr[pos] = llr[pos] < 0 ? 2 : -2;

      rc = brc_model_soft_decode(60, 44, 6, THRESH, llr, out, tv_index, err_count, eta_job);
      if (rc != 1 || tv_index != 1 || eta_job != 1 || count_diff(60, out, cw) != 0) begin
        fail($sformatf("single point: rc %0d index %0d eta_job %0d", rc, tv_index, eta_job));
      end
    end
  endtask

  // The chosen vector passes selection with n-k-rho points
  function automatic void check_chosen_vector(input int n, input int k, input int eta,
                                              input int llr[5120], input int tv_index,
                                              input int rho);
    int point_pos[48];
    int point_y[48];
    int q0[49];
    int q1[49];
    int roots;
    int degree = -1;

    if (brc_model_reenc_points(n, k, eta, THRESH, llr, tv_index, point_pos, point_y) != n - k - rho) begin
      fail("interpolation point count");
    end
    if (brc_model_interp_vector(n, k, eta, THRESH, llr, tv_index, q0, q1, roots) != 1) begin
      fail($sformatf("chosen vector %0d does not pass selection", tv_index));
    end
    for (int j = 0; j < 49; j++) begin
      if (q1[j] != 0) degree = j;
    end
    if (degree < 0 || roots != degree || 2 * degree > n - k - rho) begin
      fail($sformatf("chosen vector: deg q1 %0d, %0d roots", degree, roots));
    end
  endfunction

  // Channel words near the hard threshold
  task automatic check_soft_channel(input int n, input int k, input int eta, input int snr,
                                    input int kind, input int words);
    int cw[512];
    int llr[5120];
    int hard[512];
    int rel[512];
    int weak_bit[512];
    int erased[512];
    int out[512];
    int syn[48];
    int rc;
    int err_count;
    int rho;
    int tv_index;
    int eta_job;
    int hard_failed = 0;
    int soft_fixed = 0;
    int soft_wrong = 0;
    int symbol_errors = 0;
    string kind_name;

    kind_name = kind == MODEL_CHANNEL_AWGN ? "awgn" : "burst";
    for (int w = 0; w < words; w++) begin
      random_codeword(n, k, cw);
      symbol_errors += brc_model_channel(int'(next_random()), kind, snr, 150, n, k, cw, llr);
      brc_model_metrics(n, THRESH, llr, hard, rel, weak_bit, erased);
      rc = brc_model_hard_decode(n, k, hard, erased, out, err_count, rho);
      if (rc <= MODEL_CORRECTED) begin
        if (count_diff(n, out, cw) != 0) fail("hard decoder miscorrected a channel word");
        continue;
      end

      hard_failed++;
      rc = brc_model_soft_decode(n, k, eta, THRESH, llr, out, tv_index, err_count, eta_job);
      if (rc == 1) begin
        if (brc_model_syndromes(n, k, out, syn) != 1) fail("soft result with nonzero syndromes");
        if (tv_index < 0 || tv_index >= (1 << eta_job)) fail("soft index out of range");
        check_chosen_vector(n, k, eta, llr, tv_index, rho);
        if (count_diff(n, out, cw) == 0) soft_fixed++;
        else soft_wrong++;
      end else if (count_diff(n, out, hard) != 0) begin
        fail("failed soft word was changed");
      end
    end
    $display("[selftest] (%0d,%0d) eta %0d %s %0d.%02d dB: %0d words, %0d symbol errors, hard failed %0d, soft corrected %0d, miscorrected %0d",
             n, k, eta, kind_name, snr / 100, snr % 100, words,
             symbol_errors, hard_failed, soft_fixed, soft_wrong);
    if (hard_failed == 0) fail("no hard failures to exercise the soft decoder");
    if (soft_fixed == 0) fail("soft decoder corrected nothing");
  endtask

  // Soft latency at the targets
  task automatic check_latency();
    int latency;
    latency = brc_model_soft_latency(458, 410, 10, 0, 8);
    $display("[selftest] soft latency bound at (458,410) eta 10 P 8: %0d cycles", latency);
    if (latency != 7064) fail("soft latency bound at (458,410) differs from 7,064 cycles");
    if (latency > 8500) fail("soft latency bound above the 8,500-cycle target");
    if (brc_model_soft_latency_out(458, 410, 10, 0, 8, 1) != latency + 12) fail("parity output term");
    latency = brc_model_soft_latency(512, 464, 10, 0, 8);
    $display("[selftest] soft latency bound at (512,464) eta 10 P 8: %0d cycles", latency);
    if (brc_model_soft_latency(458, 410, 10, 0, 0) != -1) fail("latency with P = 0");
  endtask

  // Interpolator and output terms against the soft latency table
  task automatic check_latency_terms();
    int occupancy;
    int t_int;
    int t_out;
    occupancy = brc_model_interp_occupancy(458, 410, 10, 0, 8);
    t_int = brc_model_interp_latency(458, 410, 10, 0, 8);
    t_out = brc_model_out_latency(458, 410, 0);
    $display("[selftest] terms at (458,410) eta 10 P 8: I %0d, T_int %0d, T_out %0d", occupancy,
             t_int, t_out);
    if (occupancy != 4531) fail("interpolator occupancy at (458,410) differs from 4,531 cycles");
    if (t_int != 4573) fail("interpolation bound at (458,410) differs from 4,573 cycles");
    if (t_out != 111) fail("output term at (458,410) differs from 111 cycles");
    if (brc_model_out_latency(458, 410, 1) != 123) fail("output term with parity");
    if (brc_model_soft_latency(458, 410, 10, 0, 8) != 245 + 1000 + t_int + 1135 + t_out)
      fail("soft latency bound is not the sum of its terms");
    if (brc_model_interp_occupancy(458, 410, 11, 0, 8) != -1) fail("occupancy with eta_job 11");
    if (brc_model_interp_latency(458, 410, 10, 0, 0) != -1) fail("interpolation bound with P = 0");
    if (brc_model_out_latency(458, 460, 0) != -1) fail("output term with k above n");
  endtask

  // Corrector bound against the table of the soft latency section
  task automatic check_corr_latency();
    int code_n[4] = '{458, 512, 255, 204};
    int code_k[4] = '{410, 504, 223, 172};
    int bound[4] = '{1135, 728, 614, 550};
    int latency;
    foreach (code_n[c]) begin
      latency = brc_model_corr_latency(code_n[c], code_k[c], 0);
      $display("[selftest] corrector bound at (%0d,%0d): %0d cycles", code_n[c], code_k[c],
               latency);
      if (latency != bound[c]) begin
        fail($sformatf("corrector bound at (%0d,%0d) differs from %0d cycles", code_n[c],
                       code_k[c], bound[c]));
      end
    end
    if (brc_model_corr_latency(458, 410, 14) != 1135) fail("corrector bound at n - k - rho = 34");
    if (brc_model_corr_latency(458, 410, 15) != 1135 - 48) fail("corrector bound with one bank");
    if (brc_model_corr_latency(458, 410, 49) != -1) fail("corrector bound with rho above n - k");
  endtask


  // Word of n symbols 16 + i with no erasures, and all expected reliabilities 0
  function automatic void rel_case_start(input int n, output int word[512],
                                         output int erased_in[512], output int erased_out[512],
                                         output int exp_rel[512]);
    for (int i = 0; i < 512; i++) begin
      word[i] = i < n ? 16 + i : 0;
      erased_in[i] = 0;
      erased_out[i] = 0;
      exp_rel[i] = 0;
    end
  endfunction

  // Compare one word's reliabilities with values worked out by hand
  function automatic void check_rel_word(input string name, input int n, input int k,
                                         input int kind, input int rho, input int word[512],
                                         input int erased_in[512], input int erased_out[512],
                                         input int exp_rule, input int exp_margin,
                                         input int exp_rel[512]);
    int hard[512];
    int rel[512];
    int rel_table[11];
    int rel_out[512];
    int margin;
    int rule;
    for (int i = 0; i < 512; i++) begin
      hard[i] = i < n ? 16 + i : 0;
      rel[i] = i < n ? i % 16 : 0;
    end
    rel_table = '{1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 6};
    rule = brc_model_reliability(n, k, kind, rho, hard, rel, erased_in, erased_out, word,
                                 rel_table, rel_out, margin);
    if (rule != exp_rule || margin != exp_margin) begin
      fail($sformatf("reliability %s: rule %0d margin %0d, expected %0d and %0d", name, rule,
                     margin, exp_rule, exp_margin));
    end
    for (int i = 0; i < 512; i++) begin
      if (rel_out[i] != exp_rel[i]) begin
        fail($sformatf("reliability %s: position %0d gives %0d, expected %0d", name, i,
                       rel_out[i], exp_rel[i]));
      end
    end
  endfunction

  // Output reliability of each word rule on (12, 8) and (20, 12), with the table
  // REL_KEEP 1 2 3 4, REL_FIX 5 6 7 9, REL_SOFT_KEEP 10, REL_SOFT_FIX 11, UNC_CAP 6
  task automatic check_reliability();
    int word[512];
    int erased_in[512];
    int erased_out[512];
    int exp_rel[512];
    int hard[512];
    int rel[512];
    int rel_table[11];
    int rel_out[512];
    int margin;

    $display("[selftest] output reliability");

    // Clean, M = 4, class 2
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    for (int i = 0; i < 12; i++) exp_rel[i] = 3;
    check_rel_word("clean", 12, 8, MODEL_REL_HARD, 0, word, erased_in, erased_out, 2, 4, exp_rel);

    // One error, M = 2, class 1
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    word[3] ^= 'h155;
    for (int i = 0; i < 12; i++) exp_rel[i] = 2;
    exp_rel[3] = 6;
    check_rel_word("one error", 12, 8, MODEL_REL_HARD, 0, word, erased_in, erased_out, 1, 2,
                   exp_rel);

    // One erasure changed and one error, M = 1, class 0
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    erased_in[7] = 1;
    word[7] ^= 1;
    word[0] ^= 'h3FF;
    for (int i = 0; i < 12; i++) exp_rel[i] = 1;
    exp_rel[7] = 5;
    exp_rel[0] = 5;
    check_rel_word("erasure and error", 12, 8, MODEL_REL_HARD, 1, word, erased_in, erased_out, 0,
                   1, exp_rel);

    // Three erasures, one of them changed, rho = n - k - 1, M = 1, class 0
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    erased_in[1] = 1;
    erased_in[2] = 1;
    erased_in[3] = 1;
    word[2] ^= 'h20;
    for (int i = 0; i < 12; i++) exp_rel[i] = 1;
    exp_rel[2] = 5;
    check_rel_word("rho n-k-1", 12, 8, MODEL_REL_HARD, 3, word, erased_in, erased_out, 0, 1,
                   exp_rel);

    // Two errors, M = 0, class 0
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    word[4] ^= 2;
    word[11] ^= 4;
    for (int i = 0; i < 12; i++) exp_rel[i] = 1;
    exp_rel[4] = 5;
    exp_rel[11] = 5;
    check_rel_word("two errors", 12, 8, MODEL_REL_HARD, 0, word, erased_in, erased_out, 0, 0,
                   exp_rel);

    // Unchecked: rho = n - k and no error, so the lanes take min(r_i, UNC_CAP) and M is 0
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    for (int i = 8; i < 12; i++) erased_in[i] = 1;
    word[9] ^= 'h100;
    for (int i = 0; i < 12; i++) exp_rel[i] = i < 6 ? i : 6;
    check_rel_word("unchecked", 12, 8, MODEL_REL_HARD, 4, word, erased_in, erased_out,
                   MODEL_RULE_UNCHECKED, 0, exp_rel);

    // Class 3 on a longer code: one erasure changed, M = 7
    rel_case_start(20, word, erased_in, erased_out, exp_rel);
    erased_in[0] = 1;
    word[0] ^= 8;
    for (int i = 0; i < 20; i++) exp_rel[i] = 4;
    exp_rel[0] = 9;
    check_rel_word("class 3", 20, 12, MODEL_REL_HARD, 1, word, erased_in, erased_out, 3, 7,
                   exp_rel);

    // Soft corrected: the soft entries, whatever the margin
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    erased_in[0] = 1;
    word[4] ^= 1;
    word[5] ^= 'h200;
    for (int i = 0; i < 12; i++) exp_rel[i] = 10;
    exp_rel[4] = 11;
    exp_rel[5] = 11;
    check_rel_word("soft", 12, 8, MODEL_REL_SOFT, 1, word, erased_in, erased_out,
                   MODEL_RULE_SOFT, 0, exp_rel);

    // Uncorrectable: received erasures 0, the others min(r_i, UNC_CAP)
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    erased_in[2] = 1;
    erased_in[6] = 1;
    erased_out[2] = 1;
    erased_out[6] = 1;
    for (int i = 0; i < 12; i++) exp_rel[i] = i < 6 ? i : 6;
    exp_rel[2] = 0;
    exp_rel[6] = 0;
    check_rel_word("uncorrectable", 12, 8, MODEL_REL_UNCORRECTABLE, 2, word, erased_in,
                   erased_out, MODEL_RULE_UNCORRECTABLE, 0, exp_rel);

    // Every symbol erased on the output, as with reason integrity
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    for (int i = 0; i < 12; i++) erased_out[i] = 1;
    check_rel_word("all erased", 12, 8, MODEL_REL_UNCORRECTABLE, 0, word, erased_in, erased_out,
                   MODEL_RULE_UNCORRECTABLE, 0, exp_rel);

    // Check refusals: a hard word beyond its radius and a table entry above 15
    rel_case_start(12, word, erased_in, erased_out, exp_rel);
    word[1] ^= 1;
    word[2] ^= 1;
    word[3] ^= 1;
    check_rel_word("beyond radius", 12, 8, MODEL_REL_HARD, 0, word, erased_in, erased_out, -1, 0,
                   exp_rel);

    for (int i = 0; i < 512; i++) begin
      hard[i] = 0;
      rel[i] = 0;
    end
    rel_table = '{1, 2, 3, 4, 5, 6, 7, 9, 10, 16, 6};
    if (brc_model_reliability(12, 8, MODEL_REL_SOFT, 0, hard, rel, erased_in, erased_out, hard,
                              rel_table, rel_out, margin) != -1) begin
      fail("reliability table entry 16 accepted");
    end
  endtask

  // Feed one window of a controller, failures first, and check each event's result
  task automatic adapt_window(input int ctl, input int thresh, input int words, input int fails,
                              input int last_result, input string what);
    int result;
    for (int w = 0; w < words; w++) begin
      result = brc_model_adapt_event(ctl, thresh, int'(w < fails));
      if (w < words - 1 && result != MODEL_ADAPT_COUNTED) begin
        fail($sformatf("%s: event %0d returns %0d inside the window", what, w, result));
      end
      if (w == words - 1 && result != last_result) begin
        fail($sformatf("%s: window end returns %0d, expected %0d", what, result, last_result));
      end
    end
  endtask

  task automatic adapt_expect(input int ctl, input int tau, input int dir_up, input int count,
                              input int last, input int held, input int windows,
                              input int probing, input int bound_seen, input string what);
    int got[9];
    brc_model_adapt_state(ctl, got[0], got[1], got[2], got[3], got[4], got[5], got[6], got[7],
                          got[8]);
    if (got[0] != tau || got[1] != dir_up || got[2] != count || got[3] != 0 || got[4] != last
        || got[5] != held || got[6] != windows || got[7] != probing || got[8] != bound_seen) begin
      fail($sformatf({"%s: tau %0d dir_up %0d count %0d fails %0d last %0d held %0d windows %0d",
                      " probing %0d bound_seen %0d"}, what, got[0], got[1], got[2], got[3],
                     got[4], got[5], got[6], got[7], got[8]));
    end
  endtask

  // Threshold controller on hand-worked window sequences
  task automatic check_adapt_controller();
    localparam int COUNTED = MODEL_ADAPT_COUNTED;
    localparam int STEPPED = MODEL_ADAPT_COUNTED | MODEL_ADAPT_CHANGED;
    localparam int BOUND = MODEL_ADAPT_COUNTED | MODEL_ADAPT_BOUND;
    localparam int STEPPED_BOUND = STEPPED | MODEL_ADAPT_BOUND;
    int tau;
    int dir_up;
    int count;
    int fails;
    int last;
    int held;
    int windows;
    int probing;
    int bound_seen;

    $display("[selftest] threshold controller");

    // Check the state before any restart
    adapt_expect(15, 2, 1, 0, 0, 0, 0, 0, 0, "reset state");
    if (brc_model_adapt_event(15, 2, 1) != 0) fail("event counted with adaptation off");
    if (brc_model_adapt_event(16, 2, 1) != -1) fail("controller 16 accepted");

    // Keep a probe step: windows of 4, a probe every 2 held windows, HYST 1
    brc_model_adapt_restart(0, 1, 2, 2, 1, 1, 0, 5);
    adapt_window(0, 2, 4, 3, COUNTED, "keep, held window 1");
    adapt_expect(0, 2, 1, 0, 3, 3, 1, 0, 0, "keep, after held window 1");
    adapt_window(0, 2, 4, 2, STEPPED, "keep, held window 2");
    adapt_expect(0, 3, 1, 0, 2, 2, 0, 1, 0, "keep, probing up");

    // Check that words of the old threshold are not counted
    if (brc_model_adapt_event(0, 2, 1) != 0) fail("event of the old threshold counted");
    adapt_expect(0, 3, 1, 0, 2, 2, 0, 1, 0, "keep, after an old-threshold event");
    adapt_window(0, 3, 4, 0, COUNTED, "keep, probe window");
    adapt_expect(0, 3, 1, 0, 0, 0, 0, 0, 0, "keep, step kept");

    // Step back and reverse when the probe window is not clearly better
    adapt_window(0, 3, 4, 1, COUNTED, "step back, held window 1");
    adapt_window(0, 3, 4, 1, STEPPED, "step back, held window 2");
    adapt_expect(0, 4, 1, 0, 1, 1, 0, 1, 0, "step back, probing up");
    adapt_window(0, 4, 4, 0, STEPPED, "step back, probe window");
    adapt_expect(0, 3, 0, 0, 0, 1, 0, 0, 0, "step back, reversed");

    // Check the counts part way through a window
    void'(brc_model_adapt_event(0, 3, 1));
    void'(brc_model_adapt_event(0, 3, 0));
    brc_model_adapt_state(0, tau, dir_up, count, fails, last, held, windows, probing, bound_seen);
    if (count != 2 || fails != 1) fail($sformatf("open window count %0d fails %0d", count, fails));

    // Reverse at a bound without a step, range of one threshold
    brc_model_adapt_restart(1, 1, 3, 0, 0, 0, 3, 3);
    adapt_expect(1, 3, 0, 0, 0, 0, 0, 0, 0, "single threshold, restart at the upper bound");
    adapt_window(1, 3, 1, 1, BOUND, "single threshold, lower bound");
    adapt_expect(1, 3, 1, 0, 1, 1, 0, 0, 1, "single threshold, reversed up");
    adapt_window(1, 3, 1, 1, COUNTED, "single threshold, upper bound");
    adapt_expect(1, 3, 0, 0, 1, 1, 0, 0, 1, "single threshold, reversed down");

    // Hold without a probe after a window with no failure
    adapt_window(1, 3, 1, 0, COUNTED, "no failure");
    adapt_expect(1, 3, 0, 0, 0, 0, 0, 0, 1, "no failure, no probe");

    // Walk to each bound: arrive by a step, then reverse there without one
    brc_model_adapt_restart(2, 1, 3, 1, 0, 0, 2, 4);
    adapt_window(2, 3, 2, 2, STEPPED_BOUND, "walk, step to the upper bound");
    adapt_expect(2, 4, 1, 0, 2, 2, 0, 1, 1, "walk, probing at the upper bound");
    adapt_window(2, 4, 2, 0, COUNTED, "walk, keep at the upper bound");
    adapt_window(2, 4, 2, 1, COUNTED, "walk, reverse at the upper bound");
    adapt_expect(2, 4, 0, 0, 1, 1, 0, 0, 1, "walk, reversed at the upper bound");
    adapt_window(2, 4, 2, 1, STEPPED, "walk, step down");
    adapt_window(2, 3, 2, 0, COUNTED, "walk, keep 3");
    adapt_window(2, 3, 2, 2, STEPPED, "walk, step to the lower bound");
    adapt_expect(2, 2, 0, 0, 2, 2, 0, 1, 1, "walk, probing at the lower bound");
    adapt_window(2, 2, 2, 0, COUNTED, "walk, keep at the lower bound");
    adapt_window(2, 2, 2, 1, COUNTED, "walk, reverse at the lower bound");
    adapt_expect(2, 2, 1, 0, 1, 1, 0, 0, 1, "walk, reversed at the lower bound");

    // Raise the interrupt again only after a restart
    brc_model_adapt_restart(2, 1, 3, 1, 0, 0, 2, 4);
    adapt_expect(2, 3, 1, 0, 0, 0, 0, 0, 0, "restart");
    adapt_window(2, 3, 2, 1, STEPPED_BOUND, "restart, step to the upper bound");

    // Arrive at a bound by stepping back
    brc_model_adapt_restart(3, 1, 2, 0, 0, 0, 2, 6);
    adapt_window(3, 2, 1, 1, STEPPED, "step back to a bound, probe up");
    adapt_window(3, 3, 1, 1, STEPPED_BOUND, "step back to a bound");
    adapt_expect(3, 2, 0, 0, 1, 1, 0, 0, 1, "stepped back to the lower bound");

    // Keep only when F + HYST < HELD
    brc_model_adapt_restart(4, 1, 5, 1, 0, 2, 0, 15);
    adapt_window(4, 5, 2, 2, STEPPED, "hysteresis, held window");
    adapt_window(4, 6, 2, 0, STEPPED, "hysteresis, probe window equal to HELD - HYST");
    adapt_expect(4, 5, 0, 0, 0, 2, 0, 0, 0, "hysteresis, stepped back");

    // Count nothing with ADAPT_EN clear
    brc_model_adapt_restart(5, 0, 5, 0, 0, 0, 0, 15);
    for (int w = 0; w < 8; w++) begin
      if (brc_model_adapt_event(5, 5, 1) != 0) fail("event counted with ADAPT_EN clear");
    end
    adapt_expect(5, 5, 1, 0, 0, 0, 0, 0, 0, "ADAPT_EN clear");

    // Check the window length at WIN 10
    brc_model_adapt_restart(6, 1, 7, 10, 0, 0, 0, 15);
    adapt_window(6, 7, 1024, 3, STEPPED, "WIN 10");
    adapt_expect(6, 8, 1, 0, 3, 3, 0, 1, 0, "WIN 10, probing");
  endtask

  // Adaptation channels: failure rate against the threshold
  task automatic check_adapt_channel(input int n, input int k, input int words);
    int failures[2][16];
    int cw[512];
    int llr[5120];
    int hard[512];
    int rel[512];
    int weak_bit[512];
    int erased[512];
    int out[512];
    int err_count;
    int rho;
    int rc;
    int seed;
    string line;
    string name[2] = '{"valley", "cliff"};

    for (int setting = 0; setting < 2; setting++) begin
      line = "";
      for (int thresh = 0; thresh < 16; thresh++) begin
        failures[setting][thresh] = brc_model_adapt_failures(setting, n, k, 5000, words, thresh);
        line = {line, $sformatf(" %0d:%0d", thresh, failures[setting][thresh])};
      end
      $display("[selftest] (%0d,%0d) %s failures of %0d words by threshold:%s", n, k,
               name[setting], words, line);
    end

    // Valley: falls to a single minimum at 4, rises after it
    for (int thresh = 0; thresh < 16; thresh++) begin
      if (thresh < 4 && failures[0][thresh] < failures[0][thresh + 1] + words / 20)
        fail($sformatf("valley not falling clearly at threshold %0d", thresh));
      if (thresh > 4 && thresh < 11 && failures[0][thresh] < failures[0][thresh - 1] + words / 20)
        fail($sformatf("valley not rising clearly at threshold %0d", thresh));
      if (thresh >= 11 && failures[0][thresh] != words)
        fail($sformatf("valley passes words at threshold %0d", thresh));
    end
    if (failures[0][4] > words / 20) fail("valley minimum above 5%");

    // Cliff: flat up to 4, a few more at 5, most words at 6
    for (int thresh = 1; thresh <= 4; thresh++) begin
      if (failures[1][thresh] != failures[1][0]) fail("cliff not flat up to threshold 4");
    end
    if (failures[1][4] > words / 30) fail("cliff flat region above 1 in 30");
    if (failures[1][5] <= failures[1][4] || failures[1][5] > words / 10)
      fail("cliff threshold 5 not a few failures more");
    if (failures[1][6] < words / 2) fail("cliff threshold 6 below half the words");

    // Check that the verdict does not depend on the codeword
    for (int w = 0; w < 40; w++) begin
      seed = 5000 + w;
      random_codeword(n, k, cw);
      for (int setting = 0; setting < 2; setting++) begin
        if (brc_model_adapt_channel(seed, setting, n, k, cw, llr) < 0) fail("channel refused");
        for (int thresh = 0; thresh < 12; thresh++) begin
          brc_model_metrics(n, thresh, llr, hard, rel, weak_bit, erased);
          rc = brc_model_hard_decode(n, k, hard, erased, out, err_count, rho);
          if (int'(rc >= MODEL_FAILED) != brc_model_adapt_failures(setting, n, k, seed, 1, thresh))
            fail($sformatf("word %0d setting %0d threshold %0d: verdict depends on the codeword",
                           seed, setting, thresh));
          if (rc < MODEL_FAILED && count_diff(n, out, cw) != 0)
            fail($sformatf("word %0d setting %0d threshold %0d miscorrected", seed, setting,
                           thresh));
        end
      end
    end
    if (brc_model_adapt_failures(2, n, k, 1, 1, 0) != -1) fail("channel setting 2 accepted");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9e37_79b9 + 32'h1234_5678;
    failures = 0;
    $display("[selftest] seed %0d", seed);

    check_directed();
    for (int c = 0; c < CODES; c++) begin
      check_hard(CODE_N[c], CODE_K[c]);
    end
    check_verdict_corners();
    check_soft_agrees(458, 410, 10);
    check_soft_agrees(60, 44, 6);
    check_soft_agrees(6, 3, 2);
    check_soft_odd_points();
    check_soft_channel(458, 410, 10, 600, MODEL_CHANNEL_AWGN, 60);
    check_soft_channel(458, 410, 6, 620, MODEL_CHANNEL_BURST, 60);
    check_soft_channel(200, 152, 8, 550, MODEL_CHANNEL_AWGN, 80);
    check_soft_channel(60, 44, 6, 550, MODEL_CHANNEL_AWGN, 200);
    check_latency();
    check_latency_terms();
    check_corr_latency();
    check_reliability();
    check_adapt_controller();
    check_adapt_channel(458, 410, 640);
    check_adapt_channel(60, 44, 640);

    if (failures == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d checks failed", failures);
      $fatal(1, "model self-test failed");
    end
    $finish;
  end

endmodule : tb_brc_model_selftest
