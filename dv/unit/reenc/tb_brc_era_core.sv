// Erasure decoder core testbench

module tb_brc_era_core
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_model_pkg::*;
#(
    parameter bit VPOLY_IN = 1'b0
);

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int JOB_TIMEOUT = 5000;
  localparam int FORNEY_BUDGET = 700;
  localparam int TERMS_NORMAL_MAX = 24;
  localparam int TERMS_CHECK_MAX = 72;

  // Job kinds
  typedef enum int {
    KIND_NORMAL,
    KIND_CHECK_CLEAN,
    KIND_CHECK_DIRTY
  } kind_e;

  logic                    clk;
  logic                    rst_n;
  logic                    start;
  logic        [PAR_W-1:0] parity;
  logic                    check;
  logic                    ld_valid;
  logic        [PAR_W-1:0] ld_index;
  pos_t                    ld_pos;
  sym_t                    ld_value;
  sym_t                    ld_syn;
  logic                    term_valid;
  logic                    term_ready;
  pos_t                    term_pos;
  sym_t                    term_value;
  logic                    go;
  logic                    busy;
  logic                    out_valid;
  logic        [PAR_W-1:0] out_index;
  sym_t                    out_value;
  sym_t                    out_vprime;
  logic                    done;
  logic                    syn_zero;
  sym_t        [PAR_MAX:0] v_coef;
  sym_t        [PAR_MAX:0] v_coef_in;
  logic                    abort;

  longint                  cycle;
  int unsigned             errors;
  int                      seed;
  int                      exp_table         [2046];
  int                      log_table         [1024];

  // Outputs seen by the monitor
  int                      seen_index        [   $];
  int                      seen_value        [   $];
  int                      seen_vprime       [   $];
  int                      seen_done;
  bit                      seen_syn_zero;
  longint                  done_cycle;
  longint                  go_cycle;
  int                      worst_cycles;
  int                      worst_total;
  int                      worst_total_terms;
  longint                  start_cycle;
  int                      worst_parity;

  brc_era_core #(
      .VPOLY_IN(VPOLY_IN)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .parity_i    (parity),
      .check_i     (check),
      .ld_valid_i  (ld_valid),
      .ld_index_i  (ld_index),
      .ld_pos_i    (ld_pos),
      .ld_value_i  (ld_value),
      .ld_syn_i    (ld_syn),
      .term_valid_i(term_valid),
      .term_ready_o(term_ready),
      .term_pos_i  (term_pos),
      .term_value_i(term_value),
      .go_i        (go),
      .busy_o      (busy),
      .out_valid_o (out_valid),
      .out_index_o (out_index),
      .out_value_o (out_value),
      .out_vprime_o(out_vprime),
      .done_o      (done),
      .syn_zero_o  (syn_zero),
      .v_coef_o    (v_coef),
      .v_coef_i    (v_coef_in),
      .abort_i     (abort)
  );

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Field arithmetic of the testbench, from x^10 + x^3 + 1
  function automatic void gf_build();
    int x = 1;
    for (int e = 0; e < 1023; e++) begin
      exp_table[e]      = x;
      exp_table[e+1023] = x;
      log_table[x]      = e;
      x                 = x << 1;
      if ((x & 1024) != 0) begin
        x = x ^ 'h409;
      end
    end
  endfunction

  function automatic int gmul(int a, int b);
    if (a == 0 || b == 0) begin
      return 0;
    end
    return exp_table[log_table[a]+log_table[b]];
  endfunction

  function automatic int apow(int e);
    return exp_table[e%1023];
  endfunction

  // Output monitor
  always @(negedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        seen_index.push_back(int'(out_index));
        seen_value.push_back(int'(out_value));
        seen_vprime.push_back(int'(out_vprime));
      end
      if (done) begin
        seen_done++;
        seen_syn_zero = syn_zero;
        done_cycle    = cycle;
      end
      if (!busy && out_valid) begin
        $display("ERROR out_valid while idle");
        errors++;
      end
    end
  end

  task automatic idle_inputs();
    start      = 1'b0;
    parity     = '0;
    check      = 1'b0;
    ld_valid   = 1'b0;
    ld_index   = '0;
    ld_pos     = '0;
    ld_value   = '0;
    ld_syn     = '0;
    term_valid = 1'b0;
    term_pos   = '0;
    term_value = '0;
    go         = 1'b0;
    abort      = 1'b0;
    v_coef_in  = '0;
  endtask

  // Fill the V(x) input with noise
  task automatic scramble_vpoly();
    for (int i = 0; i <= PAR_MAX; i++) begin
      v_coef_in[i] = sym_t'($urandom_range(1023));
    end
  endtask

  // Drive V(x) on the input
  task automatic drive_vpoly(input int v[49]);
    for (int i = 0; i <= PAR_MAX; i++) begin
      v_coef_in[i] = sym_t'(v[i]);
    end
  endtask

  // Pick count distinct positions below n
  function automatic void pick_positions(int n, int count, ref int pos[]);
    bit used[512];
    pos = new[count];
    for (int m = 0; m < count; m++) begin
      int p;
      do begin
        p = $urandom_range(n - 1);
      end while (used[p]);
      used[p] = 1'b1;
      pos[m]  = p;
    end
  endfunction

  // Drive one job and check it; abort_at >= 0 aborts that many cycles after the start
  task automatic run_job(input int n, input int k, input kind_e kind, input int term_count,
                         input int gap_pct, input int abort_at, input string label);
    int msg[512];
    int cw[512];
    int word[512];
    int syn[48];
    int erased[];
    int term_at[];
    int term_val[];
    int par = n - k;
    bit is_check = (kind != KIND_NORMAL);
    bit expect_zero;
    bit loaded_valid[512];
    int exp_v[49];
    int exp_vprime;
    int waited;
    int spent;
    int jobs_cycles;

    for (int j = 0; j < k; j++) begin
      msg[j] = $urandom_range(1023);
    end
    void'(brc_model_encode(n, k, msg, cw));
    word = cw;

    // Erased positions carry any value in normal mode; check mode loads zero values there
    pick_positions(n, par, erased);
    foreach (erased[m]) begin
      loaded_valid[erased[m]] = 1'b1;
      if (!is_check) begin
        word[erased[m]] = $urandom_range(1023);
      end
    end

    // V(x) over the erased positions
    exp_v    = '{default: 0};
    exp_v[0] = 1;
    for (int m = 0; m < par; m++) begin
      for (int i = m + 1; i >= 0; i--) begin
        exp_v[i] = gmul(exp_v[i], apow(erased[m])) ^ ((i > 0) ? exp_v[i-1] : 0);
      end
    end

    // Terms: errors that the terms cancel, spread over the rest of the word
    term_at  = new[term_count];
    term_val = new[term_count];
    for (int t = 0; t < term_count; t++) begin
      do begin
        term_at[t] = $urandom_range(n - 1);
      end while (loaded_valid[term_at[t]]);
      term_val[t] = $urandom_range(1, 1023);
      word[term_at[t]] ^= term_val[t];
    end
    expect_zero = 1'b1;
    if (kind == KIND_CHECK_DIRTY) begin
      // Leave one error that nothing cancels
      int p;
      do begin
        p = $urandom_range(n - 1);
      end while (loaded_valid[p]);
      word[p] ^= $urandom_range(1, 1023);
      expect_zero = 1'b0;
    end
    void'(brc_model_syndromes(n, k, word, syn));

    seen_index.delete();
    seen_value.delete();
    seen_vprime.delete();
    seen_done = 0;

    // Start
    // Hold V(x) as noise until go, so that a core that takes it before its last fold fails
    @(negedge clk);
    if (VPOLY_IN) begin
      scramble_vpoly();
    end
    start_cycle = cycle;
    start = 1'b1;
    parity = PAR_W'(par);
    check = is_check;
    @(negedge clk);
    start = 1'b0;
    spent = 1;

    // Loads, at random gaps
    for (int m = 0; m < par; m++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        ld_valid = 1'b0;
        @(negedge clk);
        spent++;
      end
      ld_valid = 1'b1;
      ld_index = PAR_W'(m);
      ld_pos   = pos_t'(erased[m]);
      ld_value = is_check ? '0 : sym_t'(word[erased[m]]);
      ld_syn   = sym_t'(syn[m]);
      if (m == par - 1 && term_count == 0 && gap_pct == 0) begin
        go       = 1'b1;
        go_cycle = cycle;
        if (VPOLY_IN) begin
          drive_vpoly(exp_v);
        end
      end
      @(negedge clk);
      spent++;
      go = 1'b0;
      if (abort_at >= 0 && spent >= abort_at) begin
        break;
      end
    end
    ld_valid = 1'b0;

    // Terms under the core's ready
    for (int t = 0; t < term_count && !(abort_at >= 0 && spent >= abort_at); t++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        @(negedge clk);
        spent++;
      end
      term_valid = 1'b1;
      term_pos   = pos_t'(term_at[t]);
      term_value = sym_t'(term_val[t]);
      waited     = 0;
      while (!term_ready) begin
        @(negedge clk);
        spent++;
        waited++;
        if (waited > JOB_TIMEOUT) begin
          $display("ERROR %s term %0d never accepted", label, t);
          errors++;
          break;
        end
      end
      @(negedge clk);
      spent++;
      term_valid = 1'b0;
    end

    if (abort_at >= 0) begin
      while (spent < abort_at) begin
        @(negedge clk);
        spent++;
      end
      // A job whose go came with its last load may end before the abort
      waited = seen_done;
      abort  = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      if (busy) begin
        $display("ERROR %s busy after abort", label);
        errors++;
      end
      repeat (20) @(negedge clk);
      if (seen_done != waited) begin
        $display("ERROR %s done after abort", label);
        errors++;
      end
      return;
    end

    if (!(term_count == 0 && gap_pct == 0)) begin
      go       = 1'b1;
      go_cycle = cycle;
      if (VPOLY_IN) begin
        drive_vpoly(exp_v);
      end
      @(negedge clk);
      go = 1'b0;
    end

    // Wait for done
    waited = 0;
    while (seen_done == 0 && waited < JOB_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    repeat (3) @(negedge clk);
    if (seen_done != 1) begin
      $display("ERROR %s (%0d,%0d) done seen %0d times", label, n, k, seen_done);
      errors++;
      return;
    end
    jobs_cycles = int'(done_cycle - go_cycle);
    if (par == PAR_MAX && int'(done_cycle - start_cycle) > worst_total) begin
      worst_total       = int'(done_cycle - start_cycle);
      worst_total_terms = term_count;
    end

    if (is_check) begin
      if (seen_syn_zero !== expect_zero) begin
        $display("ERROR %s (%0d,%0d) check syn_zero %0d expected %0d", label, n, k, seen_syn_zero,
                 expect_zero);
        errors++;
      end
      if (seen_index.size() != 0) begin
        $display("ERROR %s outputs in check mode", label);
        errors++;
      end
      return;
    end

    if (par == PAR_MAX && term_count == 0 && jobs_cycles > worst_cycles) begin
      worst_cycles = jobs_cycles;
      worst_parity = par;
    end
    if (par == PAR_MAX && term_count <= TERMS_NORMAL_MAX && jobs_cycles > FORNEY_BUDGET + 120) begin
      $display("ERROR %s (%0d,%0d) %0d terms took %0d cycles", label, n, k, term_count,
               jobs_cycles);
      errors++;
    end

    // Values against the codeword, V' against the product formula
    if (seen_index.size() != par) begin
      $display("ERROR %s (%0d,%0d) %0d outputs, expected %0d", label, n, k, seen_index.size(), par);
      errors++;
      return;
    end
    for (int m = 0; m < par; m++) begin
      exp_vprime = 1;
      for (int q = 0; q < par; q++) begin
        if (q != m) begin
          exp_vprime = gmul(exp_vprime, apow(erased[m]) ^ apow(erased[q]));
        end
      end
      if (seen_index[m] != m || seen_value[m] != cw[erased[m]] || seen_vprime[m] != exp_vprime)
          begin
        $display("ERROR %s (%0d,%0d) out %0d: index %0d value %03h vprime %03h, expected %03h %03h",
                 label, n, k, m, seen_index[m], seen_value[m], seen_vprime[m], cw[erased[m]],
                 exp_vprime);
        errors++;
      end
    end

    // V(x) coefficients
    for (int i = 0; i <= par; i++) begin
      if (int'(v_coef[i]) != exp_v[i]) begin
        $display("ERROR %s (%0d,%0d) v_coef[%0d] %03h expected %03h", label, n, k, i, v_coef[i],
                 exp_v[i]);
        errors++;
      end
    end
  endtask

  initial begin
    int    jobs;
    int    n;
    int    k;
    int    par;
    int    terms;
    string mode;

    cycle        = 0;
    errors       = 0;
    worst_cycles = 0;
    worst_total  = 0;
    worst_parity = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    if (!$value$plusargs("mode=%s", mode)) mode = "normal";
    void'($urandom(seed));
    gf_build();

    idle_inputs();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (VPOLY_IN) begin
      $display("era_core: mode %s, %0d jobs, seed %0d, V(x) driven", mode, jobs, seed);
    end else begin
      $display("era_core: mode %s, %0d jobs, seed %0d", mode, jobs, seed);
    end

    for (int j = 0; j < jobs; j++) begin
      case (mode)
        "p48": begin
          n = (j % 2 == 0) ? 458 : 512;
          k = n - 48;
          run_job(n, k, KIND_NORMAL, 0, 0, -1, "p48");
        end
        "terms": begin
          par   = (j % 3 == 0) ? 48 : $urandom_range(2, 48);
          n     = $urandom_range(2 * par + TERMS_NORMAL_MAX, 512);
          k     = n - par;
          terms = $urandom_range(1, TERMS_NORMAL_MAX);
          run_job(n, k, KIND_NORMAL, terms, (j % 2) * 20, -1, "terms");
        end
        "check": begin
          par   = (j % 4 == 0) ? 48 : $urandom_range(2, 48);
          n     = $urandom_range(2 * par + TERMS_CHECK_MAX + 1, 512);
          k     = n - par;
          terms = $urandom_range(0, TERMS_CHECK_MAX);
          run_job(n, k, (j % 2 == 0) ? KIND_CHECK_CLEAN : KIND_CHECK_DIRTY, terms, (j % 3) * 10, -1,
                  "check");
        end
        "abort": begin
          par = $urandom_range(2, 48);
          n   = $urandom_range(2 * par + TERMS_NORMAL_MAX, 512);
          k   = n - par;
          run_job(n, k, KIND_NORMAL, $urandom_range(0, 8), 0, $urandom_range(1, 400), "abort");
          run_job(n, k, KIND_NORMAL, 0, 0, -1, "after abort");
        end
        default: begin
          case (j % 5)
            0: par = 2;
            1: par = 4;
            2: par = $urandom_range(3, 47) | 1;
            3: par = 48;
            default: par = $urandom_range(2, 48);
          endcase
          n = $urandom_range(2 * par, 512);
          k = n - par;
          run_job(n, k, KIND_NORMAL, 0, (j % 3 == 0) ? 25 : 0, -1, "normal");
        end
      endcase
      if ((j + 1) % 10 == 0 || j + 1 == jobs) begin
        $display("era_core: %0d/%0d jobs, %0d errors, cycle %0d", j + 1, jobs, errors, cycle);
      end
    end

    if (worst_total != 0) begin
      $display("era_core: n-k = 48 job with %0d terms, start to done %0d cycles",
               worst_total_terms, worst_total);
    end
    if (worst_parity != 0) begin
      $display("era_core: n-k = 48 job, go to done %0d cycles (budget %0d)", worst_cycles,
               FORNEY_BUDGET);
      if (worst_cycles > FORNEY_BUDGET) begin
        $display("ERROR go to done %0d cycles over the budget", worst_cycles);
        errors++;
      end
    end
    if (errors != 0) begin
      $display("FAIL era_core %s: %0d errors", mode, errors);
      $fatal(1);
    end
    $display("PASS era_core %s: %0d jobs", mode, jobs);
    $finish;
  end

endmodule : tb_brc_era_core
