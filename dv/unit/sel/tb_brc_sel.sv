// Selector unit testbench

module tb_brc_sel
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_model_pkg::*;
#(
    parameter int SOFT_ENGINES = 1
);

  // Record entries, and a re-encoder and a corrector read port for each engine
  localparam int ENTRIES = soft_entries(SOFT_ENGINES);
  localparam int RD_PORTS = 2 * SOFT_ENGINES;
  localparam int RESET_CYCLES = 3;
  localparam int DRAIN_CYCLES = 400;
  // Cycles from a word's last pass-2 row to its record done, queued behind other records or not
  localparam int RECORD_LATENCY = 15;
  localparam int SEL_BANKS = 4;

  // Word kinds
  localparam int KIND_RANDOM = 0;
  localparam int KIND_TIES = 1;
  localparam int KIND_EQUAL = 2;
  localparam int KIND_ERASURES = 3;
  localparam int KIND_CHANNEL = 4;
  localparam int KINDS = 5;

  // Clock and cycle count, advanced at the falling edge where the testbench drives and samples
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  // DUT
  logic                        verdict_valid;
  brc_verdict_t                verdict;
  logic                        p2_valid;
  brc_p2_beat_t                p2;
  logic                        admit_valid;
  brc_admit_t                  admit;
  logic                        rec_done_valid;
  brc_job_tag_t                rec_done_job;
  logic         [RD_PORTS-1:0] rd_valid;
  brc_rec_rd_t  [RD_PORTS-1:0] rd;
  brc_rec_row_t [RD_PORTS-1:0] rd_data;
  logic                        abort_valid;
  brc_job_tag_t                abort_job;

  brc_sel #(
      .REC_ENTRIES(ENTRIES),
      .RD_PORTS   (RD_PORTS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .p2_valid_i      (p2_valid),
      .p2_i            (p2),
      .admit_valid_i   (admit_valid),
      .admit_i         (admit),
      .rec_done_valid_o(rec_done_valid),
      .rec_done_job_o  (rec_done_job),
      .rec_rd_valid_i  (rd_valid),
      .rec_rd_i        (rd),
      .rec_rd_data_o   (rd_data),
      .abort_valid_i   (abort_valid),
      .abort_job_i     (abort_job)
  );

  // Record and progress properties at full size, following one candidate at a time
  logic                        track = 1'b1;
  logic         [RD_PORTS-1:0] check_rows;
  logic                        following;
  brc_job_tag_t                following_job;

  brc_sel_check #(
      .ROWS_LIMIT (ROWS_MAX),
      .RECORD_ROWS(PAR_MAX),
      .LATENCY    (RECORD_LATENCY),
      .RD_PORTS   (RD_PORTS)
  ) u_check (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .track_i         (track),
      .release_i       (verdict_valid && !verdict.ok && (verdict.reason == REASON_NONE)),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .p2_valid_i      (p2_valid),
      .p2_i            (p2),
      .admit_valid_i   (admit_valid),
      .admit_i         (admit),
      .abort_valid_i   (abort_valid),
      .abort_job_i     (abort_job),
      .rec_done_valid_i(rec_done_valid),
      .rec_done_job_i  (rec_done_job),
      .rec_rd_valid_i  (rd_valid),
      .rec_rd_i        (rd),
      .rec_rd_data_i   (rd_data),
      .following_o     (following),
      .following_job_o (following_job),
      .checks_o        (check_rows)
  );

  // One word with its plan and expected record
  class sel_word;
    int           index;
    int           n;
    int           k;
    int           parity;
    int           rows;
    int           kind;
    int           thresh;
    int           rho;
    int           eta_job;
    bit           cand;
    bit           admitted;
    bit           flushed;
    bit           cancelled;
    bit           done;
    bit           starved;
    bit           held;
    int           rec;
    int           verdict_cycle;
    int           admit_cycle;
    int           abort_cycle;
    int           sop_cycle;
    int           eop_cycle;
    int           ranks_seen;
    int           rows_checked;
    brc_job_tag_t job;
    int           hard          [512];
    int           rel           [512];
    int           weak_bit      [512];
    int           erased        [512];
    int           exp_pos       [ 48];
    int           exp_rank      [ 48];
    int           exp_syn       [ 48];
    brc_p2_beat_t beats         [  $];
    int           row_cycle     [  $];
  endclass

  // Settings
  int      seed;
  int      words;
  int      cand_pct;
  int      admit_pct;
  int      abort_pct;
  int      idle_pct;
  int      gap_pct;
  int      read_pct;
  int      reset_at;
  int      kind_fixed;
  bit      tight;
  int      starve_every;
  bit      queue_trace;
  int      code_count;
  int      code_n       [      $];
  int      code_k       [      $];

  // Plan
  sel_word plan         [      $];
  int      verdict_at   [int];
  int      admit_at     [int];
  int      abort_at     [int];
  int      row_word_at  [int];
  int      row_index_at [int];
  int      word_of_tag  [int];
  int      last_cycle;

  // Record store shadow: the word whose record an entry holds, -1 when unknown
  int      entry_word   [ENTRIES];
  bit      entry_writing[ENTRIES];
  int      entry_sweeps [ENTRIES];

  // Reads in flight and queued sweeps
  typedef struct {
    int entry;
    int row;
    int word;
    bit sweep;
  } read_t;
  read_t sweep_q              [RD_PORTS] [$];
  read_t issued               [RD_PORTS];
  bit    issued_valid         [RD_PORTS];

  // Counters
  int    errors = 0;
  int    all_ports_reads = 0;
  int    all_ports_apart = 0;
  bit    every_entry;
  bit    entry_used           [ ENTRIES];
  int    recs_done = 0;
  int    rows_read = 0;
  int    sweeps_done = 0;
  int    cancelled = 0;
  int    dropped = 0;
  int    not_selected = 0;
  int    no_entry = 0;
  int    last_done_index = -1;
  int    max_waiting = 0;
  int    max_queued = 0;
  int    queued_last = 0;
  int    starved = 0;
  int    starved_selected = 0;
  int    arrays_refused = 0;
  int    starve_windows       [       $] [4];
  int    followed = 0;
  int    followed_rows = 0;
  int    oldest_open = 0;
  int    lat_max = -1;
  int    lat_min = 1 << 30;
  int    lat_max_code         [string];
  int    lat_limit_code       [string];
  bit    in_reset = 1'b1;

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish;
    end
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // LLR of bit value with a given magnitude
  function automatic int llr_of(input int bit_value, input int mag);
    if (bit_value != 0) return (mag == 15 && $urandom_range(3, 0) == 0) ? -16 : -mag;
    return mag;
  endfunction

  // Build the LLRs of one word
  function automatic void make_llr(input sel_word w, output int llr[5120]);
    int msg[512];
    int cw[512];
    int level;
    for (int i = 0; i < 5120; i++) llr[i] = 0;
    for (int i = 0; i < 512; i++) msg[i] = (i < w.k) ? $urandom_range(1023, 0) : 0;
    void'(brc_model_encode(w.n, w.k, msg, cw));
    case (w.kind)
      KIND_CHANNEL: begin
        void'(brc_model_channel($urandom, MODEL_CHANNEL_AWGN, $urandom_range(500, 250), 0, w.n, w.k,
                                cw, llr));
      end
      KIND_TIES: begin
        // Few reliability levels, so most symbols tie with many others
        for (int i = 0; i < w.n; i++) begin
          level = 2 + 3 * $urandom_range(2, 0);
          for (int b = 0; b < SYM_W; b++) begin
            llr[SYM_W*i+b] = llr_of($urandom_range(1, 0), ($urandom_range(3, 0) == 0) ? level : 15);
          end
        end
      end
      KIND_EQUAL: begin
        // One level for every bit, so only the position orders the symbols
        level = $urandom_range(14, 0);
        for (int i = 0; i < w.n; i++) begin
          for (int b = 0; b < SYM_W; b++) begin
            llr[SYM_W*i+b] = llr_of($urandom_range(1, 0), level);
          end
        end
      end
      KIND_ERASURES: begin
        // Erase n - k - 1 or more symbols, a few beyond n - k
        int want;
        int pos;
        int used [512];
        want = $urandom_range(w.parity + 4, w.parity - 1);
        if (want > w.n) want = w.n;
        for (int i = 0; i < w.n; i++) begin
          used[i] = 0;
          for (int b = 0; b < SYM_W; b++) begin
            llr[SYM_W*i+b] = llr_of((cw[i] >> b) & 1, $urandom_range(15, w.thresh));
          end
        end
        for (int e = 0; e < want; e++) begin
          do pos = $urandom_range(w.n - 1, 0); while (used[pos] != 0);
          used[pos] = 1;
          for (int b = 0; b < SYM_W; b++) begin
            if ($urandom_range(2, 0) == 0 || b < 2) begin
              llr[SYM_W*pos+b] = llr_of($urandom_range(1, 0), $urandom_range(w.thresh - 1, 0));
            end
          end
        end
      end
      default: begin
        // Strong bits with scattered weak ones
        for (int i = 0; i < w.n; i++) begin
          for (int b = 0; b < SYM_W; b++) begin
            int mag;
            mag = ($urandom_range(9, 0) == 0) ? $urandom_range(15, 0) : $urandom_range(15, 8);
            llr[SYM_W*i+b] = llr_of((cw[i] >> b) & 1, mag);
          end
        end
      end
    endcase
  endfunction

  // Build a word of code (n, k) with its expected record and pass-2 rows
  function automatic sel_word make_word(input int n, input int k);
    sel_word w;
    int      llr [5120];
    int      pos [  48];
    int      rank[  48];
    int      syn [  48];
    int      eta;
    int      ret;
    w = new();
    w.index = plan.size();
    w.n = n;
    w.k = k;
    w.parity = n - k;
    w.rows = (n + LANES - 1) / LANES;
    w.kind = (kind_fixed >= 0) ? kind_fixed : $urandom_range(KINDS - 1, 0);
    w.thresh = (w.kind == KIND_EQUAL) ? 0 : $urandom_range(3, 1);
    w.job.id = JOB_W'(w.index % SLOTS_MAX);
    w.job.gen = GEN_W'(w.index / SLOTS_MAX);
    w.cand = $urandom_range(99, 0) < cand_pct;
    w.admitted = w.cand && ($urandom_range(99, 0) < admit_pct);
    w.rec = -1;
    w.abort_cycle = -1;
    make_llr(w, llr);

    // Reference metrics, unreliable set and syndromes
    brc_model_metrics(n, w.thresh, llr, w.hard, w.rel, w.weak_bit, w.erased);
    w.rho = 0;
    for (int i = 0; i < n; i++) w.rho += w.erased[i];
    eta = (w.parity < ETA_MAX) ? w.parity : ETA_MAX;
    ret = brc_model_unreliable_set(n, k, eta, w.thresh, llr, pos, rank);
    if (ret != w.parity) fail($sformatf("model refused code (%0d,%0d)", n, k));
    w.eta_job = brc_model_eta_job(n, k, eta, w.rho);
    void'(brc_model_syndromes(n, k, w.hard, syn));
    for (int i = 0; i < 48; i++) begin
      w.exp_pos[i]  = pos[i];
      w.exp_rank[i] = rank[i];
      w.exp_syn[i]  = syn[i];
    end

    // Rows as the hard decoder sends them, fill lanes first
    for (int r = 0; r < w.rows; r++) begin
      brc_p2_beat_t pb;
      pb = '0;
      pb.job = w.job;
      pb.row = ROW_W'(r);
      pb.sop = (r == 0);
      pb.eop = (r == w.rows - 1);
      for (int l = 0; l < LANES; l++) begin
        int p;
        p = 4 * (w.rows - 1 - r) + 3 - l;
        for (int b = 0; b < SYM_W; b++) pb.llr[l][b] = LLR_STRONG_ZERO;
        pb.metric[l].reliability = 4'd15;
        if (p < n) begin
          for (int b = 0; b < SYM_W; b++) pb.llr[l][b] = llr_t'(llr[SYM_W*p+b]);
          pb.metric[l].hard = sym_t'(w.hard[p]);
          pb.metric[l].reliability = LLR_MAG_W'(w.rel[p]);
          pb.metric[l].weak_bit = BIT_IDX_W'(w.weak_bit[p]);
          pb.metric[l].erased = w.erased[p] != 0;
        end
      end
      w.beats.push_back(pb);
    end
    return w;
  endfunction

  // Place a word's verdict, rows, admission and abort in time
  int prev_eop = 8;
  int prev_sop = -100;
  int prev_rows = 0;
  int prev_parity = 0;
  int prev_verdict = 0;
  int prev_admit = 0;
  int prev_cand_eop = -100;
  int prev_cand_parity = 0;

  // Earliest first pass-2 row after the word before, from the hard decoder's stage timing:
  // the Berlekamp-Massey stage, the Chien stage of max(C, 4) cycles and the input rows
  function automatic int earliest_sop(input int rows, input int parity);
    int chien;
    int prev_chien;
    int t;
    chien = (rows + 1) / 2;
    prev_chien = (prev_rows + 1) / 2;
    t = prev_sop + max2(prev_chien, 4) + chien - prev_chien;
    t = max2(t, prev_sop + parity + chien - prev_chien);
    t = max2(t, prev_sop + rows + parity + chien - prev_parity - prev_chien);
    return max2(t, prev_eop + 1);
  endfunction

  function automatic void schedule_word(input sel_word w);
    int sop;
    int t;
    int lead;
    int spacing;
    sop = earliest_sop(w.rows, w.parity);
    if ($urandom_range(99, 0) < gap_pct) sop += $urandom_range(20, 1);

    // Rows, with idle cycles inside the word
    forever begin
      w.row_cycle.delete();
      t = sop;
      for (int r = 0; r < w.rows; r++) begin
        if (r > 0 && $urandom_range(99, 0) < idle_pct) t += $urandom_range(3, 1);
        w.row_cycle.push_back(t);
        t++;
      end
      w.eop_cycle = w.row_cycle[w.rows-1];

      // Unless overloading, a candidate also waits for the writer to take the previous record
      spacing = max2((prev_cand_parity + SEL_BANKS - 1) / SEL_BANKS, 4);
      if (!w.cand || tight || w.eop_cycle >= prev_cand_eop + spacing) break;
      sop += prev_cand_eop + spacing - w.eop_cycle;
    end
    w.sop_cycle = sop;
    prev_eop = w.eop_cycle;
    prev_sop = sop;
    prev_rows = w.rows;
    prev_parity = w.parity;

    // Verdict one to three cycles ahead of the first row, in word order
    lead = $urandom_range(3, 1);
    w.verdict_cycle = sop - lead;
    if (w.verdict_cycle <= prev_verdict) w.verdict_cycle = prev_verdict + 1;
    prev_verdict = w.verdict_cycle;
    verdict_at[w.verdict_cycle] = w.index;

    for (int r = 0; r < w.rows; r++) begin
      row_word_at[w.row_cycle[r]]  = w.index;
      row_index_at[w.row_cycle[r]] = r;
    end

    // Decision 2 to 8 cycles after the verdict, in candidate order
    if (w.cand) begin
      w.admit_cycle = w.verdict_cycle + $urandom_range(8, 2);
      if (w.admit_cycle <= prev_admit) w.admit_cycle = prev_admit + 1;
      prev_admit = w.admit_cycle;
      admit_at[w.admit_cycle] = w.index;
      prev_cand_eop = w.eop_cycle;
      prev_cand_parity = w.parity;
      if (w.admitted && $urandom_range(99, 0) < abort_pct) begin
        w.abort_cycle = w.eop_cycle + $urandom_range(w.parity + 8, 0);
        while (abort_at.exists(w.abort_cycle)) w.abort_cycle++;
        abort_at[w.abort_cycle] = w.index;
      end
    end
    last_cycle = max2(last_cycle, w.eop_cycle);
  endfunction

  // Expected record row of a word
  function automatic brc_rec_row_t expect_row(input sel_word w, input int row);
    brc_rec_row_t e;
    int p;
    p = w.exp_pos[row];
    e.unrel.pos = pos_t'(p);
    e.unrel.hard = sym_t'(w.hard[p]);
    e.unrel.second = sym_t'(w.hard[p] ^ (1 << w.weak_bit[p]));
    e.unrel.erased = w.erased[p] != 0;
    e.syndrome = sym_t'(w.exp_syn[row]);
    return e;
  endfunction

  // Check a returned record row, and its rank on the in-order sweep
  function automatic void check_read(input int port, input read_t r, input brc_rec_row_t got);
    sel_word w;
    brc_rec_row_t exp;
    w   = plan[r.word];
    exp = expect_row(w, r.row);
    rows_read++;
    if (got !== exp) begin
      fail($sformatf(
           "word %0d (%0d,%0d) entry %0d row %0d port %0d: got pos %0d hard %0h second %0h erased %0d syn %0h, expected pos %0d hard %0h second %0h erased %0d syn %0h",
           w.index,
           w.n,
           w.k,
           r.entry,
           r.row,
           port,
           got.unrel.pos,
           got.unrel.hard,
           got.unrel.second,
           got.unrel.erased,
           got.syndrome,
           exp.unrel.pos,
           exp.unrel.hard,
           exp.unrel.second,
           exp.unrel.erased,
           exp.syndrome
           ));
    end
    if (r.sweep && port == 0) begin
      if (!got.unrel.erased) begin
        int want;
        want = w.exp_rank[r.row];
        if ((want >= 0 && want != w.ranks_seen) || (want < 0 && w.ranks_seen < w.eta_job)) begin
          fail($sformatf(
               "word %0d row %0d: rank %0d, model rank %0d (eta_job %0d)",
               w.index,
               r.row,
               w.ranks_seen,
               want,
               w.eta_job
               ));
        end
        w.ranks_seen++;
      end else if (w.exp_rank[r.row] >= 0) begin
        fail($sformatf(
             "word %0d row %0d: erased row has model rank %0d", w.index, r.row, w.exp_rank[r.row]));
      end
    end
    if (r.sweep) begin
      w.rows_checked++;
      if (w.rows_checked == RD_PORTS * w.parity) sweeps_done++;
    end
  endfunction

  // Free record entry for an admitted job
  function automatic int pick_entry();
    int best;
    int free;
    best = -1;
    free = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!entry_writing[e] && entry_sweeps[e] == 0) begin
        free++;
        if ($urandom_range(free - 1, 0) == 0) best = e;
      end
    end
    return best;
  endfunction

  // Forget every job and record on reset
  function automatic void flush_all();
    foreach (plan[i]) begin
      if (plan[i].verdict_cycle < cycle + RESET_CYCLES && !plan[i].done) begin
        plan[i].flushed = 1'b1;
        if (plan[i].cand) dropped++;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      entry_word[e] = -1;
      entry_writing[e] = 1'b0;
      entry_sweeps[e] = 0;
    end
    for (int p = 0; p < RD_PORTS; p++) begin
      sweep_q[p].delete();
      issued_valid[p] = 1'b0;
    end
  endfunction

  // Sample outputs, then drive the next cycle
  task automatic step();
    int idx;
    sel_word w;

    // Reads issued last cycle
    for (int p = 0; p < RD_PORTS; p++) begin
      if (issued_valid[p] && !in_reset) begin
        check_read(p, issued[p], rd_data[p]);
        if (issued[p].sweep) entry_sweeps[issued[p].entry]--;
      end
      issued_valid[p] = 1'b0;
    end

    // Records and rows that the property checker saw
    if (!in_reset) begin
      if (rec_done_valid && following && (rec_done_job == following_job)) followed++;
      followed_rows += $countones(check_rows);
    end

    // Record done
    if (rec_done_valid && !in_reset) begin
      if (!word_of_tag.exists(int'(rec_done_job))) begin
        fail($sformatf("rec_done for unknown job %0h", rec_done_job));
      end else begin
        w = plan[word_of_tag[int'(rec_done_job)]];
        if (!w.cand || !w.admitted || w.cancelled || w.done || w.flushed) begin
          fail($sformatf(
               "unexpected rec_done for word %0d (cand %0d admitted %0d cancelled %0d done %0d)",
               w.index,
               w.cand,
               w.admitted,
               w.cancelled,
               w.done
               ));
        end else if (w.starved) begin
          starved_selected++;
          fail($sformatf(
               "word %0d was selected although the array was held at its first row", w.index));
        end else begin
          int lat;
          string code;
          w.done = 1'b1;
          recs_done++;
          if (w.index <= last_done_index)
            fail($sformatf("rec_done of word %0d out of order", w.index));
          last_done_index = w.index;
          lat = cycle - w.eop_cycle;
          code = $sformatf("(%0d,%0d)", w.n, w.k);
          if (!w.held) begin
            lat_max = max2(lat_max, lat);
            if (lat < lat_min) lat_min = lat;
            if (!lat_max_code.exists(code) || lat > lat_max_code[code]) lat_max_code[code] = lat;
            lat_limit_code[code] = RECORD_LATENCY;
          end
          if (lat > RECORD_LATENCY && !w.held) begin
            fail($sformatf(
                 "word %0d %s: record done %0d cycles after its last row, limit %0d",
                 w.index,
                 code,
                 lat,
                 RECORD_LATENCY
                 ));
          end
          entry_word[w.rec] = w.index;
          entry_writing[w.rec] = 1'b0;
          for (int p = 0; p < RD_PORTS; p++) begin
            for (int r = 0; r < w.parity; r++) begin
              sweep_q[p].push_back('{entry: w.rec, row: r, word: w.index, sweep: 1'b1});
              entry_sweeps[w.rec]++;
            end
          end
        end
      end
    end

    // Records still unwritten after their word's last row
    begin
      int waiting;
      waiting = 0;
      while (oldest_open < plan.size() && (plan[oldest_open].done || plan[oldest_open].cancelled
             || plan[oldest_open].flushed || !plan[oldest_open].admitted)
             && plan[oldest_open].eop_cycle < cycle) begin
        oldest_open++;
      end
      for (int i = oldest_open; i < plan.size() && plan[i].eop_cycle < cycle; i++) begin
        if (plan[i].admitted && !plan[i].done && !plan[i].cancelled && !plan[i].flushed) waiting++;
      end
      max_waiting = max2(max_waiting, waiting);
    end

    // Records queued for the writer
    if (!in_reset) begin
      int queued;
      queued = int'(dut.u_hold.count_q);
      max_queued = max2(max_queued, queued);
      if (queue_trace && queued != queued_last) $display("queue_trace: Q %0d %0d", cycle, queued);
      queued_last = queued;
      if (dut.s0_valid_q && dut.s0_sop_q && !dut.accept) arrays_refused++;
    end

    cycle++;

    // Hold the record writer from the testbench, so that a word meets a finished array that has
    // not moved on. The simulator switches every assertion off, not a_array_free alone, so they
    // are off for the one cycle in which that word's first row reaches the array.
    // The property checker follows no job near the held array, as its record bound fails there.
    track = 1'b1;
    foreach (starve_windows[i]) begin
      if (cycle >= starve_windows[i][0] && cycle < starve_windows[i][3]) track = 1'b0;
      if (cycle == starve_windows[i][1]) force dut.hold_ready = 1'b0;
      if (cycle == starve_windows[i][2] - 1) $assertoff;
      if (cycle == starve_windows[i][2]) begin
        $asserton;
        release dut.hold_ready;
      end
    end

    // Reset in mid-traffic
    if (reset_at > 0 && cycle == reset_at) begin
      $display("[%0d] reset", cycle);
      flush_all();
      rst_n = 1'b0;
      in_reset = 1'b1;
    end else if (reset_at > 0 && cycle == reset_at + RESET_CYCLES) begin
      rst_n = 1'b1;
      in_reset = 1'b0;
    end

    verdict_valid = 1'b0;
    verdict = '0;
    p2_valid = 1'b0;
    p2 = '0;
    admit_valid = 1'b0;
    admit = '0;
    abort_valid = 1'b0;
    abort_job = '0;
    rd_valid = '0;
    rd = '0;
    if (in_reset) return;

    // Verdict
    if (verdict_at.exists(cycle)) begin
      w = plan[verdict_at[cycle]];
      verdict_valid = 1'b1;
      verdict.job = w.job;
      verdict.ok = !w.cand && $urandom_range(1, 0);
      verdict.reason = (w.cand || verdict.ok) ? REASON_NONE : brc_reason_e'($urandom_range(3, 1));
      verdict.erasures = ERASCNT_W'(w.rho);
      word_of_tag[int'(w.job)] = w.index;
      if (queue_trace && w.cand) begin
        $display("queue_trace: W %0d %0d %0d %0d", cycle, w.sop_cycle, w.rows, w.parity);
      end
    end

    // Pass-2 row
    if (row_word_at.exists(cycle)) begin
      w = plan[row_word_at[cycle]];
      p2_valid = 1'b1;
      p2 = w.beats[row_index_at[cycle]];
    end

    // Admission decision
    if (admit_at.exists(cycle) && !plan[admit_at[cycle]].flushed) begin
      w = plan[admit_at[cycle]];
      admit_valid = 1'b1;
      // The scheduler admits no job without a free record entry
      if (w.admitted) begin
        w.rec = pick_entry();
        if (w.rec < 0) begin
          w.admitted = 1'b0;
          no_entry++;
        end else begin
          entry_writing[w.rec] = 1'b1;
          entry_word[w.rec] = -1;
          entry_used[w.rec] = 1'b1;
        end
      end
      admit.admitted = w.admitted;
      if (queue_trace) $display("queue_trace: A %0d %0d", cycle, w.admitted);
      admit.info.job = w.job;
      admit.info.n = N_W'(w.n);
      admit.info.parity = PAR_W'(w.parity);
      admit.info.rho = PAR_W'((w.rho > w.parity) ? w.parity : w.rho);
      admit.info.eta_job = ETA_W'(w.eta_job);
      admit.info.points = PTS_W'((w.rho > w.parity) ? 0 : w.parity - w.rho);
      admit.info.rec = rec_idx_t'((w.rec < 0) ? $urandom_range(ENTRIES - 1, 0) : w.rec);
    end

    // Abort, which drops the record unless it is already done
    if (abort_at.exists(cycle) && !plan[abort_at[cycle]].flushed) begin
      w = plan[abort_at[cycle]];
      abort_valid = 1'b1;
      abort_job = w.job;
      if (w.admitted && !w.done) begin
        w.cancelled = 1'b1;
        cancelled++;
        entry_writing[w.rec] = 1'b0;
        entry_word[w.rec] = -1;
      end
    end

    // Reads: queued sweeps first, then random rows of finished records
    for (int p = 0; p < RD_PORTS; p++) begin
      read_t r;
      bit    go;
      go = 1'b0;
      if (sweep_q[p].size() > 0) begin
        r  = sweep_q[p].pop_front();
        go = 1'b1;
      end else if ($urandom_range(99, 0) < read_pct) begin
        int e;
        e = $urandom_range(ENTRIES - 1, 0);
        if (entry_word[e] >= 0 && !entry_writing[e]) begin
          r = '{
              entry: e,
              row: $urandom_range(plan[entry_word[e]].parity - 1, 0),
              word: entry_word[e],
              sweep: 1'b0
          };
          go = 1'b1;
        end
      end
      if (go) begin
        rd_valid[p] = 1'b1;
        rd[p].entry = rec_idx_t'(r.entry);
        rd[p].row = REC_ROW_W'(r.row);
        issued[p] = r;
        issued_valid[p] = 1'b1;
      end
    end

    // Count cycles in which every port reads, and those in which they read different entries
    if (rd_valid == '1) begin
      bit apart;
      all_ports_reads++;
      apart = 1'b1;
      for (int p = 0; p < RD_PORTS; p++) begin
        for (int q = p + 1; q < RD_PORTS; q++) begin
          if (rd[p].entry == rd[q].entry) apart = 1'b0;
        end
      end
      if (apart) all_ports_apart++;
    end
  endtask

  // Parse a list of codes "n:k,n:k"
  function automatic void parse_codes(input string text);
    int n;
    int k;
    int start;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if ($sscanf(text.substr(start, i - 1), "%d:%d", n, k) == 2) begin
          code_n.push_back(n);
          code_k.push_back(k);
        end
        start = i + 1;
      end
    end
  endfunction

  initial begin
    string codes;
    int pick;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 40;
    if (!$value$plusargs("cand_pct=%d", cand_pct)) cand_pct = 100;
    if (!$value$plusargs("admit_pct=%d", admit_pct)) admit_pct = 100;
    if (!$value$plusargs("abort_pct=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("idle_pct=%d", idle_pct)) idle_pct = 0;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("read_pct=%d", read_pct)) read_pct = 30;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("kind=%d", kind_fixed)) kind_fixed = -1;
    tight = $test$plusargs("tight");
    queue_trace = $test$plusargs("queue_trace");
    every_entry = $test$plusargs("every_entry");
    if (!$value$plusargs("starve_every=%d", starve_every)) starve_every = 0;
    if (!$value$plusargs("codes=%s", codes)) codes = "458:410";
    parse_codes(codes);
    void'($urandom(seed));
    $display(
        "tb_brc_sel: seed %0d, %0d words, codes %s, kind %0d, candidates %0d%%, admitted %0d%%, aborts %0d%%, idle %0d%%, gaps %0d%%",
        seed, words, codes, kind_fixed, cand_pct, admit_pct, abort_pct, idle_pct, gap_pct);
    $display("tb_brc_sel: %0d record entries, %0d read ports", ENTRIES, RD_PORTS);

    // Plan every word
    for (int i = 0; i < words; i++) begin
      sel_word w;
      pick = (code_n.size() > 1) ? $urandom_range(code_n.size() - 1, 0) : 0;
      w = make_word(code_n[pick], code_k[pick]);
      plan.push_back(w);
      schedule_word(w);
    end
    $display("tb_brc_sel: %0d words planned over %0d cycles", words, last_cycle);

    // Pick the words that find the array held, each behind an admitted candidate
    for (int i = 1; starve_every > 0 && i < plan.size(); i++) begin
      sel_word held;
      sel_word w;
      w = plan[i];
      held = plan[i-1];
      if (i % starve_every != starve_every - 1) continue;
      if (!w.cand || !w.admitted || !held.cand || !held.admitted) continue;
      if (held.abort_cycle > 0 || w.abort_cycle > 0) continue;
      w.starved = 1'b1;
      held.held = 1'b1;
      starve_windows.push_back('{held.verdict_cycle - 40, held.eop_cycle + 1, w.sop_cycle + 2,
                               w.eop_cycle + 80});

      // The scheduler expires the job that has no record
      w.abort_cycle = w.eop_cycle + 60;
      while (abort_at.exists(w.abort_cycle)) w.abort_cycle++;
      abort_at[w.abort_cycle] = w.index;
      starved++;
    end
    if (starve_every > 0) begin
      if (starved == 0) fail("no word was placed behind a held array");
      $display("tb_brc_sel: %0d words meet a held array", starved);
    end

    // End the reset just before a verdict, so that the first cycle out of reset carries one
    if (reset_at > 0) begin
      foreach (plan[i]) begin
        if (plan[i].verdict_cycle >= reset_at + RESET_CYCLES) begin
          reset_at = plan[i].verdict_cycle - RESET_CYCLES;
          break;
        end
      end
      $display("tb_brc_sel: reset from cycle %0d to %0d", reset_at, reset_at + RESET_CYCLES);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      entry_word[e] = -1;
      entry_writing[e] = 1'b0;
      entry_sweeps[e] = 0;
    end

    verdict_valid = 1'b0;
    verdict = '0;
    p2_valid = 1'b0;
    p2 = '0;
    admit_valid = 1'b0;
    admit = '0;
    abort_valid = 1'b0;
    abort_job = '0;
    rd_valid = '0;
    rd = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    while (cycle < last_cycle + DRAIN_CYCLES) begin
      @(negedge clk);
      step();
      if (cycle % 5000 == 0) begin
        $display("[%0d] %0d records done, %0d rows read, %0d sweeps, %0d errors", cycle, recs_done,
                 rows_read, sweeps_done, errors);
      end
    end

    // Every kept job has its record, read back on both ports
    foreach (plan[i]) begin
      sel_word w;
      w = plan[i];
      if (w.cand && w.admitted && !w.cancelled && !w.flushed) begin
        if (!w.done) begin
          not_selected++;
          fail($sformatf("word %0d (%0d,%0d): no rec_done", w.index, w.n, w.k));
        end else if (w.rows_checked != RD_PORTS * w.parity) begin
          fail($sformatf(
               "word %0d: %0d of %0d record rows read back",
               w.index,
               w.rows_checked,
               RD_PORTS * w.parity
               ));
        end
      end
    end

    foreach (lat_max_code[code]) begin
      $display("tb_brc_sel: %s last pass-2 row to rec_done at most %0d cycles (limit %0d)", code,
               lat_max_code[code], lat_limit_code[code]);
    end
    $display(
        "tb_brc_sel: %0d records, %0d aborted, %0d dropped by reset, %0d rows read, latency %0d to %0d cycles",
        recs_done, cancelled, dropped, rows_read, lat_min, lat_max);
    $display("tb_brc_sel: at most %0d records queued for the writer", max_queued);
    if (starve_every > 0) begin
      $display("tb_brc_sel: %0d words met a held array, %0d of them selected", starved,
               starved_selected);
    end
    if (arrays_refused != starved) begin
      fail($sformatf("%0d words found the array busy, %0d planned", arrays_refused, starved));
    end
    if (tight) begin
      $display("tb_brc_sel: %0d admitted candidates not selected under overload", not_selected);
      $display("tb_brc_sel: at most %0d admitted records unwritten after their last pass-2 row",
               max_waiting);
    end
    $display("tb_brc_sel: property checker followed %0d records and checked %0d rows read",
             followed, followed_rows);
    $display("tb_brc_sel: every port read in %0d cycles, %0d of them on %0d different entries",
             all_ports_reads, all_ports_apart, RD_PORTS);
    if (every_entry) begin
      int used;
      used = 0;
      foreach (entry_used[e]) used += int'(entry_used[e]);
      $display("tb_brc_sel: %0d of %0d entries held a record", used, ENTRIES);
      if (used != ENTRIES) fail("some record entries were never used");
      if (all_ports_apart == 0) fail("the ports never read different entries in one cycle");
    end
    if (no_entry > 0) begin
      $display("tb_brc_sel: %0d candidates refused for want of a free record entry", no_entry);
    end
    if (errors == 0 && recs_done > 0) begin
      $display("PASS: %0d records checked", recs_done);
    end else begin
      $display("FAIL: %0d errors, %0d records", errors, recs_done);
    end
    $finish;
  end

endmodule : tb_brc_sel
