// Re-encoder testbench

module tb_brc_reenc;
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int T_REENC = 1000;
  localparam int ETA = 10;
  localparam int ENTRIES = 1 << REC_W;

  // Job as the testbench expects it
  typedef struct {
    int           id;
    int           n;
    int           k;
    int           par;
    int           rho;
    int           eta_job;
    int           count;
    int           entry;
    brc_job_tag_t tag;
    int           pos[48];
    int           y_hard[48];
    int           y_second[48];
    brc_rec_row_t rows[48];
    bit           aborted;
    int           got;
    longint       start_cycle;
  } job_t;

  logic          clk;
  logic          rst_n;
  logic          start_valid;
  logic          start_ready;
  brc_soft_job_t start;
  logic          rec_rd_valid;
  brc_rec_rd_t   rec_rd;
  brc_rec_row_t  rec_rd_data;
  logic          pt_wr_valid;
  brc_point_t    pt_wr;
  logic          done_valid;
  brc_job_tag_t  done_job;
  logic          abort_valid;
  brc_job_tag_t  abort_job;

  longint        cycle;
  int unsigned   errors;
  int            seed;
  int            exp_table     [   2046];
  int            log_table     [   1024];
  brc_rec_row_t  store         [ENTRIES] [48];
  job_t          current;
  bit            have_current;
  int            finished;
  int            aborted_jobs;
  int            worst_latency;
  int            worst_par;
  int            resets;
  int            rho_jobs;
  int            max_rho;
  int            empty_jobs;

  brc_reenc dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_valid_i (start_valid),
      .start_ready_o (start_ready),
      .start_i       (start),
      .rec_rd_valid_o(rec_rd_valid),
      .rec_rd_o      (rec_rd),
      .rec_rd_data_i (rec_rd_data),
      .pt_wr_valid_o (pt_wr_valid),
      .pt_wr_o       (pt_wr),
      .done_valid_o  (done_valid),
      .done_job_o    (done_job),
      .abort_valid_i (abort_valid),
      .abort_job_i   (abort_job)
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

  // Record store, one cycle from request to data; idle cycles return noise
  always @(posedge clk) begin
    if (rst_n && rec_rd_valid) begin
      if (int'(rec_rd.row) >= 48) begin
        $display("ERROR record row %0d out of range", rec_rd.row);
        errors++;
      end else begin
        rec_rd_data <= store[rec_rd.entry][rec_rd.row];
      end
    end else begin
      rec_rd_data <= brc_rec_row_t'({$urandom, $urandom});
    end
  end

  // Outputs stay quiet in reset, and no record read happens without a job
  // The check starts at the first rising edge, because a reset that is low from time zero only
  // acts there and the flops hold their random start values until then.
  bit clocked = 1'b0;

  always @(posedge clk) clocked <= 1'b1;

  always @(negedge clk) begin
    if (clocked && !rst_n
        && (pt_wr_valid !== 1'b0 || done_valid !== 1'b0 || rec_rd_valid !== 1'b0)) begin
      $display("ERROR output active in reset at cycle %0d", cycle);
      errors++;
    end
    if (rst_n && rec_rd_valid && !have_current) begin
      $display("ERROR record read with no job at cycle %0d", cycle);
      errors++;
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

  // Build a job from a channel word; forced erasures get two weak_bit bits. Returns 0 to retry.
  function automatic bit build_job(ref job_t job, input int n, input int k, input int thresh,
                                   input int snr, input int force_rho);
    int msg[512];
    int cw[512];
    int llr[5120];
    int hard[512];
    int rel[512];
    int weak_bit[512];
    int erased[512];
    int syn[48];
    int set_pos[48];
    int set_rank[48];
    int point_pos[48];
    int point_y[48];
    int flip_pos[48];
    int flip_y[48];
    int vprime;
    int j;
    int par = n - k;

    for (int i = 0; i < k; i++) begin
      msg[i] = $urandom_range(1023);
    end
    void'(brc_model_encode(n, k, msg, cw));
    void'(brc_model_channel(
        $urandom_range(1, 32'h7fff_ffff), MODEL_CHANNEL_AWGN, snr, 0, n, k, cw, llr
    ));
    for (int e = 0; e < force_rho; e++) begin
      int p = (e * n) / force_rho + $urandom_range(n / force_rho - 1);
      int b0 = $urandom_range(9);
      int b1 = (b0 + 1 + $urandom_range(8)) % 10;
      llr[10*p+b0] = (llr[10*p+b0] < 0) ? -$urandom_range(1, thresh - 1) :
          $urandom_range(1, thresh - 1);
      llr[10*p+b1] = (llr[10*p+b1] < 0) ? -$urandom_range(1, thresh - 1) :
          $urandom_range(1, thresh - 1);
    end

    brc_model_metrics(n, thresh, llr, hard, rel, weak_bit, erased);
    job.rho = 0;
    for (int i = 0; i < n; i++) begin
      job.rho += erased[i];
    end
    if (job.rho > par) begin
      return 1'b0;
    end

    job.n       = n;
    job.k       = k;
    job.par     = par;
    job.eta_job = brc_model_eta_job(n, k, ETA < par ? ETA : par, job.rho);
    if (brc_model_unreliable_set(
            n, k, ETA < par ? ETA : par, thresh, llr, set_pos, set_rank
        ) != par) begin
      $display("ERROR model refused the unreliable set of (%0d,%0d)", n, k);
      errors++;
      return 1'b0;
    end
    void'(brc_model_syndromes(n, k, hard, syn));
    for (int m = 0; m < par; m++) begin
      job.rows[m].unrel.pos    = pos_t'(set_pos[m]);
      job.rows[m].unrel.hard   = sym_t'(hard[set_pos[m]]);
      job.rows[m].unrel.second = sym_t'(hard[set_pos[m]] ^ (1 << weak_bit[set_pos[m]]));
      job.rows[m].unrel.erased = erased[set_pos[m]] != 0;
      job.rows[m].syndrome     = sym_t'(syn[m]);
    end

    // Hard points from the model, second points from the product formula for V'
    job.count =
        brc_model_reenc_points(n, k, ETA < par ? ETA : par, thresh, llr, 0, point_pos, point_y);
    if (job.count != par - job.rho) begin
      $display("ERROR model gave %0d points for n-k %0d rho %0d", job.count, par, job.rho);
      errors++;
      return 1'b0;
    end
    j = 0;
    for (int m = 0; m < par; m++) begin
      if (erased[set_pos[m]] != 0) begin
        continue;
      end
      if (point_pos[j] != set_pos[m] || (j < job.eta_job && set_rank[m] != j)) begin
        $display("ERROR model point %0d at %0d rank %0d, unreliable entry %0d at %0d", j,
                 point_pos[j], set_rank[m], m, set_pos[m]);
        errors++;
      end
      vprime = 1;
      for (int q = 0; q < par; q++) begin
        if (q != m) begin
          vprime = gmul(vprime, apow(set_pos[m]) ^ apow(set_pos[q]));
        end
      end
      job.pos[j] = set_pos[m];
      job.y_hard[j] = point_y[j];
      job.y_second[j] = point_y[j] ^
          gmul(1 << weak_bit[set_pos[m]], gmul(apow(set_pos[m]), vprime));
      j++;
    end

    // The vector that flips rank r alone agrees on the second points
    for (int r = 0; r < job.eta_job; r++) begin
      void'(brc_model_reenc_points(
          n, k, ETA < par ? ETA : par, thresh, llr, (2 << r) - 1, flip_pos, flip_y
      ));
      if (flip_y[r] != job.y_second[r]) begin
        $display("ERROR rank %0d second point %03h from the model, %03h from V'", r, flip_y[r],
                 job.y_second[r]);
        errors++;
      end
    end
    return 1'b1;
  endfunction

  // Points and completion
  always @(negedge clk) begin
    if (rst_n && pt_wr_valid) begin
      int idx;
      idx = int'(pt_wr.index);
      if (!have_current) begin
        $display("ERROR point with no job");
        errors++;
      end else if (idx != current.got || idx >= current.count) begin
        $display("ERROR job %0d point index %0d, expected %0d of %0d", current.id, idx,
                 current.got, current.count);
        errors++;
      end else begin
        if (int'(pt_wr.pos) != current.pos[idx] || int'(pt_wr.y_hard) != current.y_hard[idx] ||
            int'(pt_wr.y_second) != current.y_second[idx]) begin
          $display("ERROR job %0d (%0d,%0d) point %0d: pos %0d y %03h %03h, expected %0d %03h %03h",
                   current.id, current.n, current.k, idx, pt_wr.pos, pt_wr.y_hard, pt_wr.y_second,
                   current.pos[idx], current.y_hard[idx], current.y_second[idx]);
          errors++;
        end
        current.got++;
      end
    end
    if (rst_n && done_valid) begin
      int latency;
      latency = int'(cycle - current.start_cycle);
      if (!have_current || current.aborted) begin
        $display("ERROR done with no live job");
        errors++;
      end else begin
        if (done_job != current.tag) begin
          $display("ERROR job %0d done tag %h, expected %h", current.id, done_job, current.tag);
          errors++;
        end
        if (current.got != current.count) begin
          $display("ERROR job %0d done after %0d of %0d points", current.id, current.got,
                   current.count);
          errors++;
        end
        if (latency > T_REENC) begin
          $display("ERROR job %0d n-k %0d took %0d cycles", current.id, current.par, latency);
          errors++;
        end
        if (current.par > worst_par || (current.par == worst_par && latency > worst_latency)) begin
          worst_par     = current.par;
          worst_latency = latency;
        end
        have_current = 1'b0;
        finished++;
      end
    end
  end

  // Drive after the monitors have sampled
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  // Offer a job and wait for its transfer
  task automatic send_job(ref job_t job);
    start_valid   = 1'b1;
    start.job     = job.tag;
    start.rec     = rec_idx_t'(job.entry);
    start.n       = N_W'(job.n);
    start.parity  = PAR_W'(job.par);
    start.rho     = PAR_W'(job.rho);
    start.points  = PTS_W'(job.count);
    start.eta_job = ETA_W'(job.eta_job);
    while (!start_ready || !rst_n) begin
      step();
    end
    for (int m = 0; m < job.par; m++) begin
      store[job.entry][m] = job.rows[m];
    end
    job.start_cycle = cycle + 1;
    current         = job;
    have_current    = 1'b1;
    step();
    start_valid = 1'b0;
    start       = brc_soft_job_t'({$urandom, $urandom});
  endtask

  // Abort a running job some cycles after its start, after an abort for another tag
  task automatic abort_later(input int id, input int wait_cycles);
    repeat (wait_cycles / 2) step();
    abort_valid = 1'b1;
    abort_job   = brc_job_tag_t'(current.tag ^ 1);
    step();
    abort_valid = 1'b0;
    repeat (wait_cycles - wait_cycles / 2) step();
    if (have_current && current.id == id) begin
      abort_valid     = 1'b1;
      abort_job       = current.tag;
      current.aborted = 1'b1;
      have_current    = 1'b0;
      aborted_jobs++;
      step();
      abort_valid = 1'b0;
      if (!start_ready) begin
        $display("ERROR job %0d not free in the cycle after its abort", id);
        errors++;
      end
    end
  endtask

  // Reset in mid-traffic; the job in flight is lost like an aborted one
  task automatic reset_every(input int period);
    forever begin
      repeat (period) @(negedge clk);
      #2;
      rst_n = 1'b0;
      if (have_current) begin
        current.aborted = 1'b1;
        have_current    = 1'b0;
        aborted_jobs++;
      end
      resets++;
      // Release before the driver looks at ready, so a waiting job starts in the first cycle
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end
  endtask

  // Pick a code for a mode
  task automatic pick_code(input string mode, input int j, output int n, output int k,
                           output int thresh, output int force_rho);
    thresh    = 0;
    force_rho = 0;
    case (mode)
      "basic": begin
        n = 458;
        k = 410;
      end
      "rho": begin
        n         = 458;
        k         = 410;
        thresh    = 2;
        force_rho = (j % 5 == 4) ? 48 : $urandom_range(1, 30);
      end
      "n512": begin
        n         = 512;
        k         = 464;
        thresh    = (j % 2 == 0) ? 0 : 3;
        force_rho = (j % 2 == 0) ? 0 : $urandom_range(1, 12);
      end
      "small": begin
        n         = $urandom_range(8, 60);
        k         = n - ((j % 2 == 0) ? 2 : 4);
        thresh    = (j % 3 == 2) ? 3 : 0;
        force_rho = (j % 3 == 2) ? $urandom_range(1, 3) : 0;
      end
      default: begin
        k         = $urandom_range(2, 48);
        n         = $urandom_range(2 * k > 8 ? 2 * k : 8, 512);
        k         = n - k;
        thresh    = (j % 2 == 0) ? 0 : 3;
        force_rho = (j % 2 == 0) ? 0 : $urandom_range(1, (n - k) / 2 + 1);
      end
    endcase
  endtask

  initial begin
    int    jobs;
    int    n;
    int    k;
    int    thresh;
    int    force_rho;
    int    gap_pct;
    int    gap_min;
    int    gap_max;
    int    abort_pct;
    int    wait_cycles;
    int    tries;
    int    reset_period;
    int    snr;
    string mode;
    job_t  job;

    cycle         = 0;
    errors        = 0;
    finished      = 0;
    aborted_jobs  = 0;
    worst_latency = 0;
    worst_par     = 0;
    rho_jobs      = 0;
    resets        = 0;
    max_rho       = 0;
    empty_jobs    = 0;
    have_current  = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 20;
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 0;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 1;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 30;
    if (!$value$plusargs("abort_pct=%d", abort_pct)) abort_pct = 0;
    if (!$value$plusargs("reset_every=%d", reset_period)) reset_period = 0;
    void'($urandom(seed));
    gf_build();

    start_valid = 1'b0;
    start       = '0;
    abort_valid = 1'b0;
    abort_job   = '0;
    rst_n       = 1'b0;
    repeat (5) step();
    rst_n = 1'b1;
    if (reset_period > 0) begin
      fork
        reset_every(reset_period);
      join_none
    end
    $display("reenc: mode %s, %0d jobs, seed %0d, gaps %0d%% of %0d to %0d cycles, aborts %0d%%",
             mode, jobs, seed, gap_pct, gap_min, gap_max, abort_pct);

    for (int j = 0; j < jobs; j++) begin
      tries = 0;
      do begin
        pick_code(mode, j, n, k, thresh, force_rho);
        snr = (force_rho != 0) ? $urandom_range(800, 700) : $urandom_range(650, 520);
        tries++;
        if (tries > 100) begin
          $display("FAIL no usable word for job %0d", j);
          $fatal(1);
        end
      end while (!build_job(
          job, n, k, thresh, snr, force_rho
      ));
      rho_jobs += (job.rho != 0);
      empty_jobs += (job.count == 0);
      max_rho     = (job.rho > max_rho) ? job.rho : max_rho;
      job.id      = j;
      job.entry   = j % ENTRIES;
      job.tag.id  = JOB_W'(j % 64);
      job.tag.gen = GEN_W'(j / 64);
      job.aborted = 1'b0;
      job.got     = 0;

      // The next job waits at the start while the current one runs
      send_job(job);

      if ($urandom_range(99) < abort_pct) begin
        // The next job is offered while this one waits for its abort
        begin
          automatic int id_copy = j;
          automatic int wait_copy = $urandom_range(1, 12 * job.par + 60);
          fork
            abort_later(id_copy, wait_copy);
          join_none
        end
      end else if ($urandom_range(99) < gap_pct) begin
        while (have_current) begin
          step();
        end
        repeat ($urandom_range(gap_min, gap_max)) step();
      end

      if ((j + 1) % 10 == 0 || j + 1 == jobs) begin
        $display("reenc: %0d/%0d jobs sent, %0d finished, %0d aborted, %0d errors, cycle %0d",
                 j + 1, jobs, finished, aborted_jobs, errors, cycle);
      end
    end

    wait_cycles = 0;
    while (have_current && wait_cycles < 2 * T_REENC) begin
      step();
      wait_cycles++;
    end
    repeat (10) step();
    if (finished + aborted_jobs != jobs) begin
      $display("ERROR %0d jobs finished and %0d aborted of %0d", finished, aborted_jobs, jobs);
      errors++;
    end
    $display("reenc: %0d jobs with erasures (largest rho %0d), %0d with no point", rho_jobs,
             max_rho, empty_jobs);
    $display("reenc: n-k = %0d, start to done %0d cycles (T_reenc %0d)", worst_par, worst_latency,
             T_REENC);
    if (errors != 0) begin
      $display("FAIL reenc %s: %0d errors", mode, errors);
      $fatal(1);
    end
    $display("PASS reenc %s: %0d jobs, %0d aborted or lost to %0d resets", mode, jobs,
             aborted_jobs, resets);
    $finish;
  end

endmodule : tb_brc_reenc
