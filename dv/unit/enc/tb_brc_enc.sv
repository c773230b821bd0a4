// Encoder unit testbench

`timescale 1ns / 1ps

module tb_brc_enc;
  import brc_pkg::*;
  import brc_model_pkg::*;

  localparam int WATCHDOG = 2_000_000;

  logic                        clk;
  logic                        rst_n;
  brc_profile_t [PROFILES-1:0] profiles;
  logic                        boundary;
  logic                        s_tvalid;
  logic                        s_tready;
  logic         [   ENC_W-1:0] s_tdata;
  logic         [  PROF_W-1:0] s_tuser;
  logic                        s_tlast;
  logic                        m_tvalid;
  logic                        m_tready;
  logic         [   ENC_W-1:0] m_tdata;
  logic         [   LANES-1:0] m_tuser;
  logic                        m_tlast;

  brc_enc u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .profiles_i(profiles),
      .boundary_o(boundary),
      .s_tvalid_i(s_tvalid),
      .s_tready_o(s_tready),
      .s_tdata_i (s_tdata),
      .s_tuser_i (s_tuser),
      .s_tlast_i (s_tlast),
      .m_tvalid_o(m_tvalid),
      .m_tready_i(m_tready),
      .m_tdata_o (m_tdata),
      .m_tuser_o (m_tuser),
      .m_tlast_o (m_tlast)
  );

  // Expected codeword, wire order
  typedef struct {
    int n;
    int k;
    int sym[$];
  } expect_t;

  expect_t     expected       [$];
  int          errors;
  int          words_out;
  int          cycle;
  int unsigned seed;
  string       test;
  int          ready_pct;
  int          gap_pct;
  longint      first_in_cycle;
  longint      last_out_cycle;
  longint      done_cycles    [$];

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung run
  initial begin
    cycle = 0;
    wait (cycle >= WATCHDOG);
    $display("FAIL watchdog after %0d cycles", cycle);
    $finish;
  end

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic brc_profile_t make_profile(int n, int k, bit enable);
    brc_profile_t p;
    p = PROFILE_RESET_OFF;
    p.n = N_W'(n);
    p.k = N_W'(k);
    p.eta = ETA_W'(1);
    p.enable = enable;
    return p;
  endfunction

  // Legal random code
  task automatic random_code(output int n, output int k);
    int par;
    par = rand_range(2, 48);
    n   = rand_range(2 * par, 512);
    k   = n - par;
  endtask

  // Check every output beat against the oldest expected codeword
  int out_pos;
  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      if (expected.size() == 0) begin
        $display("ERROR: [cycle %0d] output beat with no codeword expected", cycle);
        errors++;
      end else begin
        automatic int total = expected[0].sym.size();
        for (int lane = 0; lane < LANES; lane++) begin
          automatic logic want_valid = (out_pos + lane) < total;
          automatic int   want_sym = want_valid ? expected[0].sym[out_pos+lane] : 0;
          if (m_tuser[lane] != want_valid || int'(m_tdata[SYM_W*lane+:SYM_W]) != want_sym) begin
            if (errors < 10)
              $display(
                  "ERROR: [cycle %0d] (%0d, %0d) symbol %0d lane %0d: valid %0b 0x%03h, expected %0b 0x%03h",
                  cycle,
                  expected[0].n,
                  expected[0].k,
                  out_pos + lane,
                  lane,
                  m_tuser[lane],
                  m_tdata[SYM_W*lane+:SYM_W],
                  want_valid,
                  want_sym
              );
            errors++;
          end
        end
        out_pos += LANES;
        if (m_tlast != (out_pos >= total)) begin
          $display("ERROR: [cycle %0d] tlast %0b at symbol %0d of %0d", cycle, m_tlast, out_pos,
                   total);
          errors++;
        end
        if (m_tlast) begin
          void'(expected.pop_front());
          out_pos = 0;
          words_out++;
          last_out_cycle = cycle;
          done_cycles.push_back(cycle);
        end
      end
    end
  end

  // Output backpressure
  always @(posedge clk) begin
    m_tready <= (int'($urandom % 100) < ready_pct);
  end

  // Send one message; shape 0 normal, 1 early tlast, 2 late tlast
  task automatic send_message(int profile, int shape, bit enabled);
    int      n;
    int      k;
    int      msg        [512];
    int      cw         [512];

    int      beats;
    int      sent_beats;
    expect_t e;

    n = int'(profiles[profile].n);
    k = int'(profiles[profile].k);
    foreach (msg[i]) msg[i] = 0;
    beats = (k + 3) / 4;
    sent_beats = beats;
    if (shape == 1) sent_beats = rand_range(1, beats > 1 ? beats - 1 : 1);
    if (shape == 2) sent_beats = beats + rand_range(1, 3);
    for (int j = 0; j < k; j++) begin
      msg[j] = (shape == 1 && (k - 1 - j) >= 4 * sent_beats) ? 0 : int'($urandom % 1024);
    end
    void'(brc_model_encode(n, k, msg, cw));
    if (enabled) begin
      e.n = n;
      e.k = k;
      for (int i = n - 1; i >= 0; i--) e.sym.push_back(cw[i]);
      expected.push_back(e);
    end

    // Wire order with the message highest position first
    for (int b = 0; b < sent_beats; b++) begin
      logic [ENC_W-1:0] data;
      data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        automatic int index = 4 * b + lane;
        if (index < k) data[SYM_W*lane+:SYM_W] = SYM_W'(msg[k-1-index]);
        else data[SYM_W*lane+:SYM_W] = SYM_W'($urandom);
      end
      // Drive at the falling edge, where ready is already settled for the next rising edge
      @(negedge clk);
      while (int'($urandom % 100) < gap_pct) begin
        s_tvalid = 1'b0;
        @(negedge clk);
      end
      s_tvalid = 1'b1;
      s_tdata  = data;
      s_tuser  = PROF_W'(profile);
      s_tlast  = (b == sent_beats - 1);
      while (!s_tready) @(negedge clk);
      @(posedge clk);
      if (first_in_cycle < 0) first_in_cycle = cycle;
    end
    s_tvalid <= 1'b0;
    s_tlast  <= 1'b0;
  endtask

  task automatic drain();
    int wait_cycles;
    wait_cycles = 0;
    while (expected.size() != 0 && wait_cycles < 100_000) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (expected.size() != 0) begin
      $display("ERROR: %0d codewords never left", expected.size());
      errors++;
    end
  endtask

  // Apply a new profile set between messages and check the build time
  task automatic apply_profiles(brc_profile_t [PROFILES-1:0] next);
    int busy;
    profiles <= next;
    @(posedge clk);
    busy = 0;
    do begin
      @(posedge clk);
      busy++;
      if (s_tready && s_tvalid) begin
        $display("ERROR: beat accepted while the generators build");
        errors++;
      end
    end while (!s_tready && busy < 2000);
    if (busy > 1024) begin
      $display("ERROR: generator build took %0d cycles, limit 1,024", busy);
      errors++;
    end
    $display("enc: profiles applied, generators built in %0d cycles", busy);
  endtask

  initial begin
    int words;
    int n;
    int k;
    brc_profile_t [PROFILES-1:0] next;

    errors = 0;
    words_out = 0;
    out_pos = 0;
    first_in_cycle = -1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("words=%d", words)) words = 60;
    void'($urandom(seed));
    ready_pct = 100;
    gap_pct   = 0;
    if (test == "backpressure") begin
      ready_pct = 60;
      gap_pct   = 20;
    end

    profiles[0] = make_profile(458, 410, 1'b1);
    profiles[1] = make_profile(512, 464, 1'b1);
    profiles[2] = make_profile(7, 5, 1'b1);
    profiles[3] = make_profile(200, 152, 1'b0);
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tuser = '0;
    s_tlast = 1'b0;
    m_tready = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // Offer a beat in the first cycle after reset; it must wait for the build
    rst_n <= 1'b1;
    send_message(0, 0, 1'b1);
    $display("enc: first message after reset accepted at cycle %0d", first_in_cycle);

    if (test == "basic" || test == "backpressure") begin
      // Back-to-back messages of one code, then random codes
      done_cycles.delete();
      for (int w = 0; w < 8; w++) send_message(0, 0, 1'b1);
      drain();
      begin
        longint worst;
        worst = 0;
        for (int w = 2; w < done_cycles.size(); w++) begin
          if (done_cycles[w] - done_cycles[w-1] > worst) worst = done_cycles[w] - done_cycles[w-1];
        end
        $display("enc: back-to-back (458, 410) codewords every %0d cycles at most", worst);
        if (test == "basic" && worst > 115) begin
          $display("ERROR: encoder slower than one codeword every 115 cycles");
          errors++;
        end
      end
      for (int w = 0; w < words; w++) begin
        if (w % 10 == 0) begin
          drain();
          for (int p = 0; p < PROFILES; p++) begin
            random_code(n, k);
            next[p] = make_profile(n, k, 1'b1);
          end
          apply_profiles(next);
        end
        send_message(rand_range(0, PROFILES - 1), 0, 1'b1);
      end
      drain();
    end else if (test == "shapes") begin
      // Early and late tlast, a disabled profile, and tiny codes
      next[0] = make_profile(458, 410, 1'b1);
      next[1] = make_profile(13, 9, 1'b1);
      next[2] = make_profile(4, 2, 1'b1);
      next[3] = make_profile(200, 152, 1'b0);
      drain();
      apply_profiles(next);
      for (int w = 0; w < words; w++) begin
        automatic int profile = rand_range(0, PROFILES - 1);
        send_message(profile, rand_range(0, 2), profile != 3);
      end
      drain();
    end

    $display("enc: %0d codewords checked", words_out);
    if (errors == 0) $display("PASS enc %s: %0d codewords", test, words_out);
    else $display("FAIL enc %s: %0d errors", test, errors);
    $finish;
  end

endmodule : tb_brc_enc
