// Hard decoder unit testbench

module tb_brc_hdd
  import brc_pkg::*;
  import brc_model_pkg::*;
#(
    parameter bit KEEP_LLR = 1'b1
);

  localparam int RING_ROWS = 512;
  localparam int WORDS_PENDING = 8;
  localparam int CYCLES_PER_WORD = 1000;

  // Hard-path stage timing. The BM loads BM_LOAD cycles after a word's eop row and holds the word
  // for n - k cycles. The Chien stage loads as the BM finishes, evaluates one row pair a cycle from
  // the next cycle on, and holds the word for at least CHIEN_MIN_SLOT cycles. Error values follow
  // an evaluation by EP_DELAY cycles and the verdict follows the last of them by VERDICT_DELAY.
  // Pass 2 reads its first row PASS2_LEAD cycles before the verdict.
  localparam int BM_LOAD = 1;
  localparam int CHIEN_EVAL = 1;
  localparam int CHIEN_MIN_SLOT = 4;
  localparam int EP_DELAY = 3;
  localparam int VERDICT_DELAY = 2;
  localparam int PASS2_LEAD = 2;

  // Geometries used by the mixed runs
  localparam int MIX_CODES = 9;
  localparam int MIX_N[MIX_CODES] = '{458, 200, 512, 255, 101, 16, 10, 4, 64};
  localparam int MIX_K[MIX_CODES] = '{410, 152, 464, 223, 75, 8, 6, 2, 48};

  // Directed reliability cases at (458, 410): erasures, errors and word flags. Each runs once with
  // the reset table and once with a random one.
  localparam int REL_CASES = 16;
  localparam int REL_ERA[REL_CASES] = '{0, 0, 1, 0, 1, 0, 1, 2, 0, 6, 48, 47, 0, 49, 3, 3};
  localparam int REL_ERR[REL_CASES] = '{0, 24, 23, 23, 22, 22, 21, 21, 21, 3, 0, 0, 25, 0, 4, 4};
  localparam int REL_FLAGS[REL_CASES] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 2};

  // How a word's symbols are rated
  typedef enum int {
    RATE_DECODED,
    RATE_UNCHECKED,
    RATE_CAPPED
  } rate_e;

  // Planned errors of a word, or a random draw
  typedef struct {
    bit            directed;
    int            erasures;
    int            errors;
    brc_word_err_t flags;
    bit            own_table;
  } word_plan_t;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  brc_geom_t      start_geom;
  logic           start_ready;
  logic           beat_valid;
  brc_beat_t      beat;
  brc_word_desc_t desc;
  brc_word_err_t  err;
  logic           verdict_valid;
  brc_verdict_t   verdict;
  logic           adapt_valid;
  brc_adapt_evt_t adapt_evt;
  logic           store_wr_valid;
  brc_store_wr_t  store_wr;
  logic           p2_valid;
  brc_p2_beat_t   p2;

  brc_hdd #(
      .KEEP_LLR(KEEP_LLR)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .start_geom_i    (start_geom),
      .start_ready_o   (start_ready),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .desc_i          (desc),
      .err_i           (err),
      .verdict_valid_o (verdict_valid),
      .verdict_o       (verdict),
      .adapt_valid_o   (adapt_valid),
      .adapt_evt_o     (adapt_evt),
      .store_wr_valid_o(store_wr_valid),
      .store_wr_o      (store_wr),
      .p2_valid_o      (p2_valid),
      .p2_o            (p2)
  );

  // One word with its expected results
  class hdd_word;
    int             index;
    int             n;
    int             k;
    int             rows;
    int             parity;
    int             lat;
    int             ep_first;
    int             kind;
    int             eop_cycle;
    int             verdict_cycle;
    int             next_store;
    int             next_p2;
    int             idle;
    brc_geom_t      geom;
    brc_word_desc_t desc;
    brc_word_err_t  err;
    brc_verdict_t   exp_verdict;
    brc_adapt_evt_t exp_evt;
    bit             own_table;
    rate_e          rate;
    int             rate_class;
    int             changed;
    int             unchanged;
    int             capped_above;
    int             capped_below;
    brc_beat_t      beats         [$];
    brc_store_row_t exp_rows      [$];
    brc_p2_beat_t   exp_p2        [$];
  endclass

  // Settings
  int      seed;
  int      words;
  int      gap_pct;
  int      idle_pct;
  int      reset_at;
  bit      mixed;
  bit      alternate;
  bit      b2b;
  bit      rel_cases;
  int      fixed_n;
  int      fixed_k;

  // Single-code runs
  int      run_codes;
  int      run_n               [       $];
  int      run_k               [       $];

  // Low in reset and in the first cycle after it
  bit      out_of_reset = 1'b0;

  // Word queues
  hdd_word drive_q             [       $];
  hdd_word verdict_q           [       $];
  hdd_word store_q             [       $];
  hdd_word p2_q                [       $];
  hdd_word sent                [       $];
  hdd_word cur;
  int      cur_row;

  // Counters
  int      errors = 0;
  int      words_made = 0;
  int      words_done = 0;
  int      stalls = 0;
  int      code_changes = 0;
  int      ready_checks = 0;
  int      verdicts_ok = 0;
  int      verdicts_failed = 0;
  int      events_failed = 0;
  int      events_flagged = 0;
  int      events_by_profile   [PROFILES];
  int      rows_written = 0;
  int      in_reset = 0;
  int      lat_seen            [int];

  // Reliability cases seen in checked words, by own table or reset table
  int      class_seen          [       2] [4];
  int      unchecked_seen      [       2];
  int      near_full_seen      [       2];
  int      capped_seen         [       2];
  int      changed_seen = 0;
  int      unchanged_seen = 0;
  int      above_cap_seen = 0;
  int      below_cap_seen = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  // Row pairs the Chien stage evaluates, and the cycles it holds a word
  function automatic int chien_pairs(input int rows);
    return (rows + 1) / 2;
  endfunction

  function automatic int chien_slot(input int rows);
    return (chien_pairs(rows) < CHIEN_MIN_SLOT) ? CHIEN_MIN_SLOT : chien_pairs(rows);
  endfunction

  // Cycles from the eop row to the first error-pattern pair and to the verdict
  function automatic int ep_first_latency(input int parity);
    return BM_LOAD + parity + CHIEN_EVAL + EP_DELAY;
  endfunction

  function automatic int verdict_latency(input int parity, input int rows);
    return ep_first_latency(parity) + chien_pairs(rows) - 1 + VERDICT_DELAY;
  endfunction

  // Smallest eop-to-eop distance the BM and the Chien stage allow after word prev
  function automatic int core_spacing(input hdd_word prev, input hdd_word next);
    int bm_gap;
    int chien_gap;
    bm_gap    = prev.parity;
    chien_gap = prev.parity + chien_slot(prev.rows) - next.parity;
    return (bm_gap > chien_gap) ? bm_gap : chien_gap;
  endfunction

  // Random reliability table; every fix entry differs from its keep entry
  function automatic brc_rel_table_t random_table();
    brc_rel_table_t rates;
    for (int c = 0; c < REL_CLASSES; c++) begin
      rates.keep[c] = rel_t'($urandom_range(15, 0));
      rates.fix[c]  = rates.keep[c] ^ rel_t'($urandom_range(15, 1));
    end
    rates.soft_keep = rel_t'($urandom_range(15, 0));
    rates.soft_fix  = rel_t'($urandom_range(15, 0));
    rates.unc_cap   = rel_t'($urandom_range(15, 0));
    return rates;
  endfunction

  // Build a word of code (n, k) with random or planned errors and erasures
  function automatic hdd_word make_word(input int n, input int k, input bit allow_flags,
                                        input word_plan_t plan);
    hdd_word      w;
    brc_profile_t prof;
    int           msg       [ 512];
    int           cw        [ 512];
    int           llr       [5120];
    int           hard      [ 512];
    int           rel       [ 512];
    int           weak_bit  [ 512];
    int           erased    [ 512];
    int           erased_eff[ 512];
    int           force_bit [ 512];
    int           used      [ 512];
    int           word_out  [ 512];
    int           err_count;
    int           rho;
    int           ret;
    int           thresh;
    int           n_err;
    int           n_era;
    int           pick;
    int           pos;
    int           outside;
    int           margin;
    bit           ok;

    w = new();
    w.index = words_made++;
    w.n = n;
    w.k = k;
    w.parity = n - k;
    prof = PROFILE_RESET0;
    prof.n = N_W'(n);
    prof.k = N_W'(k);
    thresh = mixed ? $urandom_range(4, 1) : 2;
    prof.erase_thresh = LLR_MAG_W'(thresh);
    w.own_table = plan.own_table;
    if (plan.own_table) prof.rel = random_table();
    w.geom = geom_of(prof);
    w.rows = (n + LANES - 1) / LANES;
    w.lat = verdict_latency(w.parity, w.rows);
    w.ep_first = ep_first_latency(w.parity);
    w.desc = '0;
    w.desc.job.id = JOB_W'(w.index % 64);
    w.desc.job.gen = GEN_W'(w.index / 64);
    w.desc.stream = STREAM_W'($urandom);
    w.desc.tag = TAG_W'($urandom);
    w.desc.profile_id = PROF_W'($urandom_range(PROFILES - 1, 0));
    w.desc.profile = prof;
    w.desc.geom = w.geom;
    w.err = '0;
    if (allow_flags) begin
      pick = $urandom_range(99, 0);
      w.err.length_err = pick < 4;
      w.err.profile_err = (pick >= 4) && (pick < 8);
      if (pick == 8) begin
        w.err.length_err  = 1'b1;
        w.err.profile_err = 1'b1;
      end
    end
    if (plan.directed) w.err = plan.flags;
    w.idle = ($urandom_range(99, 0) < idle_pct) ? $urandom_range(40, 1) : 0;

    // Encode a random message
    for (int i = 0; i < 512; i++) msg[i] = (i < k) ? $urandom_range(1023, 0) : 0;
    void'(brc_model_encode(n, k, msg, cw));

    // Choose the error class
    pick = $urandom_range(99, 0);
    if (pick < 15) begin
      w.kind = 0;
      n_err  = 0;
      n_era  = 0;
    end else if (pick < 80) begin
      w.kind = 1;
      n_era  = $urandom_range(w.parity, 0);
      n_err  = $urandom_range((w.parity - n_era) / 2, 0);
    end else if (pick < 93) begin
      w.kind = 2;
      n_era  = $urandom_range(w.parity, 0);
      n_err  = (w.parity - n_era) / 2 + $urandom_range(3, 1);
    end else begin
      w.kind = 3;
      n_era  = w.parity + $urandom_range(4, 1);
      n_err  = 0;
    end
    if (plan.directed) begin
      w.kind = 4;
      n_era  = plan.erasures;
      n_err  = plan.errors;
    end
    if (n_err + n_era > n) begin
      n_err = 0;
      n_era = (n_era > n) ? n : n_era;
    end

    // Strong LLRs of the codeword, with some weak single bits
    for (int i = 0; i < n; i++) begin
      force_bit[i] = 0;
      for (int b = 0; b < SYM_W; b++) begin
        int mag;
        mag = $urandom_range(15, thresh);
        // A weak bit keeps its decision, so a zero LLR only stands for a zero bit
        if ($urandom_range(99, 0) < 2) begin
          if (((cw[i] >> b) & 1) == 0) mag = $urandom_range(thresh - 1, 0);
          else if (thresh > 1) mag = $urandom_range(thresh - 1, 1);
        end
        if (((cw[i] >> b) & 1) != 0) begin
          llr[SYM_W*i+b] = ($urandom_range(9, 0) == 0) ? -16 : -mag;
        end else begin
          llr[SYM_W*i+b] = mag;
        end
      end
      // Keep at most one weak bit so that only chosen symbols are erased
      begin
        int weak_bits;
        weak_bits = 0;
        for (int b = 0; b < SYM_W; b++) begin
          int v;
          v = llr[SYM_W*i+b];
          if ((v < 0 ? -v : v) < thresh) begin
            weak_bits++;
            if (weak_bits > 1) llr[SYM_W*i+b] = (v < 0) ? -15 : 15;
          end
        end
      end
    end

    // Inject errors on distinct positions, then erasures
    for (int i = 0; i < 512; i++) used[i] = 0;
    for (int e = 0; e < n_err + n_era; e++) begin
      do pos = $urandom_range(n - 1, 0); while (used[pos] != 0);
      used[pos] = 1;
      if (e < n_err) begin
        int pattern;
        pattern = $urandom_range(1023, 1);
        for (int b = 0; b < SYM_W; b++) begin
          int v;
          v = llr[SYM_W*pos+b];
          if (((pattern >> b) & 1) != 0) v = (v == -16) ? 15 : -v;
          if ((v < 0 ? -v : v) < thresh) v = (v < 0) ? -15 : 15;
          llr[SYM_W*pos+b] = v;
        end
      end else if (allow_flags && $urandom_range(3, 0) == 0) begin
        force_bit[pos] = 1;
      end else begin
        int first;
        first = $urandom_range(SYM_W - 2, 0);
        for (int b = first; b < first + 2; b++) begin
          int mag;
          mag = $urandom_range(thresh - 1, 0);
          llr[SYM_W*pos+b] = $urandom_range(1, 0) ? -mag : mag;
        end
      end
    end

    // A disabled profile erases every symbol
    if (w.err.profile_err) begin
      for (int i = 0; i < n; i++) force_bit[i] = 1;
    end

    // Received metrics and the reference decode
    brc_model_metrics(n, thresh, llr, hard, rel, weak_bit, erased);
    for (int i = 0; i < 512; i++) erased_eff[i] = (i < n) ? (erased[i] | force_bit[i]) : 0;
    ret = brc_model_hard_decode(n, k, hard, erased_eff, word_out, err_count, rho);
    if ($test$plusargs("verbose")) begin
      $display(
          "word %0d (%0d,%0d): %0d errors, %0d erasures, model result %0d, %0d corrected, rho %0d",
          w.index, n, k, n_err, n_era, ret, err_count, rho);
    end
    ok = ((ret == MODEL_CLEAN) || (ret == MODEL_CORRECTED)) && !w.err.length_err
        && !w.err.profile_err;

    w.exp_verdict.job = w.desc.job;
    w.exp_verdict.ok = ok;
    w.exp_verdict.err_count = ok ? ERRCNT_W'(err_count) : '0;
    w.exp_verdict.erasures = ERASCNT_W'(rho);

    // Adaptation event: a failure is a decoding failure or too many erasures, never a flagged word
    w.exp_evt.profile = w.desc.profile_id;
    w.exp_evt.thresh = LLR_MAG_W'(thresh);
    w.exp_evt.fail = (ret != MODEL_CLEAN) && (ret != MODEL_CORRECTED) && !w.err.length_err
        && !w.err.profile_err;

    // Margin from the corrections outside the erasures, and the rating rule of the word
    outside = 0;
    for (int i = 0; i < n; i++) begin
      if ((erased_eff[i] == 0) && (word_out[i] != hard[i])) outside++;
    end
    margin = ok ? (w.parity - rho - 2 * outside) : 0;
    w.exp_verdict.margin = MARGIN_W'(margin);
    w.rate_class = (margin / 2 > REL_CLASSES - 1) ? REL_CLASSES - 1 : margin / 2;
    if (!ok) w.rate = RATE_CAPPED;
    else if ((rho == w.parity) && (outside == 0)) w.rate = RATE_UNCHECKED;
    else w.rate = RATE_DECODED;
    if (w.err.profile_err) w.exp_verdict.reason = REASON_PROFILE;
    else if (w.err.length_err) w.exp_verdict.reason = REASON_LENGTH;
    else if (ret == MODEL_TOO_MANY_ERASURES) w.exp_verdict.reason = REASON_ERASURES;
    else w.exp_verdict.reason = REASON_NONE;

    // Rows as ingest sends them, with the expected store rows and fan-out beats
    for (int r = 0; r < w.rows; r++) begin
      brc_beat_t      bt;
      brc_store_row_t sr;
      brc_p2_beat_t   pb;
      bt = '0;
      sr = '0;
      pb = '0;
      bt.sop = (r == 0);
      bt.eop = (r == w.rows - 1);
      pb.job = w.desc.job;
      pb.row = ROW_W'(r);
      pb.sop = bt.sop;
      pb.eop = bt.eop;
      for (int l = 0; l < LANES; l++) begin
        int channel;
        bit changed;
        pos = 4 * w.rows - 1 - 4 * r - l;
        channel = (pos >= n) ? 15 : rel[pos];
        changed = (pos < n) && ok && (word_out[pos] != hard[pos]);
        bt.reliability[l] = rel_t'(channel);
        if (w.rate == RATE_DECODED) begin
          sr.rel[l] = changed ? prof.rel.fix[w.rate_class] : prof.rel.keep[w.rate_class];
          if (changed) w.changed++;
          else w.unchanged++;
        end else begin
          sr.rel[l] = rel_t'((channel < int'(prof.rel.unc_cap)) ? channel : prof.rel.unc_cap);
          if (channel > int'(prof.rel.unc_cap)) w.capped_above++;
          if (channel < int'(prof.rel.unc_cap)) w.capped_below++;
        end
        if (pos >= n) begin
          for (int b = 0; b < SYM_W; b++) bt.llr[l][b] = LLR_STRONG_ZERO;
          pb.metric[l].reliability = 4'd15;
        end else begin
          for (int b = 0; b < SYM_W; b++) bt.llr[l][b] = llr_t'(llr[SYM_W*pos+b]);
          bt.hard[l] = sym_t'(hard[pos]);
          bt.erased[l] = erased_eff[pos] != 0;
          bt.force_erase[l] = force_bit[pos] != 0;
          sr.sym[l] = sym_t'(ok ? word_out[pos] : hard[pos]);
          sr.erased[l] = !ok && (erased_eff[pos] != 0);
          pb.metric[l].hard = sym_t'(hard[pos]);
          pb.metric[l].reliability = LLR_MAG_W'(rel[pos]);
          pb.metric[l].weak_bit = BIT_IDX_W'(weak_bit[pos]);
          pb.metric[l].erased = erased_eff[pos] != 0;
        end
      end
      pb.llr = bt.llr;
      w.beats.push_back(bt);
      w.exp_rows.push_back(sr);
      w.exp_p2.push_back(pb);
    end
    return w;
  endfunction

  // Pick the code of the next word
  function automatic void add_word();
    int         n;
    int         k;
    int         pick;
    word_plan_t plan;
    plan = '{default: 0};
    if (rel_cases) begin
      pick = words_made % REL_CASES;
      plan.directed = 1'b1;
      plan.erasures = REL_ERA[pick];
      plan.errors = REL_ERR[pick];
      plan.flags.length_err = REL_FLAGS[pick] == 1;
      plan.flags.profile_err = REL_FLAGS[pick] == 2;
      plan.own_table = words_made >= REL_CASES;
    end else if (mixed) begin
      plan.own_table = $urandom_range(1, 0);
    end
    if (mixed) begin
      pick = $urandom_range(MIX_CODES - 1, 0);
      n = MIX_N[pick];
      k = MIX_K[pick];
    end else if (alternate) begin
      n = (words_made % 2 == 0) ? 512 : 16;
      k = (words_made % 2 == 0) ? 464 : 8;
    end else if (run_codes > 0) begin
      pick = words_made * run_codes / words;
      n = run_n[pick];
      k = run_k[pick];
    end else begin
      n = fixed_n;
      k = fixed_k;
    end
    drive_q.push_back(make_word(n, k, mixed, plan));
  endfunction

  // Expected start rule, worked out from the words already sent. Returns an empty string when
  // the word may start now, or the reason it must wait.
  function automatic string expect_ready(input hdd_word w);
    hdd_word last;
    int      now;
    int      used;
    int      pending;
    int      p2_first;
    int      eop_next;
    now = cycle;
    if (!out_of_reset) return "reset";
    used = rows_written;
    pending = 0;
    foreach (sent[i]) begin
      int start;
      int read;
      start = sent[i].eop_cycle + sent[i].lat - PASS2_LEAD;
      read  = now - start;
      read  = (read < 0) ? 0 : ((read > sent[i].rows) ? sent[i].rows : read);
      used -= read;
      if (start >= now) pending++;
    end
    eop_next = now + w.rows - 1;
    if (sent.size() > 0) begin
      last = sent[$];
      if (eop_next - last.eop_cycle < core_spacing(last, w)) return "core stages";
    end
    if (used + w.rows > RING_ROWS) return $sformatf("ring, %0d rows in use", used);
    if (pending >= WORDS_PENDING) return "pass-2 queue";
    p2_first = eop_next + w.lat - PASS2_LEAD;
    if (sent.size() > 0) begin
      last = sent[$];
      if (p2_first < last.eop_cycle + last.lat - PASS2_LEAD + last.rows) return "pass 2";
    end
    if (sent.size() > 1) begin
      last = sent[$-1];
      if (eop_next + w.ep_first < last.eop_cycle + last.lat + last.rows - 1) begin
        return "error-pattern bank";
      end
    end
    return "";
  endfunction

  // Drop the history that no longer bears on the start rule
  function automatic void trim_sent();
    while (sent.size() > 2 && (sent[0].eop_cycle + sent[0].lat - PASS2_LEAD + sent[0].rows < cycle))
    begin
      rows_written -= sent[0].rows;
      void'(sent.pop_front());
    end
  endfunction

  // Track the first cycle after reset, in which no word may start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  // Drive rows on the falling edge
  initial begin
    int    gap;
    string wait_reason;
    start_geom = '0;
    beat_valid = 1'b0;
    beat = '0;
    desc = '0;
    err = '0;
    cur = null;
    gap = 0;
    forever begin
      @(negedge clk);
      beat_valid = 1'b0;
      if (in_reset > 0) begin
        in_reset--;
        if (in_reset > 0) continue;
        rst_n = 1'b1;
        $display("[%0d] reset released, next row offered at once", cycle);
      end
      if ((reset_at > 0) && (cycle >= reset_at)) begin
        $display("[%0d] reset in mid-traffic, dropping %0d words in flight", cycle,
                 verdict_q.size() + (cur != null));
        reset_at = 0;
        rst_n = 1'b0;
        in_reset = 3;
        cur = null;
        verdict_q.delete();
        store_q.delete();
        p2_q.delete();
        sent.delete();
        rows_written = 0;
        continue;
      end
      while (drive_q.size() < 2 && words_made < words) add_word();
      if (cur == null) begin
        if (drive_q.size() == 0) continue;
        start_geom = drive_q[0].geom;
        if (drive_q[0].idle > 0) begin
          drive_q[0].idle--;
          continue;
        end
        trim_sent();
        ready_checks++;
        wait_reason = expect_ready(drive_q[0]);
        if (start_ready !== (wait_reason == "")) begin
          fail($sformatf(
               "start_ready %0b, expected %0b (%s) for (%0d,%0d)",
               start_ready,
               wait_reason == "",
               wait_reason,
               drive_q[0].n,
               drive_q[0].k
               ));
        end
        if (!start_ready && (sent.size() > 0)) begin
          // Count only stalls behind a word of the same code
          if ((sent[$].n == drive_q[0].n) && (sent[$].k == drive_q[0].k)) begin
            if (b2b || $test$plusargs("show_stalls")) begin
              $display("[%0d] stall before word %0d (%0d,%0d): %s", cycle, drive_q[0].index,
                       drive_q[0].n, drive_q[0].k,
                       (wait_reason == "") ? "no wait expected" : wait_reason);
            end
            stalls++;
          end else begin
            code_changes++;
          end
        end
        if (!start_ready) continue;
        cur = drive_q.pop_front();
        cur_row = 0;
        if ($test$plusargs("trace")) begin
          $display("[%0d] word %0d (%0d,%0d) starts", cycle, cur.index, cur.n, cur.k);
        end
      end else if ((gap_pct > 0) && ($urandom_range(99, 0) < gap_pct)) begin
        continue;
      end

      // Present one row
      beat_valid = 1'b1;
      beat = cur.beats[cur_row];
      desc = beat.sop ? cur.desc : brc_word_desc_t'($urandom);
      err = beat.eop ? cur.err : brc_word_err_t'($urandom);
      rows_written++;
      if (beat.eop) begin
        cur.eop_cycle = cycle;
        sent.push_back(cur);
        verdict_q.push_back(cur);
        store_q.push_back(cur);
        if (KEEP_LLR) p2_q.push_back(cur);
        cur = null;
        if (drive_q.size() > 0) start_geom = drive_q[0].geom;
      end else begin
        cur_row++;
      end
    end
  end

  // Check the verdict and its adaptation event
  always @(posedge clk) begin
    if (rst_n && (adapt_valid !== verdict_valid)) begin
      fail($sformatf("adaptation event valid %b with verdict valid %b", adapt_valid, verdict_valid
           ));
    end
    if (rst_n && verdict_valid && (verdict_q.size() > 0)) begin
      hdd_word w;
      w = verdict_q[0];
      if (adapt_evt !== w.exp_evt) begin
        fail($sformatf(
             "word %0d (%0d,%0d) adaptation event %p, expected %p",
             w.index,
             w.n,
             w.k,
             adapt_evt,
             w.exp_evt
             ));
      end
      events_by_profile[w.exp_evt.profile]++;
      if (w.exp_evt.fail) events_failed++;
      else if (!w.exp_verdict.ok) events_flagged++;
    end
    if (rst_n && verdict_valid) begin
      if (verdict_q.size() == 0) begin
        fail("verdict with no word outstanding");
      end else begin
        hdd_word w;
        int      lat;
        w = verdict_q.pop_front();
        w.verdict_cycle = cycle;
        lat = cycle - w.eop_cycle;
        if (verdict !== w.exp_verdict) begin
          fail($sformatf(
               "word %0d (%0d,%0d) verdict %p, expected %p",
               w.index,
               w.n,
               w.k,
               verdict,
               w.exp_verdict
               ));
        end
        if (lat != w.lat) begin
          fail($sformatf("word %0d verdict %0d cycles after eop, expected %0d", w.index, lat, w.lat
               ));
        end
        if (w.exp_verdict.ok) verdicts_ok++;
        else verdicts_failed++;
      end
    end
  end

  // Count the reliability cases of a checked word
  function automatic void count_rates(input hdd_word w);
    int table_kind;
    table_kind = w.own_table ? 1 : 0;
    case (w.rate)
      RATE_DECODED: class_seen[table_kind][w.rate_class]++;
      RATE_UNCHECKED: unchecked_seen[table_kind]++;
      default: capped_seen[table_kind]++;
    endcase
    if ((w.rate == RATE_DECODED) && (w.exp_verdict.erasures == ERASCNT_W'(w.parity - 1))
        && (w.exp_verdict.margin == MARGIN_W'(1))) begin
      near_full_seen[table_kind]++;
    end
    changed_seen += w.changed;
    unchanged_seen += w.unchanged;
    above_cap_seen += w.capped_above;
    below_cap_seen += w.capped_below;
  endfunction

  // Check store writes and measure the latency to the last one
  always @(posedge clk) begin
    if (rst_n && store_wr_valid) begin
      if (store_q.size() == 0) begin
        fail("store write with no word outstanding");
      end else begin
        hdd_word       w;
        brc_store_wr_t exp;
        w = store_q[0];
        exp.slot = w.desc.job.id;
        exp.row = ROW_W'(w.next_store);
        exp.last = (w.next_store == w.rows - 1);
        exp.data = w.exp_rows[w.next_store];
        if ((w.next_store == 0) && (w.verdict_cycle == 0 || w.verdict_cycle >= cycle)) begin
          fail($sformatf("word %0d store write before its verdict", w.index));
        end
        if (store_wr !== exp) begin
          fail($sformatf(
               "word %0d (%0d,%0d) kind %0d store row %0d: got %p, expected %p",
               w.index,
               w.n,
               w.k,
               w.kind,
               w.next_store,
               store_wr,
               exp
               ));
        end
        w.next_store++;
        if (exp.last) begin
          int key;
          int lat;
          void'(store_q.pop_front());
          lat = cycle - w.eop_cycle;
          key = w.n * 1024 + w.k;
          if (lat != w.lat + w.rows) begin
            fail($sformatf(
                 "word %0d last store write %0d cycles after eop, expected %0d",
                 w.index,
                 lat,
                 w.lat + w.rows
                 ));
          end
          if (!lat_seen.exists(key)) begin
            lat_seen[key] = lat;
            $display("[%0d] (%0d,%0d) eop to verdict %0d cycles, eop to last store write %0d",
                     cycle, w.n, w.k, w.lat, lat);
          end else if (lat_seen[key] != lat) begin
            fail($sformatf("(%0d,%0d) latency %0d differs from %0d", w.n, w.k, lat, lat_seen[key]));
          end
          count_rates(w);
          words_done++;
          if (words_done % 50 == 0) begin
            $display("[%0d] %0d of %0d words checked", cycle, words_done, words);
          end
        end
      end
    end
  end

  // Check the fan-out beats
  always @(posedge clk) begin
    if (rst_n && p2_valid) begin
      if (!KEEP_LLR) begin
        fail("fan-out beat in a build without LLRs");
      end else if (p2_q.size() == 0) begin
        fail("fan-out beat with no word outstanding");
      end else begin
        hdd_word w;
        w = p2_q[0];
        if (p2 !== w.exp_p2[w.next_p2]) begin
          fail($sformatf(
               "word %0d fan-out row %0d: got %p, expected %p",
               w.index,
               w.next_p2,
               p2,
               w.exp_p2[w.next_p2]
               ));
        end
        w.next_p2++;
        if (w.next_p2 == w.rows) void'(p2_q.pop_front());
      end
    end
  end

  // Run and report
  initial begin
    int limit;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 40;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("n=%d", fixed_n)) fixed_n = 458;
    if (!$value$plusargs("k=%d", fixed_k)) fixed_k = 410;
    mixed = $test$plusargs("mixed");
    rel_cases = $test$plusargs("rel_cases");
    if (rel_cases) words = 2 * REL_CASES;
    alternate = $test$plusargs("alternate");
    b2b = !mixed && !alternate && (gap_pct == 0) && (idle_pct == 0);
    begin
      string codes;
      if ($value$plusargs("codes=%s", codes)) begin
        int pos;
        pos = 0;
        while (pos < codes.len()) begin
          int n;
          int k;
          int stop;
          stop = pos;
          while ((stop < codes.len()) && (codes[stop] != ",")) stop++;
          if ($sscanf(codes.substr(pos, stop - 1), "%d:%d", n, k) != 2) begin
            $display("FAIL: bad +codes entry %s", codes.substr(pos, stop - 1));
            $finish;
          end
          $display("run %0d: (%0d,%0d) back to back", run_n.size(), n, k);
          run_n.push_back(n);
          run_k.push_back(k);
          pos = stop + 1;
        end
      end
      run_codes = run_n.size();
    end
    void'($urandom(seed));
    $display(
        "tb_brc_hdd: seed %0d, %0d words, KEEP_LLR %0d, %s", seed, words, KEEP_LLR,
        mixed ? "mixed codes" : (alternate ? "long and short codes" : (run_codes > 0 ? $sformatf
        ("%0d single-code runs", run_codes) : $sformatf("(%0d,%0d)", fixed_n, fixed_k))));

    // Assert reset with an edge so that the asynchronous resets act before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    limit = words * CYCLES_PER_WORD + 10000;
    while ((words_done < words || words_made < words) && cycle < limit) begin
      @(posedge clk);
      if (reset_at == 0 && in_reset == 0 && words_made == words && drive_q.size() == 0
          && cur == null && store_q.size() == 0 && verdict_q.size() == 0) begin
        break;
      end
    end
    repeat (300) @(posedge clk);
    if (cycle >= limit) fail("watchdog: words still outstanding");
    if (store_q.size() != 0 || verdict_q.size() != 0 || p2_q.size() != 0) begin
      fail("words left without results");
    end
    if (b2b && stalls != 0) fail($sformatf("%0d stall cycles in back-to-back traffic", stalls));
    $display(
        "tb_brc_hdd: %0d words stored, %0d verdicts ok, %0d failed, %0d start checks, %0d stall cycles",
        words_done, verdicts_ok, verdicts_failed, ready_checks, stalls);
    if (code_changes != 0) begin
      $display("tb_brc_hdd: %0d wait cycles at a change of code", code_changes);
    end
    for (int t = 0; t < 2; t++) begin
      $display(
          "tb_brc_hdd: %s table: classes %0d %0d %0d %0d, %0d unchecked, %0d at n-k-1 erasures, %0d capped words",
          t ? "own" : "reset", class_seen[t][0], class_seen[t][1], class_seen[t][2],
          class_seen[t][3], unchecked_seen[t], near_full_seen[t], capped_seen[t]);
    end
    $display("tb_brc_hdd: %0d changed and %0d unchanged symbols, %0d above and %0d below the cap",
             changed_seen, unchanged_seen, above_cap_seen, below_cap_seen);
    $display(
        "tb_brc_hdd: adaptation events by profile %0d %0d %0d %0d, %0d failures, %0d failed with a flag",
        events_by_profile[0], events_by_profile[1], events_by_profile[2], events_by_profile[3],
        events_failed, events_flagged);
    if (mixed && ((events_failed == 0) || (events_flagged == 0))) begin
      fail("a failure and a flagged word were not both seen as adaptation events");
    end
    if (rel_cases) begin
      for (int t = 0; t < 2; t++) begin
        for (int c = 0; c < REL_CLASSES; c++) begin
          if (class_seen[t][c] == 0)
            fail($sformatf("class %0d never decoded, table kind %0d", c, t));
        end
        if (unchecked_seen[t] == 0) fail($sformatf("no unchecked word, table kind %0d", t));
        if (near_full_seen[t] == 0) fail($sformatf("no word at n-k-1 erasures, table kind %0d", t));
        if (capped_seen[t] == 0) fail($sformatf("no capped word, table kind %0d", t));
      end
      if ((changed_seen == 0) || (unchanged_seen == 0) || (above_cap_seen == 0)
          || (below_cap_seen == 0)) begin
        fail("a symbol case of the reliability rule was never checked");
      end
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule : tb_brc_hdd
