// Corrector unit testbench

module tb_brc_corr
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_model_pkg::*;
;

  localparam int SLOTS = 64;
  localparam int ROWS = 128;
  localparam int ENTRIES = 8;
  localparam int COEFS = 49;
  localparam int GF_ORDER = 1023;
  localparam int GF_POLY = 'h409;
  localparam int DROP_QUIET = 1000;
  localparam int MAX_TRIES = 4000;

  // Crafted words: errors at reliable positions low in the word, where the search meets them first,
  // and weak errors that the test vectors undo
  localparam int BURST_RELIABLE = 17;
  localparam int BURST_SPAN = 40;
  localparam int BURST_WEAK = 10;

  // Job kinds
  localparam int KIND_PASS = 0;
  localparam int KIND_FAIL = 1;
  localparam int KIND_ABORT = 2;
  localparam int KIND_ABORT_HOLD = 3;
  localparam int KIND_CORRUPT = 4;
  localparam int KIND_RESET = 5;
  localparam int KIND_CHECK_FAULT = 6;
  localparam int KIND_BURST = 7;
  localparam int KIND_LATE = 8;
  localparam int KINDS = 9;
  localparam string KIND_NAME[KINDS] = '{
      "pass",
      "fail",
      "abort",
      "abort-hold",
      "corrupt",
      "reset",
      "check-fault",
      "burst",
      "late"
  };

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                         start_valid;
  logic                         start_ready;
  brc_soft_job_t                start;
  brc_decision_t                dec;
  logic                         rec_rd_valid;
  brc_rec_rd_t                  rec_rd;
  brc_rec_row_t                 rec_rd_data;
  logic                         result_valid;
  brc_corr_result_t             result;
  logic                         commit_go;
  brc_job_tag_t                 commit_job;
  logic                         cm_rd_valid;
  logic             [JOB_W-1:0] cm_rd_slot;
  logic             [ROW_W-1:0] cm_rd_row;
  brc_store_row_t               cm_rd_data;
  logic                         cm_wr_valid;
  brc_store_wr_t                cm_wr;
  logic                         commit_done_valid;
  brc_commit_done_t             commit_done;
  logic                         abort_valid;
  brc_job_tag_t                 abort_job;

  brc_corr dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .start_valid_i      (start_valid),
      .start_ready_o      (start_ready),
      .start_i            (start),
      .dec_i              (dec),
      .rec_rd_valid_o     (rec_rd_valid),
      .rec_rd_o           (rec_rd),
      .rec_rd_data_i      (rec_rd_data),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .commit_go_i        (commit_go),
      .commit_job_i       (commit_job),
      .cm_rd_valid_o      (cm_rd_valid),
      .cm_rd_slot_o       (cm_rd_slot),
      .cm_rd_row_o        (cm_rd_row),
      .cm_rd_data_i       (cm_rd_data),
      .cm_wr_valid_o      (cm_wr_valid),
      .cm_wr_o            (cm_wr),
      .commit_done_valid_o(commit_done_valid),
      .commit_done_o      (commit_done),
      .abort_valid_i      (abort_valid),
      .abort_job_i        (abort_job)
  );

  // One soft job with its expected outcome
  class corr_job;
    int             index;
    int             kind;
    int             n;
    int             k;
    int             parity;
    int             rows;
    int             rho;
    int             points;
    int             eta_job;
    int             tv_index;
    int             hard          [ 512];
    int             erased        [ 512];
    int             in_rbar       [ 512];
    int             rbar_pos      [  48];
    int             expect_word   [ 512];
    bit             expect_ok;
    int             expect_errors;
    brc_soft_job_t  info;
    brc_decision_t  decision;
    brc_rec_row_t   rec           [  48];
    brc_store_row_t store         [ROWS];
  endclass

  // Settings
  int               seed;
  int               jobs;
  int               code_n;
  int               code_k;
  int               eta;
  int               thresh;
  int               snr;
  int               max_gap;
  int               kind_pct             [     KINDS];
  bit               b2b;
  int               late_errors;

  // GF(2^10) tables of the testbench
  int               gf_exp               [2*GF_ORDER];
  int               gf_log               [      1024];

  // Record and store models
  brc_rec_row_t     rec_mem              [   ENTRIES] [  48];
  brc_store_row_t   slot_mem             [     SLOTS] [ROWS];
  int               written              [      ROWS];
  int               corrupt_row;
  int               corrupt_bit;
  bit               corrupt_armed;
  bit               commit_open;
  int               commit_slot;
  int               commit_rows;

  // Results seen by the monitors
  brc_corr_result_t results              [         $];
  brc_commit_done_t dones                [         $];
  int               result_cycles        [         $];
  int               done_cycles          [         $];
  int               start_cycle;
  brc_job_tag_t     dropped              [         $];

  // Counters
  int               errors = 0;
  int               channel_seed = 1;
  int               kind_count           [     KINDS];
  int               words_written = 0;
  int               latency_max = 0;
  int               latency_count = 0;
  longint           latency_sum = 0;
  int               corrections_max = 0;
  int               rel_fixed = 0;
  int               rel_kept = 0;
  int               result_latency = 600;

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  // Compare the admission's corrector bound with the model over every legal code and rho
  function automatic void check_corr_time();
    int checked;
    int expected;
    int seen;
    checked = 0;
    for (int n = 4; n <= 512; n++) begin
      for (int parity = 2; parity <= 48 && 2 * parity <= n; parity++) begin
        for (int rho = 0; rho + 2 <= parity; rho++) begin
          expected = brc_model_corr_latency(n, n - parity, rho);
          seen = int'(corr_time(N_W'(n), PAR_W'(parity), PAR_W'(rho)));
          if (seen != expected) begin
            fail($sformatf(
                 "corr_time(%0d, %0d, %0d) is %0d, the model gives %0d",
                 n,
                 parity,
                 rho,
                 seen,
                 expected
                 ));
          end
          checked++;
        end
      end
    end
    $display("corr_time matches the model on %0d codes and erasure counts", checked);
  endfunction

  // Corrector bound of the code at rho = 0, where it is largest
  function automatic int t_corr();
    return brc_model_corr_latency(code_n, code_k, 0);
  endfunction

  // Watchdog on each wait for the DUT
  // A wait that outlasts twice T_corr ends the test at once, so a stalled search fails in
  // simulated cycles rather than on the wall-clock limit.
  int    watch_since = -1;
  string watch_for;

  task automatic watch(input string what);
    watch_since = cycle;
    watch_for   = what;
  endtask

  task automatic unwatch();
    watch_since = -1;
  endtask

  always @(posedge clk) begin
    if (watch_since >= 0 && cycle - watch_since > 2 * t_corr()) begin
      $display("[%0d] ERROR: no %s within %0d cycles (twice T_corr)", cycle, watch_for,
               2 * t_corr());
      $display("FAIL tb_brc_corr: watchdog, %0d errors before it", errors);
      $fatal(1);
    end
  end

  // Field arithmetic written out again for the reference
  function automatic void gf_build();
    int x;
    x = 1;
    for (int i = 0; i < GF_ORDER; i++) begin
      gf_exp[i] = x;
      gf_exp[i+GF_ORDER] = x;
      gf_log[x] = i;
      x = x << 1;
      if ((x & 1024) != 0) x = x ^ GF_POLY;
    end
    gf_log[0] = 0;
  endfunction

  function automatic int gmul(input int a, input int b);
    if (a == 0 || b == 0) return 0;
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic int ginv(input int a);
    return gf_exp[(GF_ORDER-gf_log[a])%GF_ORDER];
  endfunction

  function automatic int apow(input int e);
    int r;
    r = e % GF_ORDER;
    if (r < 0) r += GF_ORDER;
    return gf_exp[r];
  endfunction

  function automatic int peval(input int q[COEFS], input int x);
    int acc;
    acc = 0;
    for (int i = COEFS - 1; i >= 0; i--) acc = gmul(acc, x) ^ q[i];
    return acc;
  endfunction

  function automatic int degree(input int q[COEFS]);
    for (int i = COEFS - 1; i >= 0; i--) if (q[i] != 0) return i;
    return -1;
  endfunction

  // Test vector of an index
  function automatic void test_vector(input corr_job j, input int index, output int tv[512]);
    int mask;
    int rank;
    mask = index ^ (index >> 1);
    rank = 0;
    for (int i = 0; i < 512; i++) tv[i] = j.hard[i];
    for (int m = 0; m < j.parity; m++) begin
      int p;
      p = j.rbar_pos[m];
      if (j.erased[p] != 0) continue;
      if (rank < j.eta_job && ((mask >> rank) & 1) != 0) tv[p] = int'(j.rec[m].unrel.second);
      rank++;
    end
  endfunction

  // Reference corrector: error values at the roots in R from the formula of the specification,
  // then erasure decoding of the unreliable set by the model's errors-and-erasures decoder
  function automatic void reference(input corr_job j, input int q0[COEFS], input int q1[COEFS],
                                    input int index, output bit ok, output int err_count,
                                    output int word[512], output int corrections);
    int deriv[COEFS];
    int fixed[512];
    int tv[512];
    int syn[48];
    int ec;
    int rho;
    int rc;
    int distance;

    for (int i = 0; i < COEFS; i++) deriv[i] = (i + 1 < COEFS && (i % 2) == 0) ? q1[i+1] : 0;
    test_vector(j, index, tv);
    corrections = 0;
    for (int i = 0; i < 512; i++) fixed[i] = j.hard[i];
    for (int i = 0; i < j.n; i++) begin
      int x;
      int v;
      int e;
      if (j.in_rbar[i] != 0) continue;
      x = apow(i);
      if (peval(q1, x) != 0) continue;
      v = 1;
      for (int m = 0; m < j.parity; m++) v = gmul(v, x ^ apow(j.rbar_pos[m]));
      if (gmul(peval(deriv, x), v) == 0) continue;
      e = gmul(apow(-i), gmul(peval(q0, x), ginv(gmul(peval(deriv, x), v))));
      if (e != 0) corrections++;
      fixed[i] ^= e;
    end

    rc = brc_model_hard_decode(j.n, j.k, fixed, j.in_rbar, word, ec, rho);
    if (rc > MODEL_CORRECTED)
      fail($sformatf("job %0d: reference erasure decoding failed", j.index));
    ok = brc_model_syndromes(j.n, j.k, word, syn) == 1;
    distance = 0;
    err_count = 0;
    for (int i = 0; i < j.n; i++) begin
      if (j.erased[i] == 0 && word[i] != tv[i]) distance++;
      if (word[i] != j.hard[i]) err_count++;
    end
    ok = ok && distance <= j.points / 2;
  endfunction

  // Decision of an index from the model's interpolation
  function automatic bit decision_of(input corr_job j, input int llr[5120], input int index,
                                     output int q0[COEFS], output int q1[COEFS]);
    int roots;
    void'(brc_model_interp_vector(j.n, j.k, eta, thresh, llr, index, q0, q1, roots));
    if (degree(q0) >= SNAP_COEF || degree(q1) >= SNAP_COEF) return 1'b0;

    // Offer no q1 of degree above half the points, because the selector never passes one
    if (degree(q1) > j.points / 2) return 1'b0;
    j.decision = '0;
    j.decision.job = j.info.job;
    j.decision.pass = 1'b1;
    j.decision.index = TV_W'(index);
    j.decision.q1_deg = DEG_W'(degree(q1));
    for (int i = 0; i < SNAP_COEF; i++) begin
      j.decision.q0[i] = sym_t'(q0[i]);
      j.decision.q1[i] = sym_t'(q1[i]);
    end
    return 1'b1;
  endfunction

  // Build the LLRs of a codeword with reliable errors and weak errors. A burst puts the reliable
  // errors low in the word, where the search meets them first. A late word puts them in its top
  // positions, where the search meets them last, with one weak error so that hard decoding fails.
  // Every other symbol is sent with strong LLRs, except for enough weakly received correct symbols
  // to fill the unreliable set.
  typedef enum int {
    ROLE_PLAIN,
    ROLE_STRONG_ERROR,
    ROLE_WEAK_ERROR,
    ROLE_WEAK
  } burst_role_e;

  function automatic void burst_llr(input int n, input int k, input int cw[512], input bit late,
                                    input int reliable, output int llr[5120]);
    burst_role_e role        [512];
    int          placed;
    int          pos;
    int          weak_errors;

    // Place the reliable errors, then the unreliable set
    for (int i = 0; i < 512; i++) role[i] = ROLE_PLAIN;
    if (late) begin
      for (int i = n - reliable; i < n; i++) role[i] = ROLE_STRONG_ERROR;
    end else begin
      placed = 0;
      while (placed < reliable) begin
        pos = $urandom_range(BURST_SPAN - 1, 0);
        if (role[pos] == ROLE_PLAIN) begin
          role[pos] = ROLE_STRONG_ERROR;
          placed++;
        end
      end
    end
    weak_errors = BURST_WEAK;
    if (late) weak_errors = ((n - k) / 2 + 1 > reliable) ? (n - k) / 2 + 1 - reliable : 1;
    placed = 0;
    while (placed < n - k) begin
      pos = late ? $urandom_range(n - reliable - 1, 0) : $urandom_range(n - 1, BURST_SPAN);
      if (role[pos] == ROLE_PLAIN) begin
        role[pos] = (placed < weak_errors) ? ROLE_WEAK_ERROR : ROLE_WEAK;
        placed++;
      end
    end

    // Sign each bit from the symbol received, with one weak bit in the unreliable set
    for (int t = 0; t < 5120; t++) llr[t] = 15;
    for (int i = 0; i < n; i++) begin
      int received;
      int weak_bit;
      weak_bit = $urandom_range(SYM_W - 1, 0);
      unique case (role[i])
        ROLE_STRONG_ERROR: received = cw[i] ^ $urandom_range(1023, 1);
        ROLE_WEAK_ERROR:   received = cw[i] ^ (1 << weak_bit);
        default:           received = cw[i];
      endcase
      for (int b = 0; b < SYM_W; b++) begin
        int magnitude;
        magnitude = $urandom_range(15, 8);
        if (b == weak_bit && role[i] == ROLE_WEAK_ERROR) magnitude = 1;
        if (b == weak_bit && role[i] == ROLE_WEAK) magnitude = $urandom_range(5, 2);
        llr[SYM_W*i+b] = ((received >> b) & 1) != 0 ? -magnitude : magnitude;
      end
    end
  endfunction

  // Draw words until one fails hard decoding and the soft decoder corrects it
  function automatic corr_job make_job(input int index, input int kind);
    corr_job j;
    int      msg             [  512];
    int      cw              [  512];
    int      llr             [ 5120];
    int      rel             [  512];
    int      weak_bit        [  512];
    int      out             [  512];
    int      syn             [   48];
    int      pos             [   48];
    int      rank            [   48];
    int      q0              [COEFS];
    int      q1              [COEFS];
    int      ref_word        [  512];
    int      err_count;
    int      rho;
    int      tv_index;
    int      eta_job;
    int      rc;
    int      ref_errors;
    int      ref_corrections;
    bit      ref_ok;

    j = new();
    j.index = index;
    j.kind = kind;
    j.n = code_n;
    j.k = code_k;
    j.parity = code_n - code_k;
    j.rows = (code_n + LANES - 1) / LANES;

    for (int attempt = 0; attempt < MAX_TRIES; attempt++) begin
      for (int i = 0; i < 512; i++) msg[i] = (i < j.k) ? $urandom_range(1023, 0) : 0;
      void'(brc_model_encode(j.n, j.k, msg, cw));
      if (kind == KIND_BURST) burst_llr(j.n, j.k, cw, 1'b0, BURST_RELIABLE, llr);
      else if (kind == KIND_LATE) burst_llr(j.n, j.k, cw, 1'b1, late_errors, llr);
      else void'(brc_model_channel(channel_seed++, MODEL_CHANNEL_AWGN, snr, 0, j.n, j.k, cw, llr));
      brc_model_metrics(j.n, thresh, llr, j.hard, rel, weak_bit, j.erased);
      rc = brc_model_hard_decode(j.n, j.k, j.hard, j.erased, out, err_count, rho);
      if (rc <= MODEL_CORRECTED || rho > j.parity - 2) continue;
      rc = brc_model_soft_decode(j.n, j.k, eta, thresh, llr, out, tv_index, err_count, eta_job);
      if (rc != 1) continue;

      // Record rows in selection order, with the hard word's syndromes
      j.rho = rho;
      j.points = j.parity - rho;
      j.eta_job = eta_job;
      void'(brc_model_unreliable_set(j.n, j.k, eta, thresh, llr, pos, rank));
      void'(brc_model_syndromes(j.n, j.k, j.hard, syn));
      for (int i = 0; i < 512; i++) j.in_rbar[i] = 0;
      for (int m = 0; m < j.parity; m++) begin
        j.rbar_pos[m] = pos[m];
        j.in_rbar[pos[m]] = 1;
        j.rec[m].unrel.pos = pos_t'(pos[m]);
        j.rec[m].unrel.hard = sym_t'(j.hard[pos[m]]);
        j.rec[m].unrel.second = sym_t'(j.hard[pos[m]] ^ (1 << weak_bit[pos[m]]));
        j.rec[m].unrel.erased = j.erased[pos[m]] != 0;
        j.rec[m].syndrome = sym_t'(syn[m]);
      end

      j.info = '0;
      j.info.job.id = JOB_W'($urandom_range(SLOTS - 1, 0));
      j.info.job.gen = GEN_W'(index);
      j.info.rec = rec_idx_t'($urandom_range(ENTRIES - 1, 0));
      j.info.n = N_W'(j.n);
      j.info.parity = PAR_W'(j.parity);
      j.info.rho = PAR_W'(rho);
      j.info.points = PTS_W'(j.points);
      j.info.eta_job = ETA_W'(eta_job);

      // Soft reliabilities away from the reset table and different in every job, set without a
      // random draw so that each seed keeps its words
      j.info.rel_keep = rel_t'(5 * index + 2);
      j.info.rel_fix = rel_t'(5 * index + 3 + index % 15);

      // A failing job takes another index whose vector the reference rejects
      j.tv_index = tv_index;
      if (kind == KIND_FAIL) begin
        int other;
        bit found;
        found = 1'b0;
        for (int t = 0; t < (1 << eta_job) && !found; t++) begin
          other = (tv_index + 1 + t) % (1 << eta_job);
          if (other == tv_index) continue;
          if (!decision_of(j, llr, other, q0, q1)) continue;
          reference(j, q0, q1, other, ref_ok, ref_errors, ref_word, ref_corrections);
          if (!ref_ok) found = 1'b1;
        end
        if (!found) continue;
        j.tv_index = other;
        j.expect_ok = 1'b0;
        j.expect_errors = 0;
        for (int i = 0; i < 512; i++) j.expect_word[i] = j.hard[i];
      end else begin
        if (!decision_of(j, llr, tv_index, q0, q1)) continue;
        reference(j, q0, q1, tv_index, ref_ok, ref_errors, ref_word, ref_corrections);
        if (!ref_ok || ref_errors != err_count) begin
          fail($sformatf(
               "job %0d: reference disagrees with the model (ok %0b, %0d against %0d)",
               index,
               ref_ok,
               ref_errors,
               err_count
               ));
        end
        for (int i = 0; i < j.n; i++) begin
          if (ref_word[i] != out[i]) begin
            fail($sformatf("job %0d: reference word differs from the model at %0d", index, i));
            break;
          end
        end
        if (kind == KIND_BURST && ref_corrections < BURST_RELIABLE) continue;
        if (kind == KIND_LATE && ref_corrections != late_errors) continue;
        if (ref_corrections > corrections_max) corrections_max = ref_corrections;
        j.expect_ok = kind != KIND_CHECK_FAULT;
        j.expect_errors = err_count;
        for (int i = 0; i < 512; i++) j.expect_word[i] = out[i];
      end

      // Store slot holds the hard word with its erasure flags, and reliabilities that the commit
      // must replace, fill lanes included
      for (int r = 0; r < ROWS; r++) begin
        j.store[r] = '0;
        for (int l = 0; l < LANES; l++) begin
          int p;
          p = LANES * (j.rows - 1 - r) + LANES - 1 - l;
          j.store[r].rel[l] = rel_t'(r + 4 * l + 1);
          if (r < j.rows && p < j.n) begin
            j.store[r].sym[l] = sym_t'(j.hard[p]);
            j.store[r].erased[l] = j.erased[p] != 0;
          end
        end
      end
      return j;
    end
    $display("FAIL: no suitable word found in %0d tries", MAX_TRIES);
    $finish;
    return j;
  endfunction

  // Record read port, one cycle of latency
  always @(posedge clk) begin
    if (rst_n && rec_rd_valid) begin
      if (int'(rec_rd.row) >= 48) fail("record read past the last row");
      else rec_rd_data <= rec_mem[rec_rd.entry][rec_rd.row];
    end
  end

  // Store read and write ports of the committed slot
  always @(posedge clk) begin
    if (rst_n && cm_rd_valid) begin
      brc_store_row_t row;
      if (!commit_open) fail("store read outside a commit");
      if (int'(cm_rd_slot) != commit_slot) fail($sformatf("store read of slot %0d", cm_rd_slot));
      if (int'(cm_rd_row) >= commit_rows) fail($sformatf("store read of row %0d", cm_rd_row));
      row = slot_mem[cm_rd_slot][cm_rd_row];
      if (corrupt_armed && int'(cm_rd_row) == corrupt_row) begin
        row.sym[corrupt_bit/SYM_W][corrupt_bit%SYM_W] ^= 1'b1;
        corrupt_armed <= 1'b0;
      end
      cm_rd_data <= row;
    end
    if (rst_n && cm_wr_valid) begin
      if (!commit_open) fail("store write outside a commit");
      if (int'(cm_wr.slot) != commit_slot) fail($sformatf("store write to slot %0d", cm_wr.slot));
      if (int'(cm_wr.row) >= commit_rows) fail($sformatf("store write to row %0d", cm_wr.row));
      else begin
        written[cm_wr.row]++;
        slot_mem[cm_wr.slot][cm_wr.row] <= cm_wr.data;
      end
      if (cm_wr.last != (int'(cm_wr.row) == commit_rows - 1)) fail("store write last flag");
      words_written++;
    end
  end

  // Results and commit ends
  always @(posedge clk) begin
    if (rst_n && result_valid) begin
      results.push_back(result);
      result_cycles.push_back(cycle);
      foreach (dropped[d]) begin
        if (dropped[d] == result.job) fail($sformatf("result for dropped job %0h", result.job));
      end
    end
    if (rst_n && commit_done_valid) begin
      dones.push_back(commit_done);
      done_cycles.push_back(cycle);
    end
    if (rst_n && start_valid && start_ready) start_cycle = cycle;
  end

  // Print state changes with +trace
  always @(posedge clk) begin
    if ($test$plusargs("trace") && dut.state_q != dut.state_d)
      $display(
          "TRACE %0d state %s -> %s", cycle - start_cycle, dut.state_q.name(), dut.state_d.name()
      );
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace") && dut.u_solve.state_q != dut.u_solve.state_d)
      $display(
          "TRACE %0d solve %s -> %s",
          cycle - start_cycle,
          dut.u_solve.state_q.name(),
          dut.u_solve.state_d.name()
      );
    if ($test$plusargs("trace") && dut.u_check.state_q != dut.u_check.state_d)
      $display(
          "TRACE %0d check %s -> %s",
          cycle - start_cycle,
          dut.u_check.state_q.name(),
          dut.u_check.state_d.name()
      );
    if ($test$plusargs("trace") && (dut.u_solve.fold_start_load || dut.u_solve.fold_start_bank))
      $display(
          "TRACE %0d solve fold %s",
          cycle - start_cycle,
          dut.u_solve.fold_start_load ? "group" : "bank"
      );
    if ($test$plusargs("trace") && (dut.u_check.fold_start_load || dut.u_check.fold_start_bank))
      $display(
          "TRACE %0d check fold %s",
          cycle - start_cycle,
          dut.u_check.fold_start_load ? "group" : "bank"
      );
    if ($test$plusargs("trace") && dut.chien_corr_valid)
      $display("TRACE %0d correction at %0d", cycle - start_cycle, dut.chien_corr_pos);
  end

  // Check the outputs quiet in reset at the rising edge, because the falling edge is where the
  // test drives the reset and the two would race
  always @(posedge clk) begin
    if (!rst_n && (result_valid !== 1'b0 || commit_done_valid !== 1'b0 || cm_wr_valid !== 1'b0
                   || rec_rd_valid !== 1'b0 || start_ready !== 1'b0)) begin
      fail("output active in reset");
    end
  end

  // Flip one syndrome bit on its way into the check core only, so the pre-commit check must fail
  sym_t fault_syn;

  task automatic inject_check_fault(input corr_job j);
    int row;
    row = $urandom_range(j.parity - 1, 0);
    watch("record row to fault");
    while (!(dut.row_valid_q && int'(dut.row_index_q) == row)) @(negedge clk);
    unwatch();
    fault_syn = rec_rd_data.syndrome ^ sym_t'(1 << $urandom_range(SYM_W - 1, 0));
    force dut.u_check.ld_syn_i = fault_syn;
    @(negedge clk);
    release dut.u_check.ld_syn_i;
  endtask

  // Wait for a result at the negative edge
  task automatic wait_result();
    watch("result");
    do @(negedge clk); while (results.size() == 0);
    unwatch();
  endtask

  task automatic pulse_abort(input brc_job_tag_t tag);
    abort_valid = 1'b1;
    abort_job   = tag;
    @(negedge clk);
    abort_valid = 1'b0;
    abort_job   = '0;
  endtask

  task automatic pulse_go(input brc_job_tag_t tag);
    commit_go  = 1'b1;
    commit_job = tag;
    @(negedge clk);
    commit_go  = 1'b0;
    commit_job = '0;
  endtask

  // Offer the start until it is taken
  task automatic drive_start(input corr_job j);
    start_valid = 1'b1;
    start = j.info;
    dec = j.decision;
    watch("start ready");
    while (!start_ready) @(negedge clk);
    unwatch();
    @(negedge clk);
    start_valid = 1'b0;
    start = brc_soft_job_t'({$urandom, $urandom});
    dec.q0 = '0;
  endtask

  // Check the written slot against the model's word, and each symbol's reliability against its
  // own change
  function automatic void check_slot(input corr_job j);
    for (int r = 0; r < j.rows; r++) begin
      if (written[r] != 1)
        fail($sformatf("job %0d: row %0d written %0d times", j.index, r, written[r]));
      if (slot_mem[j.info.job.id][r].erased != '0)
        fail($sformatf("job %0d: row %0d keeps erasure flags", j.index, r));
      for (int l = 0; l < LANES; l++) begin
        int p;
        int expect_sym;
        int expect_rel;
        p = LANES * (j.rows - 1 - r) + LANES - 1 - l;
        expect_sym = (p < j.n) ? j.expect_word[p] : 0;
        if (int'(slot_mem[j.info.job.id][r].sym[l]) != expect_sym) begin
          fail($sformatf(
               "job %0d: position %0d is %0d, expected %0d",
               j.index,
               p,
               slot_mem[j.info.job.id][r].sym[l],
               expect_sym
               ));
        end
        if (p >= j.n) begin
          expect_rel = 0;
        end else if (j.expect_word[p] != j.hard[p]) begin
          expect_rel = int'(j.info.rel_fix);
          rel_fixed++;
        end else begin
          expect_rel = int'(j.info.rel_keep);
          rel_kept++;
        end
        if (int'(slot_mem[j.info.job.id][r].rel[l]) != expect_rel) begin
          fail($sformatf(
               "job %0d: reliability of position %0d is %0d, expected %0d",
               j.index,
               p,
               slot_mem[j.info.job.id][r].rel[l],
               expect_rel
               ));
        end
      end
    end
  endfunction

  // Run one job through start, result and commit
  task automatic run_job(input corr_job j);
    brc_corr_result_t res;
    brc_job_tag_t     wrong;
    int               latency;
    int               bound;
    int               wait_cycles;

    // Load the record entry and the slot
    for (int m = 0; m < 48; m++)
      rec_mem[j.info.rec][m] = (m < j.parity) ? j.rec[m] : brc_rec_row_t'($urandom);
    for (int r = 0; r < ROWS; r++) begin
      slot_mem[j.info.job.id][r] = j.store[r];
      written[r] = 0;
    end
    commit_slot   = int'(j.info.job.id);
    commit_rows   = j.rows;
    words_written = 0;
    results.delete();
    dones.delete();
    dropped.delete();
    result_cycles.delete();
    done_cycles.delete();

    if (!b2b) repeat ($urandom_range(max_gap, 0)) @(negedge clk);
    drive_start(j);
    wrong = j.info.job;
    wrong.gen = wrong.gen + 1'b1;

    // Early abort, or a reset in the middle of the job
    if (j.kind == KIND_ABORT || j.kind == KIND_RESET) begin
      wait_cycles = $urandom_range(result_latency - 2, 1);
      for (int c = 0; c < wait_cycles && results.size() == 0; c++) begin
        if ($urandom_range(99, 0) < 2) pulse_abort(wrong);
        else @(negedge clk);
      end
      if (results.size() != 0) begin
        fail($sformatf("job %0d: result before the abort", j.index));
        return;
      end
      if (j.kind == KIND_ABORT) begin
        dropped.push_back(j.info.job);
        pulse_abort(j.info.job);
        if (!start_ready) fail($sformatf("job %0d: not free after the abort", j.index));
      end else begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        if (!start_ready) fail($sformatf("job %0d: not ready after reset", j.index));
      end
      $display("[%0d] job %0d %s after %0d cycles", cycle, j.index, KIND_NAME[j.kind], wait_cycles);
      repeat (DROP_QUIET) @(negedge clk);
      if (results.size() != 0 || words_written != 0)
        fail($sformatf("job %0d: activity after drop", j.index));
      return;
    end

    if (j.kind == KIND_CHECK_FAULT) inject_check_fault(j);
    wait_result();
    res = results.pop_front();
    if (res.job != j.info.job) fail($sformatf("job %0d: result tag %0h", j.index, res.job));
    if (res.ok != j.expect_ok)
      fail($sformatf("job %0d: ok %0b, expected %0b", j.index, res.ok, j.expect_ok));
    if (int'(res.tv_index) != j.tv_index)
      fail($sformatf("job %0d: index %0d", j.index, res.tv_index));
    if (res.ok && int'(res.err_count) != j.expect_errors) begin
      fail($sformatf("job %0d: %0d errors, expected %0d", j.index, res.err_count, j.expect_errors));
    end

    // A failing job frees the unit and never writes
    if (!j.expect_ok) begin
      if (!start_ready) fail($sformatf("job %0d: not free after a failed result", j.index));
      pulse_go(j.info.job);
      repeat (20) @(negedge clk);
      if (words_written != 0 || dones.size() != 0)
        fail($sformatf("job %0d: failed job wrote", j.index));
      $display("[%0d] job %0d %s rejected (index %0d, rho %0d)", cycle, j.index, KIND_NAME[j.kind],
               j.tv_index, j.rho);
      return;
    end

    // Abort while the result waits for its commit
    if (j.kind == KIND_ABORT_HOLD) begin
      repeat ($urandom_range(5, 0)) @(negedge clk);
      dropped.push_back(j.info.job);
      pulse_abort(j.info.job);
      pulse_go(j.info.job);
      repeat (20) @(negedge clk);
      if (words_written != 0 || dones.size() != 0)
        fail($sformatf("job %0d: aborted job wrote", j.index));
      if (!start_ready) fail($sformatf("job %0d: not free after the abort", j.index));
      $display("[%0d] job %0d aborted while held", cycle, j.index);
      return;
    end

    // Grant the commit, after a stray grant for another tag; aborts during the commit are ignored
    if (!b2b) begin
      repeat ($urandom_range(max_gap, 0)) @(negedge clk);
      pulse_go(wrong);
      repeat (3) @(negedge clk);
      if (words_written != 0) fail($sformatf("job %0d: commit on a wrong tag", j.index));
    end
    if (j.kind == KIND_CORRUPT) begin
      corrupt_armed = 1'b1;
      corrupt_row   = $urandom_range(j.rows - 1, 0);
      corrupt_bit   = $urandom_range(LANES * SYM_W - 1, 0);
      if (corrupt_row == 0) corrupt_bit = (LANES - 1) * SYM_W + corrupt_bit % SYM_W;
    end
    commit_open = 1'b1;
    pulse_go(j.info.job);
    if (!b2b) pulse_abort(j.info.job);
    watch("commit done");
    while (dones.size() == 0) @(negedge clk);
    unwatch();
    commit_open = 1'b0;
    if (dones[0].job != j.info.job) fail($sformatf("job %0d: commit done tag", j.index));
    if (dones[0].integrity_ok != (j.kind != KIND_CORRUPT)) begin
      fail($sformatf("job %0d: integrity %0b", j.index, dones[0].integrity_ok));
    end
    if (j.kind != KIND_CORRUPT) check_slot(j);

    latency = done_cycles[0] - start_cycle;
    result_latency = result_cycles[0] - start_cycle;
    bound = brc_model_corr_latency(j.n, j.k, j.rho);
    $display(
        "[%0d] job %0d %s: (%0d,%0d) rho %0d index %0d, %0d changes, result after %0d, commit done after %0d cycles, T_corr %0d",
        cycle, j.index, KIND_NAME[j.kind], j.n, j.k, j.rho, j.tv_index, j.expect_errors,
        result_cycles[0] - start_cycle, latency, bound);
    if (b2b || max_gap == 0) begin
      // Latency counts from the start when the commit is granted at once
      if (latency > latency_max) latency_max = latency;
      latency_sum += latency;
      latency_count++;
      if (latency > bound) begin
        fail($sformatf(
             "job %0d: start to commit done %0d cycles exceeds T_corr %0d", j.index, latency, bound
             ));
      end
    end
  endtask

  // Pick the kind of each job from the weights
  function automatic int pick_kind();
    int total;
    int roll;
    total = 0;
    for (int k = 0; k < KINDS; k++) total += kind_pct[k];
    roll = $urandom_range(total - 1, 0);
    for (int k = 0; k < KINDS; k++) begin
      if (roll < kind_pct[k]) return k;
      roll -= kind_pct[k];
    end
    return KIND_PASS;
  endfunction

  initial begin
    corr_job j;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 8;
    if (!$value$plusargs("n=%d", code_n)) code_n = 458;
    if (!$value$plusargs("k=%d", code_k)) code_k = 410;
    if (!$value$plusargs("eta=%d", eta)) eta = 10;
    if (!$value$plusargs("thresh=%d", thresh)) thresh = 0;
    if (!$value$plusargs("snr=%d", snr)) snr = 600;
    if (!$value$plusargs("gap=%d", max_gap)) max_gap = 0;
    if (!$value$plusargs("pass=%d", kind_pct[KIND_PASS])) kind_pct[KIND_PASS] = 100;
    if (!$value$plusargs("fail=%d", kind_pct[KIND_FAIL])) kind_pct[KIND_FAIL] = 0;
    if (!$value$plusargs("abort=%d", kind_pct[KIND_ABORT])) kind_pct[KIND_ABORT] = 0;
    if (!$value$plusargs("abort_hold=%d", kind_pct[KIND_ABORT_HOLD])) kind_pct[KIND_ABORT_HOLD] = 0;
    if (!$value$plusargs("corrupt=%d", kind_pct[KIND_CORRUPT])) kind_pct[KIND_CORRUPT] = 0;
    if (!$value$plusargs("reset=%d", kind_pct[KIND_RESET])) kind_pct[KIND_RESET] = 0;
    if (!$value$plusargs("check_fault=%d", kind_pct[KIND_CHECK_FAULT])) begin
      kind_pct[KIND_CHECK_FAULT] = 0;
    end
    if (!$value$plusargs("burst=%d", kind_pct[KIND_BURST])) kind_pct[KIND_BURST] = 0;
    if (!$value$plusargs("late=%d", kind_pct[KIND_LATE])) kind_pct[KIND_LATE] = 0;

    // The second bank of corrections fills last when it holds one term
    if (!$value$plusargs("late_errors=%d", late_errors)) begin
      late_errors = ((code_n - code_k) / 2 > 16) ? 17 : (code_n - code_k) / 2;
    end
    if (kind_pct[KIND_BURST] != 0 && code_n - code_k < 2 * BURST_RELIABLE) begin
      $display("FAIL: burst jobs need n - k of at least %0d", 2 * BURST_RELIABLE);
      $finish;
    end
    b2b = $test$plusargs("b2b");
    check_corr_time();
    void'($urandom(seed));
    channel_seed = seed * 100000 + 1;
    gf_build();
    $display("tb_brc_corr: seed %0d, %0d jobs of (%0d,%0d), eta %0d, threshold %0d, %0d.%02d dB%s",
             seed, jobs, code_n, code_k, eta, thresh, snr / 100, snr % 100,
             b2b ? ", back to back" : "");

    start_valid   = 1'b0;
    start         = '0;
    dec           = '0;
    commit_go     = 1'b0;
    commit_job    = '0;
    abort_valid   = 1'b0;
    abort_job     = '0;
    corrupt_armed = 1'b0;
    commit_open   = 1'b0;

    // Assert reset with an edge so that the asynchronous resets act before the first clock
    rst_n         = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < jobs; index++) begin
      int kind;
      kind = pick_kind();
      j = make_job(index, kind);
      kind_count[kind]++;
      run_job(j);
    end

    repeat (50) @(negedge clk);
    for (int k = 0; k < KINDS; k++) begin
      if (kind_pct[k] != 0 && kind_count[k] == 0)
        fail($sformatf("no %s job was run", KIND_NAME[k]));
    end
    $display(
        "tb_brc_corr: jobs pass %0d, fail %0d, abort %0d, abort-hold %0d, corrupt %0d, reset %0d, check-fault %0d, burst %0d, late %0d",
        kind_count[KIND_PASS], kind_count[KIND_FAIL], kind_count[KIND_ABORT],
        kind_count[KIND_ABORT_HOLD], kind_count[KIND_CORRUPT], kind_count[KIND_RESET],
        kind_count[KIND_CHECK_FAULT], kind_count[KIND_BURST], kind_count[KIND_LATE]);
    $display("tb_brc_corr: most corrections in R %0d", corrections_max);
    $display("tb_brc_corr: committed reliabilities checked on %0d changed and %0d kept symbols",
             rel_fixed, rel_kept);
    if (latency_count != 0) begin
      $display(
          "tb_brc_corr: start to commit done at (%0d,%0d): max %0d, mean %0d cycles over %0d jobs (T_corr %0d at rho 0)",
          code_n, code_k, latency_max, int'(latency_sum / latency_count), latency_count, t_corr());
    end
    if (errors == 0) $display("PASS tb_brc_corr");
    else $display("FAIL tb_brc_corr: %0d errors", errors);
    $finish;
  end

endmodule : tb_brc_corr
