// Hard decoder core testbench

module tb_brc_hdd_core;
  import brc_pkg::*;
  import brc_hdd_pkg::*;
  import brc_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int NL = 2 * LANES;

  // Core stage timing. The BM loads one cycle after a word's eop row and holds the word for n - k
  // cycles. The Chien stage loads as the BM finishes and holds the word for one cycle a row pair,
  // and never fewer than CHIEN_MIN_SLOT. The verdict comes VERDICT_AFTER_STAGES cycles after the
  // BM and Chien cycles.
  localparam int CHIEN_MIN_SLOT = 4;
  localparam int VERDICT_AFTER_STAGES = 6;

  // Error pattern of a word
  typedef enum int {
    PAT_CLEAN,
    PAT_ERRORS,
    PAT_MIXED,
    PAT_LIMIT,
    PAT_FULL_ERASE,
    PAT_OVER_ERASE,
    PAT_BEYOND,
    PAT_HOLE,
    PAT_RANDOM
  } pattern_e;

  // Word as sent and as the model decodes it
  typedef struct {
    int unsigned  id;
    int           n;
    int           k;
    brc_geom_t    geom;
    brc_job_tag_t job;
    pattern_e     pattern;
    int           hard[512];
    int           erased[512];
    int           fixed[512];
    int           status;
    int           err_count;
    int           rho;
    longint       eop_cycle;
    int           pairs_seen;
  } word_t;

  // Traffic phase
  typedef struct {
    string name;
    int    words;
    int    shape;
    int    pattern;
    int    gap_pct;
    int    idle_pct;
    bit    no_stall;
    bit    reset_mid;
  } phase_t;

  // Code shapes; shape -1 picks any legal code, -2 picks among the named ones
  localparam int SHAPES = 14;
  localparam int SHAPE_N[SHAPES] = '{458, 200, 512, 96, 60, 8, 23, 255, 101, 5, 4, 64, 192, 12};
  localparam int SHAPE_K[SHAPES] = '{410, 152, 464, 48, 12, 6, 13, 207, 53, 3, 2, 48, 144, 9};

  logic                               clk;
  logic                               rst_n;
  brc_geom_t                          start_geom;
  logic                               start_ready;
  logic                               in_valid;
  logic                               in_sop;
  logic                               in_eop;
  sym_t         [          LANES-1:0] in_hard;
  logic         [          LANES-1:0] in_erased;
  brc_geom_t                          in_geom;
  brc_job_tag_t                       in_job;
  logic                               ep_valid;
  brc_job_tag_t                       ep_job;
  logic         [          ROW_W-1:0] ep_row;
  sym_t         [HDD_CHIEN_LANES-1:0] ep_sym;
  logic                               verdict_valid;
  brc_job_tag_t                       verdict_job;
  logic                               verdict_ok;
  logic                               verdict_erasures;
  logic         [       ERRCNT_W-1:0] verdict_err_count;
  logic         [      ERASCNT_W-1:0] verdict_rho;
  logic         [       MARGIN_W-1:0] verdict_margin;
  logic                               verdict_unchecked;

  longint                             cycle;
  int unsigned                        errors;
  int unsigned                        next_id;
  word_t                              pending           [$];
  int unsigned                        stat_ok;
  int unsigned                        stat_fail;
  int unsigned                        stat_over;
  int unsigned                        stat_hole;
  int unsigned                        stat_bound;
  int unsigned                        stat_corrected;
  int unsigned                        stat_unchecked;
  int unsigned                        stat_class        [4];
  int unsigned                        stalls;
  longint                             last_eop;
  brc_geom_t                          last_geom;
  bit                                 have_last;

  brc_hdd_core dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .start_geom_i       (start_geom),
      .start_ready_o      (start_ready),
      .in_valid_i         (in_valid),
      .in_sop_i           (in_sop),
      .in_eop_i           (in_eop),
      .in_hard_i          (in_hard),
      .in_erased_i        (in_erased),
      .in_geom_i          (in_geom),
      .in_job_i           (in_job),
      .ep_valid_o         (ep_valid),
      .ep_job_o           (ep_job),
      .ep_row_o           (ep_row),
      .ep_sym_o           (ep_sym),
      .verdict_valid_o    (verdict_valid),
      .verdict_job_o      (verdict_job),
      .verdict_ok_o       (verdict_ok),
      .verdict_erasures_o (verdict_erasures),
      .verdict_err_count_o(verdict_err_count),
      .verdict_rho_o      (verdict_rho),
      .verdict_margin_o   (verdict_margin),
      .verdict_unchecked_o(verdict_unchecked)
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

  // Geometry of a code, computed here from n and k
  function automatic brc_geom_t make_geom(int n, int k);
    brc_geom_t g;
    g.n      = N_W'(n);
    g.k      = N_W'(k);
    g.parity = PAR_W'(n - k);
    g.rows   = ROWCNT_W'((n + 3) / 4);
    g.fill   = FILL_W'((4 - n % 4) % 4);
    return g;
  endfunction

  function automatic int expected_latency(int n, int k);
    return (n - k) + ((n + 3) / 4 + 1) / 2 + VERDICT_AFTER_STAGES;
  endfunction

  // Smallest eop-to-eop distance that the stage plan allows: the next word's BM loads once the
  // previous one is free, and its Chien search no earlier than the last cycle of the previous slot
  function automatic int expected_spacing(int n0, int k0, int n1, int k1);
    int slot;
    int gap;
    slot = ((n0 + 3) / 4 + 1) / 2;
    if (slot < CHIEN_MIN_SLOT) slot = CHIEN_MIN_SLOT;
    gap = n0 - k0;
    if (n0 - k0 + slot - (n1 - k1) > gap) gap = n0 - k0 + slot - (n1 - k1);
    if ((n1 + 3) / 4 > gap) gap = (n1 + 3) / 4;
    return gap;
  endfunction

  // Field product, written out from x^10 + x^3 + 1
  function automatic int field_mul(int a, int b);
    int product;
    product = 0;
    for (int i = 9; i >= 0; i--) begin
      product = product << 1;
      if (product[10]) product = product ^ 'h409;
      if (b[i]) product = product ^ a;
    end
    return product;
  endfunction

  function automatic int field_pow(int e);
    int value;
    value = 1;
    for (int i = 0; i < e; i++) value = field_mul(value, 2);
    return value;
  endfunction

  // Systematic encoder for codes outside the profile limits, which the model refuses
  task automatic own_encode(input int n, input int k, input int msg[512], output int cw[512]);
    int par;
    int gen [49];
    int rem [48];
    par = n - k;
    gen = '{default: 0};
    gen[0] = 1;
    for (int j = 1; j <= par; j++) begin
      int root;
      root = field_pow(j);
      for (int i = j; i >= 1; i--) gen[i] = gen[i-1] ^ field_mul(gen[i], root);
      gen[0] = field_mul(gen[0], root);
    end
    rem = '{default: 0};
    for (int j = k - 1; j >= 0; j--) begin
      int feedback;
      feedback = msg[j] ^ rem[par-1];
      for (int i = par - 1; i >= 1; i--) rem[i] = rem[i-1] ^ field_mul(feedback, gen[i]);
      rem[0] = field_mul(feedback, gen[0]);
    end
    for (int i = 0; i < 512; i++) begin
      cw[i] = (i < par) ? rem[i] : ((i < n) ? msg[i-par] : 0);
    end
  endtask

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // Pick distinct positions
  function automatic void pick_positions(int n, int count, ref int mark[512], input int value);
    int placed;
    placed = 0;
    while (placed < count) begin
      int p;
      p = rand_range(0, n - 1);
      if (mark[p] == 0) begin
        mark[p] = value;
        placed++;
      end
    end
  endfunction

  // Build one word with its pattern and the model's answer
  task automatic make_word(input int n, input int k, input pattern_e pattern, output word_t w);
    int msg[512];
    int cw[512];
    int fixed[512];
    int mark[512];
    int erased[512];
    int par;
    int rho;
    int errs;
    int err_count;
    int rho_out;
    int status;
    par = n - k;
    for (int i = 0; i < 512; i++) begin
      msg[i]  = (i < k) ? int'($urandom_range(1023)) : 0;
      mark[i] = 0;
    end
    if (k >= par) begin
      status = brc_model_encode(n, k, msg, cw);
      if (status != 0) begin
        $display("ERROR model refused code (%0d,%0d)", n, k);
        errors++;
      end
    end else begin
      own_encode(n, k, msg, cw);
      if ((pattern == PAT_BEYOND) || (pattern == PAT_HOLE) || (pattern == PAT_RANDOM)) begin
        pattern = PAT_MIXED;
      end
    end

    // Choose erasures and errors
    rho  = 0;
    errs = 0;
    case (pattern)
      PAT_CLEAN: begin
      end
      PAT_ERRORS: errs = rand_range(1, par / 2);
      PAT_MIXED: begin
        rho  = rand_range(0, par);
        errs = rand_range(0, (par - rho) / 2);
      end
      PAT_LIMIT: begin
        rho  = rand_range(0, par - 1);
        errs = (par - rho) / 2;
      end
      PAT_FULL_ERASE: rho = par;
      PAT_OVER_ERASE: rho = rand_range(par + 1, (n < par + 60) ? n : par + 60);
      PAT_BEYOND: begin
        rho  = rand_range(0, par - 1);
        errs = (par - rho) / 2 + 1 + rand_range(0, 3);
        if (rho + errs > n) errs = n - rho;
      end
      PAT_HOLE: begin
        rho  = par - 1;
        errs = 1;
      end
      default: begin
        rho  = rand_range(0, par + 2);
        errs = rand_range(0, par);
        if (rho + errs > n) errs = n - rho;
      end
    endcase

    // Erased symbols are wrong half of the time; errors always are
    pick_positions(n, rho, mark, 1);
    pick_positions(n, errs, mark, 2);
    for (int i = 0; i < 512; i++) begin
      erased[i] = (mark[i] == 1) ? 1 : 0;
      w.hard[i] = cw[i];
      if ((mark[i] == 2) || ((mark[i] == 1) && ($urandom_range(1) == 1))) begin
        w.hard[i] = cw[i] ^ rand_range(1, 1023);
      end
      w.erased[i] = erased[i];
    end

    if (k >= par) begin
      status = brc_model_hard_decode(n, k, w.hard, erased, fixed, err_count, rho_out);
    end else begin
      // Within the decoding radius the answer is the injected pattern itself
      rho_out   = rho;
      err_count = 0;
      for (int i = 0; i < 512; i++) begin
        fixed[i] = cw[i];
        if (w.hard[i] != cw[i]) err_count++;
      end
      if (rho > par) status = MODEL_TOO_MANY_ERASURES;
      else if (err_count == 0) status = MODEL_CLEAN;
      else status = MODEL_CORRECTED;
    end
    w.id         = next_id;
    w.n          = n;
    w.k          = k;
    w.geom       = make_geom(n, k);
    w.job        = brc_job_tag_t'(next_id);
    w.pattern    = pattern;
    w.fixed      = fixed;
    w.status     = status;
    w.err_count  = err_count;
    w.rho        = rho_out;
    w.eop_cycle  = -1;
    w.pairs_seen = 0;
    next_id++;
    if (status < 0) begin
      $display("ERROR model failed on code (%0d,%0d)", n, k);
      errors++;
    end
  endtask

  // Pick a code shape for a phase
  task automatic pick_code(input int shape, output int n, output int k);
    if (shape >= 0) begin
      n = SHAPE_N[shape];
      k = SHAPE_K[shape];
    end else if (shape == -2) begin
      int s;
      s = rand_range(0, SHAPES - 1);
      n = SHAPE_N[s];
      k = SHAPE_K[s];
    end else begin
      int par;
      par = rand_range(2, PAR_MAX);
      n   = rand_range(2 * par, N_MAX);
      k   = n - par;
    end
  endtask

  function automatic pattern_e pick_pattern(int code);
    if (code >= 0) return pattern_e'(code);
    case ($urandom_range(
        9
    ))
      0: return PAT_CLEAN;
      1, 2: return PAT_ERRORS;
      3, 4: return PAT_MIXED;
      5: return PAT_LIMIT;
      6: return PAT_FULL_ERASE;
      7: return PAT_OVER_ERASE;
      8: return PAT_BEYOND;
      default: return PAT_RANDOM;
    endcase
  endfunction

  // Symbol at a row and lane, zero in fill lanes
  function automatic int row_symbol(const ref word_t w, int row, int lane, output int erased);
    int p;
    p = 4 * int'(w.geom.rows) - 1 - (4 * row + lane);
    erased = 0;
    if (p >= w.n) return 0;
    erased = w.erased[p];
    return w.hard[p];
  endfunction

  task automatic idle_inputs();
    in_valid  = 1'b0;
    in_sop    = 1'b0;
    in_eop    = 1'b0;
    in_hard   = '0;
    in_erased = '0;
    in_geom   = '0;
    in_job    = '0;
  endtask

  // Send one word row by row, after the start rule lets it in
  task automatic send_word(input word_t w, input int gap_pct, input bit no_stall);
    int rows;
    bit waited;
    rows       = int'(w.geom.rows);
    start_geom = w.geom;
    waited     = 1'b0;
    #1;
    while (!start_ready) begin
      waited = 1'b1;
      @(negedge clk);
      #1;
    end
    if (have_last && no_stall && waited) begin
      stalls++;
    end
    if (have_last) begin
      // Words sent without gaps must be exactly as close as the stage plan allows
      if (!waited && (gap_pct == 0) && (cycle + rows - 1 - last_eop < longint'(expected_spacing(
              int'(last_geom.n), int'(last_geom.k), w.n, w.k
          )))) begin
        $display("ERROR word %0d eop closer than the stage plan allows", w.id);
        errors++;
      end
      if (waited && (gap_pct == 0) && (cycle + rows - 1 - last_eop != longint'(expected_spacing(
              int'(last_geom.n), int'(last_geom.k), w.n, w.k
          )))) begin
        $display("ERROR word %0d eop spacing %0d, stage plan allows %0d", w.id,
                 cycle + rows - 1 - last_eop, expected_spacing(int'(last_geom.n),
                                                               int'(last_geom.k), w.n, w.k));
        errors++;
      end
    end
    pending.push_back(w);
    for (int r = 0; r < rows; r++) begin
      if (r > 0) begin
        while ($urandom_range(
            99
        ) < gap_pct) begin
          idle_inputs();
          @(negedge clk);
        end
      end
      in_valid = 1'b1;
      in_sop   = (r == 0);
      in_eop   = (r == rows - 1);
      in_geom  = w.geom;
      in_job   = w.job;
      for (int l = 0; l < LANES; l++) begin
        int e;
        in_hard[l]   = sym_t'(row_symbol(w, r, l, e));
        in_erased[l] = e[0];
      end
      if (r == rows - 1) begin
        foreach (pending[i]) begin
          if (pending[i].id == w.id) pending[i].eop_cycle = cycle;
        end
        last_eop  = cycle;
        last_geom = w.geom;
        have_last = 1'b1;
      end
      @(negedge clk);
    end
    idle_inputs();
  endtask

  // Check error-pattern rows against the model's correction
  always @(negedge clk) begin
    if (rst_n && ep_valid) begin
      if (pending.size() == 0) begin
        $display("ERROR ep row with no word pending");
        errors++;
      end else begin
        int idx;
        idx = -1;
        foreach (pending[i]) begin
          if ((idx < 0) && (pending[i].pairs_seen < (int'(pending[i].geom.rows) + 1) / 2)) idx = i;
        end
        if (idx < 0) begin
          $display("ERROR ep row beyond every pending word");
          errors++;
        end else begin
          if (ep_job != pending[idx].job) begin
            $display("ERROR word %0d ep job %0h expected %0h", pending[idx].id, ep_job,
                     pending[idx].job);
            errors++;
          end
          if (int'(ep_row) != 2 * pending[idx].pairs_seen) begin
            $display("ERROR word %0d ep row %0d expected %0d", pending[idx].id, ep_row,
                     2 * pending[idx].pairs_seen);
            errors++;
          end
          for (int l = 0; l < NL; l++) begin
            int p;
            int want;
            bit known;
            p     = 4 * int'(pending[idx].geom.rows) - 1 - (4 * int'(ep_row) + l);
            known = 1'b1;
            if ((p < 0) || (p >= pending[idx].n)) want = 0;
            else if (pending[idx].status == MODEL_CORRECTED)
              want = pending[idx].fixed[p] ^ pending[idx].hard[p];
            else if (pending[idx].status == MODEL_CLEAN) want = 0;
            else known = 1'b0;
            if (known && (int'(ep_sym[l]) != want)) begin
              $display("ERROR word %0d (%0d,%0d) row %0d lane %0d pos %0d value %0h expected %0h",
                       pending[idx].id, pending[idx].n, pending[idx].k, ep_row, l, p, ep_sym[l],
                       want);
              errors++;
            end
          end
          pending[idx].pairs_seen++;
        end
      end
    end
  end

  // Margin of a decoded word from its corrections outside the erasures
  function automatic int expected_margin(const ref word_t w, input bit ok, output bit unchecked);
    int outside;
    outside = 0;
    for (int p = 0; p < w.n; p++) begin
      if ((w.erased[p] == 0) && (w.fixed[p] != w.hard[p])) outside++;
    end
    unchecked = ok && (w.rho == w.n - w.k) && (outside == 0);
    return ok ? (w.n - w.k - w.rho - 2 * outside) : 0;
  endfunction

  // Check the verdict, its counts and its latency
  always @(negedge clk) begin
    if (rst_n && verdict_valid) begin
      if (pending.size() == 0) begin
        $display("ERROR verdict with no word pending");
        errors++;
      end else begin
        word_t w;
        bit    want_ok;
        bit    want_unchecked;
        int    want_margin;
        int    latency;
        w           = pending.pop_front();
        want_ok     = (w.status == MODEL_CLEAN) || (w.status == MODEL_CORRECTED);
        want_margin = expected_margin(w, want_ok, want_unchecked);
        latency     = int'(cycle - w.eop_cycle);
        if (verdict_job != w.job) begin
          $display("ERROR word %0d verdict job %0h expected %0h", w.id, verdict_job, w.job);
          errors++;
        end
        if (verdict_ok != want_ok) begin
          $display("ERROR word %0d (%0d,%0d) pattern %s verdict ok %0d, model status %0d", w.id,
                   w.n, w.k, w.pattern.name(), verdict_ok, w.status);
          errors++;
        end
        if (verdict_erasures != (w.status == MODEL_TOO_MANY_ERASURES)) begin
          $display("ERROR word %0d erasure flag %0d, model status %0d", w.id, verdict_erasures,
                   w.status);
          errors++;
        end
        if (int'(verdict_rho) != w.rho) begin
          $display("ERROR word %0d rho %0d expected %0d", w.id, verdict_rho, w.rho);
          errors++;
        end
        if (want_ok && (int'(verdict_err_count) != w.err_count)) begin
          $display("ERROR word %0d err_count %0d expected %0d", w.id, verdict_err_count,
                   w.err_count);
          errors++;
        end
        if ((int'(verdict_margin) != want_margin) || (verdict_unchecked != want_unchecked)) begin
          $display("ERROR word %0d (%0d,%0d) pattern %s margin %0d unchecked %0d, expected %0d %0d",
                   w.id, w.n, w.k, w.pattern.name(), verdict_margin, verdict_unchecked,
                   want_margin, want_unchecked);
          errors++;
        end
        if (want_ok) stat_class[(want_margin/2>3)?3 : want_margin/2]++;
        if (want_unchecked) stat_unchecked++;
        if (latency != expected_latency(w.n, w.k)) begin
          $display("ERROR word %0d (%0d,%0d) latency %0d expected %0d", w.id, w.n, w.k, latency,
                   expected_latency(w.n, w.k));
          errors++;
        end
        if (w.pairs_seen != (int'(w.geom.rows) + 1) / 2) begin
          $display("ERROR word %0d saw %0d row pairs before its verdict", w.id, w.pairs_seen);
          errors++;
        end
        if (want_ok) stat_ok++;
        else stat_fail++;
        if (w.status == MODEL_TOO_MANY_ERASURES) stat_over++;
        if (w.status == MODEL_CORRECTED) stat_corrected++;
        if (w.pattern == PAT_HOLE) stat_hole++;
      end
    end
  end

  // Count words that only the errata bound rejects
  always @(negedge clk) begin
    if (rst_n && dut.u_chien.acc_done_q && dut.u_chien.pattern_ok && !dut.u_chien.fill_root_q
        && !dut.u_chien.too_many
        && (int'(dut.u_chien.roots_q) == int'(dut.u_chien.acc_degree_q))
        && !dut.u_chien.verdict_ok) begin
      stat_bound++;
    end
  end

  // Ready must stay low in reset and for the first cycle after it
  always @(negedge clk) begin
    if (($time > 0) && !rst_n && start_ready) begin
      $display("ERROR start_ready high in reset");
      errors++;
    end
  end

  task automatic wait_drain();
    int guard;
    guard = 0;
    while ((pending.size() != 0) && (guard < 2000)) begin
      @(negedge clk);
      guard++;
    end
    if (pending.size() != 0) begin
      $display("ERROR %0d words never got a verdict", pending.size());
      errors++;
      pending.delete();
    end
  endtask

  // Reset in mid-traffic: drop what is in flight and check that ready returns
  task automatic reset_now();
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    pending.delete();
    have_last = 1'b0;
    rst_n     = 1'b1;
    #1;
    if (start_ready) begin
      $display("ERROR start_ready high in the first cycle after reset");
      errors++;
    end
  endtask

  task automatic run_phase(input phase_t ph);
    int sent;
    int reset_at;
    int unsigned ok_before;
    int unsigned fail_before;
    int unsigned stalls_before;
    ok_before     = stat_ok;
    fail_before   = stat_fail;
    stalls_before = stalls;
    have_last     = 1'b0;
    reset_at      = ph.reset_mid ? rand_range(ph.words / 4, ph.words / 2) : -1;
    $display("phase %s: %0d words", ph.name, ph.words);
    for (sent = 0; sent < ph.words; sent++) begin
      word_t w;
      int    n;
      int    k;
      pick_code(ph.shape, n, k);
      make_word(n, k, pick_pattern(ph.pattern), w);
      if (sent == reset_at) begin
        reset_now();
        $display("  reset after %0d words, traffic resumes", sent);
      end
      if ((ph.idle_pct > 0) && ($urandom_range(99) < ph.idle_pct)) begin
        have_last = 1'b0;
        repeat (rand_range(1, 150)) @(negedge clk);
      end
      send_word(w, ph.gap_pct, ph.no_stall);
    end
    wait_drain();
    if (ph.no_stall && (stalls != stalls_before)) begin
      $display("ERROR phase %s stalled the input %0d times", ph.name, stalls - stalls_before);
      errors++;
    end
    $display("phase %s done: %0d ok, %0d failed, %0d errors so far", ph.name, stat_ok - ok_before,
             stat_fail - fail_before, errors);
  endtask

  initial begin
    int     seed;
    int     scale;
    phase_t phases[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    void'($urandom(seed));
    $display("tb_brc_hdd_core: seed %0d", seed);

    cycle          = 0;
    errors         = 0;
    next_id        = 0;
    stalls         = 0;
    stat_bound     = 0;
    stat_unchecked = 0;
    stat_class     = '{default: 0};
    have_last      = 1'b0;
    start_geom     = '0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #1;
    if (start_ready) begin
      $display("ERROR start_ready high in the first cycle after reset");
      errors++;
    end

    phases.push_back('{"458_b2b", 150 * scale, 0, -1, 0, 0, 1'b1, 1'b0});
    phases.push_back('{"458_hole", 150 * scale, 0, int'(PAT_HOLE), 0, 0, 1'b1, 1'b0});
    phases.push_back('{"458_limit", 60 * scale, 0, int'(PAT_LIMIT), 0, 0, 1'b1, 1'b0});
    phases.push_back('{"458_beyond", 60 * scale, 0, int'(PAT_BEYOND), 0, 0, 1'b1, 1'b0});
    phases.push_back('{"200_b2b", 100 * scale, 1, -1, 0, 0, 1'b1, 1'b0});
    phases.push_back('{"512_b2b", 100 * scale, 2, -1, 0, 0, 1'b1, 1'b0});
    phases.push_back('{"64_b2b", 100 * scale, 11, -1, 0, 0, 1'b1, 1'b0});
    phases.push_back('{"192_b2b", 100 * scale, 12, -1, 0, 0, 1'b1, 1'b0});
    phases.push_back('{"12_b2b", 60 * scale, 13, -1, 0, 0, 1'b0, 1'b0});
    phases.push_back('{"96_b2b", 100 * scale, 3, -1, 0, 0, 1'b0, 1'b0});
    phases.push_back('{"60_b2b", 100 * scale, 4, -1, 0, 0, 1'b0, 1'b0});
    phases.push_back('{"named_mix", 200 * scale, -2, -1, 0, 0, 1'b0, 1'b0});
    phases.push_back('{"named_gaps", 150 * scale, -2, -1, 20, 10, 1'b0, 1'b1});
    phases.push_back('{"any_code", 300 * scale, -1, -1, 5, 5, 1'b0, 1'b1});

    foreach (phases[i]) run_phase(phases[i]);

    $display("summary: %0d ok (%0d corrected), %0d failed (%0d erasure overflow), %0d hole cases",
             stat_ok, stat_corrected, stat_fail, stat_over, stat_hole);
    $display("summary: %0d words rejected by the errata bound alone", stat_bound);
    $display("summary: margin classes %0d %0d %0d %0d, %0d unchecked words", stat_class[0],
             stat_class[1], stat_class[2], stat_class[3], stat_unchecked);
    if ((stat_unchecked == 0) || (stat_class[0] == 0) || (stat_class[1] == 0)
        || (stat_class[2] == 0) || (stat_class[3] == 0)) begin
      $display("ERROR a margin class or the unchecked case was never decoded");
      errors++;
    end
    if (stat_bound == 0) begin
      $display("ERROR the errata bound never decided a verdict");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_brc_hdd_core seed %0d", seed);
    end else begin
      $display("FAIL tb_brc_hdd_core seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_hdd_core
