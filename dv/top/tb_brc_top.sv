// Codec top-level testbench

module tb_brc_top;
  import brc_pkg::*;
  import brc_model_pkg::*;
  import brc_tb_pkg::*;

  parameter int P = 8;
  parameter int OBUF_SLOTS = 64;
  parameter bit SOFT_EN = 1'b1;
  parameter bit COMBINE_EN = 1'b1;

  localparam int HALF_PERIOD = 5;

  logic clk;
  logic rst_n;

  // Encoder port, idle in the decoder tests
  logic s_enc_tvalid;
  logic s_enc_tready;
  logic [ENC_W-1:0] s_enc_tdata;
  logic [PROF_W-1:0] s_enc_tuser;
  logic s_enc_tlast;
  logic m_enc_tvalid;
  logic m_enc_tready;
  logic [ENC_W-1:0] m_enc_tdata;
  logic [LANES-1:0] m_enc_tuser;
  logic m_enc_tlast;
  logic irq;

  brc_dec_in_if in_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  brc_dec_out_if out_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  brc_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  brc_top #(
      .P         (P),
      .OBUF_SLOTS(OBUF_SLOTS),
      .SOFT_EN   (SOFT_EN),
      .COMBINE_EN(COMBINE_EN)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_dec_tvalid_i(in_if.tvalid),
      .s_dec_tready_o(in_if.tready),
      .s_dec_tdata_i (in_if.tdata),
      .s_dec_tuser_i (in_if.tuser),
      .s_dec_tlast_i (in_if.tlast),
      .m_dec_tvalid_o(out_if.tvalid),
      .m_dec_tready_i(out_if.tready),
      .m_dec_tdata_o (out_if.tdata),
      .m_dec_tuser_o (out_if.tuser),
      .m_dec_tlast_o (out_if.tlast),
      .s_enc_tvalid_i(s_enc_tvalid),
      .s_enc_tready_o(s_enc_tready),
      .s_enc_tdata_i (s_enc_tdata),
      .s_enc_tuser_i (s_enc_tuser),
      .s_enc_tlast_i (s_enc_tlast),
      .m_enc_tvalid_o(m_enc_tvalid),
      .m_enc_tready_i(m_enc_tready),
      .m_enc_tdata_o (m_enc_tdata),
      .m_enc_tuser_o (m_enc_tuser),
      .m_enc_tlast_o (m_enc_tlast),
      .psel_i        (apb_if.psel),
      .penable_i     (apb_if.penable),
      .pwrite_i      (apb_if.pwrite),
      .paddr_i       (apb_if.paddr),
      .pwdata_i      (apb_if.pwdata),
      .pstrb_i       (apb_if.pstrb),
      .pprot_i       (apb_if.pprot),
      .prdata_o      (apb_if.prdata),
      .pready_o      (apb_if.pready),
      .pslverr_o     (apb_if.pslverr),
      .irq_o         (irq)
  );

  string test_name;
  bit sending;
  int seed;
  longint max_cycles;
  brc_rng rng;
  brc_cov cov;
  brc_scoreboard sb;
  brc_stim stim;
  brc_det_bfm det;
  brc_out_bfm out;
  brc_apb_drv apb;

  // Clock and cycle count
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) tb_cycle <= tb_cycle + 1;

  // Watchdog
  always @(posedge clk) begin
    if (tb_cycle > max_cycles) begin
      $display("ERROR: watchdog, test %s still running after %0d cycles", test_name, max_cycles);
      $fatal(1, "watchdog");
    end
  end

  // Trace word ends from the module side, to cross-check the class monitors
  bit trace_ends;
  initial trace_ends = $test$plusargs("trace_ends");
  always @(posedge clk) begin
    if (trace_ends && rst_n && in_if.tvalid && in_if.tready && in_if.tlast)
      $display("trace: input tlast at %0d", tb_cycle);
    if (trace_ends && rst_n && out_if.tvalid && out_if.tready && out_if.tlast)
      $display("trace: output tlast at %0d", tb_cycle);
  end

  // Outputs held low in reset
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_if.pready)
  else $error("pready high during reset");

  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("irq high during reset");

  a_enc_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_enc_tready && !m_enc_tvalid)
  else $error("encoder tready or tvalid high during reset");

  // Encoder output must stay quiet with no encoder input
  always @(posedge clk) begin
    if (rst_n && m_enc_tvalid === 1'b1 && sb != null)
      sb.fail("m_enc: tvalid raised with no encoder input");
  end

  // Encoder output ready wanders
  always @(negedge clk) m_enc_tready <= (rng != null) ? rng.chance(50) : 1'b0;

  // ------------------------------------------------------------------------
  // Common steps

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int cycles);
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int code_reg(brc_tb_profile_t prof);
    return (prof.n & 'h3FF) | ((prof.k & 'h3FF) << 16);
  endfunction

  function automatic int soft_reg(brc_tb_profile_t prof);
    return (prof.eta & 'hF) | ((prof.thresh & 'hF) << 8);
  endfunction

  function automatic int flags_reg(brc_tb_profile_t prof);
    return int'(prof.enable) | (int'(prof.soft_en) << 1) | (int'(prof.retain) << 2) |
        (int'(prof.out_parity) << 3);
  endfunction

  // Write a profile's shadow copy
  task automatic write_shadow(int profile, brc_tb_profile_t prof);
    int base;
    base = REG_SHADOW + REG_PROFILE_STRIDE * profile;
    apb.write(base + PROF_CODE, code_reg(prof));
    apb.write(base + PROF_SOFT, soft_reg(prof));
    apb.write(base + PROF_DEADLINE, prof.deadline);
    apb.write(base + PROF_GUARD, prof.guard);
    apb.write(base + PROF_BUDGET, prof.budget);
    apb.write(base + PROF_FLAGS, flags_reg(prof));
  endtask

  // Active copy as the build and the limits make it
  function automatic brc_tb_profile_t active_of(brc_tb_profile_t prof);
    brc_tb_profile_t active;
    active = prof;
    if (!SOFT_EN) active.soft_en = 0;
    if (!COMBINE_EN) active.retain = 0;
    if (!tb_profile_legal(prof)) active.enable = 0;
    return active;
  endfunction

  // Compare one register set of a profile
  task automatic check_profile_regs(int base, brc_tb_profile_t prof, string what, output bit same);
    int value;
    same = 1;
    apb.read(base + PROF_CODE, value);
    if ((value & 'h03FF_03FF) != code_reg(prof)) same = 0;
    apb.read(base + PROF_SOFT, value);
    if ((value & 'h0F0F) != soft_reg(prof)) same = 0;
    apb.read(base + PROF_DEADLINE, value);
    if (value != prof.deadline) same = 0;
    apb.read(base + PROF_FLAGS, value);
    if ((value & 'hF) != flags_reg(prof)) same = 0;
  endtask

  // Shadow write, APPLY, then wait for the active copy
  task automatic program_profile(int profile, brc_tb_profile_t prof);
    brc_tb_profile_t expected;
    bit same;
    int value;
    write_shadow(profile, prof);
    check_profile_regs(REG_SHADOW + REG_PROFILE_STRIDE * profile, prof, "shadow", same);
    if (!same) sb.fail($sformatf("profile %0d shadow reads back wrong", profile));
    apb.write(REG_CTRL, 1);
    wait_apply();
    expected = active_of(prof);

    // A refused profile keeps its old active fields with ENABLE cleared
    if (!tb_profile_legal(prof)) begin
      expected = stim.prof[profile];
      expected.enable = 0;
    end
    check_profile_regs(REG_ACTIVE + REG_PROFILE_STRIDE * profile, expected, "active", same);
    if (!same) sb.fail($sformatf("profile %0d active copy not updated after APPLY", profile));
    apb.read(REG_STATUS, value);
    if (value[1] != !tb_profile_legal(prof))
      sb.fail($sformatf(
              "STATUS refused bit %0d after APPLY of (%0d,%0d), expected %0d",
              value[1],
              prof.n,
              prof.k,
              !tb_profile_legal(
                  prof
              )
              ));
    stim.prof[profile] = expected;
    $display(
        "[%0d] profile %0d applied: (%0d,%0d) threshold %0d deadline %0d enable %0d parity %0d",
        tb_cycle, profile, prof.n, prof.k, prof.thresh, prof.deadline, prof.enable,
        prof.out_parity);
  endtask

  // Wait for a pending APPLY to take effect
  task automatic wait_apply();
    int value;
    int polls;
    polls = 0;
    do begin
      apb.read(REG_CTRL, value);
      polls++;
    end while (value[0] && polls < 2000);
    if (value[0]) sb.fail("APPLY still pending after 2000 reads");
  endtask

  task automatic show_identity();
    int id;
    int build;
    int expected;
    apb.read(REG_ID, id);
    apb.read(REG_BUILD, build);
    $display("[%0d] ID 0x%08h BUILD 0x%08h (SOFT_EN %0d COMBINE_EN %0d)", tb_cycle, id, build,
             SOFT_EN, COMBINE_EN);
    expected = (P & 'hF) | ((OBUF_SLOTS & 'h7F) << 4) | (int'(SOFT_EN) << 16) |
        (int'(COMBINE_EN) << 17);
    if (id != 32'h4252_0100) sb.fail($sformatf("ID reads 0x%08h", id));
    if (build != expected)
      sb.fail($sformatf("BUILD reads 0x%08h, expected 0x%08h", build, expected));
  endtask

  // Active profiles must be the reset values
  task automatic check_reset_profiles();
    bit same;
    for (int p = 0; p < PROFILES; p++) begin
      check_profile_regs(REG_ACTIVE + REG_PROFILE_STRIDE * p, active_of(stim.prof[p]), "active",
                         same);
      if (!same) sb.fail($sformatf("profile %0d active copy differs from its reset value", p));
      check_profile_regs(REG_SHADOW + REG_PROFILE_STRIDE * p, stim.prof[p], "shadow", same);
      if (!same) sb.fail($sformatf("profile %0d shadow copy differs from its reset value", p));
    end
  endtask

  // Wait until every expected word is out, then for strays
  task automatic drain(longint limit);
    longint start;
    start = tb_cycle;
    while (sb.outstanding() > 0 && tb_cycle - start < limit) @(posedge clk);
    wait_cycles(300);
    $display("[%0d] drained: %0d words checked, %0d outstanding", tb_cycle, sb.compared,
             sb.outstanding());
    sb.report_pending();
  endtask

  task automatic check_counters();
    int value;

    // Let the last words' slots be freed, which is when they are counted
    wait_cycles(64);
    for (int i = 0; i < COUNTERS; i++) begin
      apb.read(REG_COUNTER + 4 * i, value);
      if (value != sb.tally[i])
        sb.fail($sformatf("counter %0d reads %0d, expected %0d", i, value, sb.tally[i]));
    end

    // Any write clears a counter
    apb.write(REG_COUNTER + 4 * CNT_HARD_CORRECTED, 0);
    apb.read(REG_COUNTER + 4 * CNT_HARD_CORRECTED, value);
    if (value != 0) sb.fail($sformatf("HARD_CORRECTED reads %0d after a write", value));
    $display(
        "[%0d] counters: clean %0d corrected %0d length %0d profile %0d erasures %0d not admitted %0d",
        tb_cycle, sb.tally[CNT_HARD_CLEAN], sb.tally[CNT_HARD_CORRECTED], sb.tally[CNT_UNC_LENGTH],
        sb.tally[CNT_UNC_PROFILE], sb.tally[CNT_UNC_ERASURES], sb.tally[CNT_UNC_NOT_ADMITTED]);
  endtask

  // Completion records: one per word without a passing hard verdict, 16 held, the rest dropped
  task automatic check_records();
    int status;
    int data[3];
    int uncorrectable;
    int held;
    int found;
    logic [95:0] bits;
    brc_record_t record;
    brc_word w;

    uncorrectable = 0;
    foreach (sb.done[i]) if (sb.done[i].exp_outcome == OUTCOME_UNCORRECTABLE) uncorrectable++;
    apb.read(REG_REC_STATUS, status);
    held = (uncorrectable > 16) ? 16 : uncorrectable;
    if ((status & 'hFF) != held || ((status >> 16) & 'hFFFF) != uncorrectable - held)
      sb.fail(
          $sformatf(
          "REC_STATUS 0x%08h, expected %0d held and %0d dropped", status, held, uncorrectable - held
          ));
    apb.read(REG_IRQ_STATUS, status);
    if (status[IRQ_REC_AVAIL] != (held > 0)) sb.fail("IRQ_STATUS REC_AVAIL wrong");
    if (status[IRQ_REC_DROP] != (uncorrectable > 16)) sb.fail("IRQ_STATUS REC_DROP wrong");

    for (int r = 0; r < held; r++) begin
      for (int j = 0; j < 3; j++) apb.read(REG_REC_DATA0 + 4 * j, data[j]);
      apb.write(REG_REC_POP, 1);
      bits   = {data[2], data[1], data[0]};
      record = bits[RECORD_W-1:0];
      found  = -1;
      foreach (sb.done[i]) begin
        w = sb.done[i];
        if (found < 0 && w.stream == int'(record.stream) && w.tag == int'(record.tag)) found = i;
      end
      if (found < 0) begin
        sb.fail($sformatf(
                "record for stream %0d tag 0x%04h matches no word", record.stream, record.tag));
        continue;
      end
      w = sb.done[found];
      if (record.outcome != w.exp_outcome || record.reason != w.exp_reason ||
          record.path != 2'b00 || int'(record.err_count) != w.exp_err_count ||
          record.tv_index != 0 || record.retained)
        sb.fail($sformatf(
                "%s: record outcome %0d reason %0d path %b err %0d tv %0d retained %0d",
                w.describe(),
                record.outcome,
                record.reason,
                record.path,
                record.err_count,
                record.tv_index,
                record.retained
                ));
      // The slot is freed the cycle after the last output beat, or after pass 2 has written
      // the last parity row when that is later
      if (int'(record.latency) < w.latency + 1 || int'(record.latency) > w.latency + 9 + ceil4(
              w.n - w.k
          ))
        sb.fail(
            $sformatf(
            "%s: record latency %0d, output latency %0d", w.describe(), record.latency, w.latency));
      if (w.exp_reason != REASON_PROFILE && int'(record.erasures) != w.exp_rho)
        sb.fail($sformatf(
                "%s: record erasures %0d, expected %0d", w.describe(), record.erasures, w.exp_rho));
    end
    apb.read(REG_REC_STATUS, status);
    if ((status & 'hFF) != 0) sb.fail($sformatf("REC_STATUS 0x%08h after popping", status));
    $display("[%0d] records: %0d uncorrectable words, %0d records read", tb_cycle, uncorrectable,
             held);
  endtask

  // Wait for the input to be ready once, so that a back-to-back run starts clean
  task automatic wait_input_ready();
    int waited;
    waited = 0;
    while (!in_if.tready && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!in_if.tready) sb.fail("s_dec_tready never rose after reset");
  endtask

  task automatic send_all(brc_word words[$]);
    foreach (words[i]) begin
      if (det.abort) break;
      det.send(words[i]);
      if (i % 16 == 15) $display("[%0d] sent %0d of %0d words", tb_cycle, i + 1, words.size());
    end
  endtask

  // Word of profile 0 with errors and erasures
  function automatic brc_word make_word(int stream, int profile, int errors, int erasures);
    brc_word w;
    w = stim.new_word(stream, profile);
    stim.inject(w, errors, erasures);
    stim.predict(w);
    return w;
  endfunction

  // Random mix of error and erasure counts over a profile
  function automatic brc_word random_word(int stream, int profile);
    int parity;
    int errors;
    int erasures;
    int kind;
    brc_word w;
    parity = stim.prof[profile].n - stim.prof[profile].k;
    kind   = rng.range(0, 99);
    if (kind < 20) begin
      errors   = 0;
      erasures = 0;
    end else if (kind < 60) begin
      errors   = rng.range(1, parity / 2);
      erasures = 0;
    end else if (kind < 80) begin
      erasures = rng.range(1, parity);
      errors   = rng.range(0, (parity - erasures) / 2);
    end else begin
      errors   = rng.range(parity / 2 + 1, parity);
      erasures = rng.range(0, 3);
    end
    w = stim.new_word(stream, profile);
    stim.inject(w, errors, erasures);
    if (rng.chance(5)) stim.make_ties(w, rng.range(2, 30), stim.prof[profile].thresh);
    stim.predict(w);
    return w;
  endfunction

  // ------------------------------------------------------------------------
  // Scenarios

  // Back-to-back (458, 410): latency and input stalls. With parity output the input leaves
  // one cycle in ten idle, as the output port needs.
  task automatic test_hard_b2b(bit parity);
    brc_word words[$];
    int mixes[$][2];
    int latency;
    int first_latency;
    int worst;
    bit differs;
    longint stalls_before;

    if (parity) begin
      brc_tb_profile_t prof;
      prof = stim.prof[0];
      prof.out_parity = 1;
      program_profile(0, prof);
    end
    for (int e = 0; e <= 24; e++) mixes.push_back('{e, 0});
    mixes.push_back('{0, 48});
    mixes.push_back('{0, 47});
    mixes.push_back('{1, 46});
    mixes.push_back('{2, 44});
    mixes.push_back('{5, 38});
    mixes.push_back('{12, 24});
    mixes.push_back('{16, 16});
    mixes.push_back('{20, 8});
    mixes.push_back('{23, 2});
    mixes.push_back('{0, 1});
    mixes.push_back('{25, 0});
    mixes.push_back('{26, 0});
    mixes.push_back('{40, 0});
    mixes.push_back('{0, 49});
    mixes.push_back('{1, 47});
    mixes.push_back('{24, 1});
    mixes.push_back('{10, 30});
    mixes.push_back('{0, 120});
    foreach (mixes[i]) words.push_back(make_word(rng.range(0, 31), 0, mixes[i][0], mixes[i][1]));

    // Channel words and ties
    for (int i = 0; i < 6; i++) begin
      brc_word w;
      w = stim.new_word(rng.range(0, 31), 0);
      stim.channel(w, (i < 3) ? MODEL_CHANNEL_AWGN : MODEL_CHANNEL_BURST, 550 + 50 * i, 100);
      stim.predict(w);
      words.push_back(w);
    end
    for (int i = 0; i < 2; i++) begin
      brc_word w;
      w = stim.new_word(rng.range(0, 31), 0);
      stim.make_ties(w, 60, 2);
      stim.inject(w, 3, 4);
      stim.predict(w);
      words.push_back(w);
    end

    det.gap_percent = parity ? 10 : 0;
    out.set_mode(READY_ALWAYS);
    wait_input_ready();
    stalls_before = det.stall_cycles;
    $display("[%0d] hard_b2b: sending %0d words, %0d%% input gaps, parity output %0d", tb_cycle,
             words.size(), det.gap_percent, parity);
    send_all(words);
    $display("[%0d] hard_b2b: input done, %0d stall cycles", tb_cycle,
             det.stall_cycles - stalls_before);
    drain(20000);

    // Latency from last input beat to last output beat
    first_latency = -1;
    worst = 0;
    differs = 0;
    foreach (words[i]) begin
      latency = words[i].latency;
      $display("latency: word %0d errors %0d erasures %0d %s %s: in %0d..%0d, out %0d, %0d cycles",
               words[i].id, words[i].inj_errors, words[i].inj_erasures,
               words[i].exp_outcome.name(), words[i].exp_reason.name(), words[i].t_first_in,
               words[i].t_last_in, words[i].t_last_out, latency);
      if (words[i].stall_cycles > 0)
        $display(
            "stall: word %0d waited %0d cycles, first at beat %0d (first beat accepted at %0d)",
            words[i].id,
            words[i].stall_cycles,
            words[i].first_stall_beat,
            words[i].t_first_in
        );
      if (words[i].t_last_out < 0) continue;
      if (first_latency < 0) first_latency = latency;
      if (latency != first_latency) differs = 1;
      if (latency > worst) worst = latency;
      if (latency > HARD_LATENCY_MAX)
        sb.fail($sformatf(
                "word %0d: hard latency %0d above %0d", words[i].id, latency, HARD_LATENCY_MAX));
    end
    if (differs) sb.fail("hard latency is not constant over the back-to-back run");
    if (det.stall_cycles != stalls_before)
      sb.fail($sformatf(
              "s_dec_tready dropped for %0d cycles during back-to-back traffic",
              det.stall_cycles - stalls_before
              ));
    $display("hard_b2b: latency %0d cycles (worst %0d, constant %0d), input stall cycles %0d",
             first_latency, worst, !differs, det.stall_cycles - stalls_before);
  endtask

  // Three more profiles over APB, long and short words mixed back to back
  task automatic test_hard_mix();
    brc_tb_profile_t prof;
    brc_word words[$];
    int profile;
    int value;
    int unmapped[$];
    int time_before;
    int time_after;
    bit same;
    longint stalls_before;

    unmapped = '{'h01C, 'h034, 'h118, 'h11C, 'h1F8, 'h1FC, 'h230, 'h2FC, 'h340, 'hFFC};

    prof = stim.prof[0];
    prof.enable = 1;
    prof.n = 200;
    prof.k = 152;
    prof.thresh = 3;
    program_profile(1, prof);
    prof.n = 512;
    prof.k = 464;
    prof.thresh = 2;
    prof.deadline = 15000;
    program_profile(2, prof);

    // (60, 12) breaks k >= n - k, so APPLY copies it with ENABLE cleared
    prof.n = 60;
    prof.k = 12;
    prof.thresh = 1;
    prof.deadline = 8000;
    program_profile(3, prof);

    // Unmapped addresses answer with pslverr and read 0
    foreach (unmapped[i]) begin
      apb.read(unmapped[i], value, 1);
      if (value != 0) sb.fail($sformatf("unmapped 0x%03h reads 0x%08h", unmapped[i], value));
      apb.write(unmapped[i], 32'hFFFF_FFFF, 1);
    end
    if (!COMBINE_EN) apb.read('h300, value, 1);

    // Low address bits are ignored, and writes to read-only registers are dropped quietly
    apb.read(REG_ID + 2, value);
    if (value != 32'h4252_0100) sb.fail($sformatf("ID read at offset 2 gives 0x%08h", value));
    apb.write(REG_ID, 0);
    apb.write(REG_BUILD, 0);
    apb.read(REG_ID, value);
    if (value != 32'h4252_0100) sb.fail($sformatf("ID reads 0x%08h after a write", value));

    // TIME counts cycles
    apb.read(REG_TIME, time_before);
    wait_cycles(100);
    apb.read(REG_TIME, time_after);
    if (time_after - time_before < 100 || time_after - time_before > 110)
      sb.fail($sformatf("TIME advanced by %0d over about 103 cycles", time_after - time_before));

    // A write with every strobe low has no effect
    apb.strobe = '0;
    apb.write(REG_SHADOW + PROF_DEADLINE, 1234);
    apb.strobe = '1;
    apb.read(REG_SHADOW + PROF_DEADLINE, value);
    if (value != stim.prof[0].deadline)
      sb.fail($sformatf("write with no strobes changed PROF_DEADLINE to %0d", value));

    for (int pass = 0; pass < 2; pass++) begin
      if (pass == 1) begin
        // Fill values 3 and 1, and a legal short code with n - k above n/4 and parity output
        prof.n = 201;
        prof.k = 153;
        prof.thresh = 3;
        prof.deadline = 12000;
        write_shadow(1, prof);
        prof.n = 512;
        prof.k = 464;
        prof.thresh = 0;
        prof.deadline = 15000;
        write_shadow(2, prof);
        prof.n = 99;
        prof.k = 51;
        prof.thresh = 2;
        prof.out_parity = 1;
        program_profile(3, prof);
        stim.prof[1].n = 201;
        stim.prof[1].k = 153;
        stim.prof[1].thresh = 3;
        stim.prof[2].thresh = 0;
        check_profile_regs(REG_ACTIVE + REG_PROFILE_STRIDE * 1, stim.prof[1], "active", same);
        if (!same) sb.fail("profile 1 active copy not updated by the shared APPLY");
      end
      words.delete();
      for (int i = 0; i < 60; i++) begin
        if (i % 3 == 0) profile = (rng.range(0, 1) == 0) ? 0 : 2;
        else profile = (rng.range(0, 1) == 0) ? 1 : 3;
        words.push_back(random_word(rng.range(0, 31), profile));
      end
      det.gap_percent = 0;
      out.set_mode(READY_ALWAYS);
      stalls_before = det.stall_cycles;
      $display("[%0d] hard_mix: sending %0d words back to back, profile 3 (%0d,%0d) enable %0d",
               tb_cycle, words.size(), stim.prof[3].n, stim.prof[3].k, stim.prof[3].enable);
      send_all(words);
      drain(30000);
      report_latency(words);
      $display("hard_mix: input stall cycles %0d", det.stall_cycles - stalls_before);
    end
  endtask

  task automatic report_latency(brc_word words[$]);
    int lat_min [PROFILES];
    int lat_max [PROFILES];
    int profile;

    foreach (lat_min[p]) begin
      lat_min[p] = 1 << 30;
      lat_max[p] = -1;
    end
    foreach (words[i]) begin
      if (words[i].t_last_out < 0) continue;
      profile = words[i].profile;
      if (words[i].latency < lat_min[profile]) lat_min[profile] = words[i].latency;
      if (words[i].latency > lat_max[profile]) lat_max[profile] = words[i].latency;
    end
    for (int p = 0; p < PROFILES; p++)
      if (lat_max[p] >= 0)
        $display(
            "hard_mix: profile %0d (%0d,%0d) latency %0d..%0d cycles",
            p,
            stim.prof[p].n,
            stim.prof[p].k,
            lat_min[p],
            lat_max[p]
        );
  endtask

  // 32 interleaved streams with random gaps and random tready
  task automatic test_streams32();
    brc_word words[$];
    int per_stream[STREAMS];
    foreach (per_stream[s]) per_stream[s] = 0;
    for (int i = 0; i < 256; i++) begin
      int stream;
      stream = (i < 32) ? i : rng.range(0, 31);
      per_stream[stream]++;
      words.push_back(random_word(stream, 0));
    end
    sb.check_deadline = 0;
    det.gap_percent = 10;
    det.random_tail_user = 1;
    out.set_mode(READY_RANDOM, 70);
    $display("[%0d] streams32: %0d words over 32 streams, 10%% input gaps, 70%% tready", tb_cycle,
             words.size());
    send_all(words);
    drain(100000);

    // Back to back with tready high, deadlines checked again
    words.delete();
    for (int i = 0; i < 64; i++) words.push_back(random_word(i % 32, 0));
    wait_cycles(10);
    sb.check_deadline = 1;
    det.gap_percent   = 0;
    out.set_mode(READY_ALWAYS);
    $display("[%0d] streams32: %0d words round robin, back to back", tb_cycle, words.size());
    send_all(words);
    drain(30000);
  endtask

  // Early and missing tlast, disabled profile, then normal traffic
  task automatic test_malformed();
    brc_word words[$];
    brc_word w;
    int value;
    int kind;

    for (int i = 0; i < 48; i++) begin
      kind = i % 4;
      w = stim.new_word(rng.range(0, 31), (kind == 3) ? 1 : 0);
      if (kind == 1) begin
        w.shape = SHAPE_EARLY_LAST;
        w.shape_beats = (i == 1) ? ceil4(w.n) - 1 : ((i == 5) ? 1 : rng.range(1, ceil4(w.n) - 1));
      end else if (kind == 2) begin
        w.shape = SHAPE_MISSING_LAST;
        w.shape_beats = (i == 2) ? 1 : rng.range(1, 6);
      end
      stim.inject(w, rng.range(0, 10), rng.range(0, 10));
      stim.predict(w);
      words.push_back(w);
    end
    for (int i = 0; i < 8; i++) words.push_back(random_word(rng.range(0, 31), 0));

    apb.write(REG_IRQ_ENABLE, 1 << IRQ_LENGTH);
    det.gap_percent = 5;
    det.random_tail_user = 1;
    out.set_mode(READY_ALWAYS);
    $display("[%0d] malformed: %0d words, early tlast, missing tlast and disabled profile",
             tb_cycle, words.size());
    send_all(words);
    drain(30000);
    check_records();

    // Length faults raise their interrupt, which clears on write
    apb.read(REG_IRQ_STATUS, value);
    if (!value[IRQ_LENGTH]) sb.fail("IRQ_STATUS length bit not set after length faults");
    if (!value[IRQ_UNCORRECTABLE]) sb.fail("IRQ_STATUS uncorrectable bit not set");
    if (!irq) sb.fail("irq_o low with the length interrupt enabled and pending");
    apb.write(REG_IRQ_STATUS, 1 << IRQ_LENGTH);
    apb.read(REG_IRQ_STATUS, value);
    if (value[IRQ_LENGTH]) sb.fail("IRQ_STATUS length bit still set after write-one-to-clear");
    apb.write(REG_IRQ_ENABLE, 0);
  endtask

  // 47 erasures and one error at (458, 410) over many words
  task automatic test_verdict_hole();
    brc_word words[$];
    brc_word w;
    int mix;
    int corrected_wrong;
    for (int i = 0; i < 160; i++) begin
      mix = i % 8;
      case (mix)
        5: w = make_word(rng.range(0, 31), 0, 1, 46);
        6: w = make_word(rng.range(0, 31), 0, 0, 48);
        7: w = make_word(rng.range(0, 31), 0, 1, 48);
        default: w = make_word(rng.range(0, 31), 0, 1, 47);
      endcase
      if (w.inj_erasures == 47 && w.exp_outcome == OUTCOME_CORRECTED)
        sb.fail($sformatf("%s: model corrects 47 erasures and one error", w.describe()));
      words.push_back(w);
    end
    det.gap_percent = 0;
    out.set_mode(READY_ALWAYS);
    $display("[%0d] verdict_hole: %0d words with 46 to 48 erasures and one error", tb_cycle,
             words.size());
    send_all(words);
    drain(30000);
    corrected_wrong = 0;
    foreach (words[i]) begin
      if (words[i].inj_erasures == 47 && words[i].t_last_out >= 0 &&
          words[i].exp_outcome != OUTCOME_UNCORRECTABLE)
        corrected_wrong++;
    end
    $display("verdict_hole: %0d words, %0d expected corrected with 47 erasures", words.size(),
             corrected_wrong);
    check_records();
  endtask

  // Errors at fill positions and above n: a locator root there must fail the verdict
  task automatic test_fill_root();
    brc_tb_profile_t prof;
    brc_word words[$];
    brc_word w;
    int profile;
    int fill;
    int extra;
    int failed;

    prof   = stim.prof[0];
    prof.n = 201;
    prof.k = 153;
    program_profile(1, prof);
    prof.n = 99;
    prof.k = 51;
    program_profile(3, prof);

    failed = 0;
    for (int i = 0; i < 120; i++) begin
      profile = (i % 3 == 0) ? 0 : ((i % 3 == 1) ? 1 : 3);
      fill = (4 - stim.prof[profile].n % 4) % 4;
      extra = (i % 4 == 3) ? fill + rng.range(1, 3) : rng.range(1, fill);
      w = stim.new_word_from_longer(rng.range(0, 31), profile, extra);
      stim.inject(w, rng.range(0, 8), (i % 5 == 0) ? rng.range(1, 10) : 0);
      stim.predict(w);
      if (w.exp_outcome == OUTCOME_UNCORRECTABLE) failed++;
      words.push_back(w);
    end
    det.gap_percent = 0;
    out.set_mode(READY_ALWAYS);
    $display("[%0d] fill_root: %0d words with errors at or above n, %0d expected to fail",
             tb_cycle, words.size(), failed);
    send_all(words);
    drain(30000);
  endtask

  // APPLY while words of the old profile are in flight
  task automatic test_profile_rewrite();
    brc_tb_profile_t old_prof;
    brc_tb_profile_t new_prof;
    brc_word words[$];
    brc_word first;
    brc_word second;
    longint apply_done;
    longint beats_before;
    longint applied_at;
    int value;

    old_prof = stim.prof[0];
    new_prof = old_prof;
    new_prof.n = 200;
    new_prof.k = 152;
    new_prof.thresh = 4;
    new_prof.deadline = 9000;
    new_prof.out_parity = 1;

    // Old words in flight while the shadow is written and applied
    for (int i = 0; i < 6; i++) words.push_back(random_word(rng.range(0, 3), 0));
    det.gap_percent = 0;
    out.set_mode(READY_ALWAYS);
    $display("[%0d] profile_rewrite: 6 old words, then APPLY", tb_cycle);
    send_all(words);
    program_profile(0, new_prof);
    words.delete();
    for (int i = 0; i < 6; i++) words.push_back(random_word(rng.range(0, 3), 0));
    send_all(words);
    drain(20000);

    // APPLY written during a word stays pending until the input is between words. The word
    // that follows back to back has its first beat in that cycle, so it keeps the old set.
    first = random_word(5, 0);
    second = random_word(5, 0);
    apply_done = -1;
    applied_at = -1;
    apb.write(REG_IRQ_STATUS, 32'hFF);
    apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
    beats_before = det.beats;
    fork
      begin
        longint start;
        start = tb_cycle;
        while (!irq && tb_cycle - start < 2000) @(posedge clk);
        applied_at = tb_cycle;
      end
    join_none
    $display("[%0d] profile_rewrite: APPLY during a (%0d,%0d) word", tb_cycle, first.n, first.k);
    fork
      begin
        det.send(first);
        det.send(second);
      end
      begin
        while (det.beats < beats_before + 5) @(posedge clk);
        write_shadow(0, old_prof);
        apb.write(REG_CTRL, 1);
        apb.read(REG_CTRL, value);
        apply_done = tb_cycle;
        if (!value[0] && apply_done < first.t_last_in)
          sb.fail("CTRL.APPLY not pending while a word is open");
      end
    join
    if (apply_done >= first.t_last_in)
      sb.fail($sformatf(
              "APPLY finished at %0d, not before the word's last beat at %0d",
              apply_done,
              first.t_last_in
              ));
    if (second.t_first_in != first.t_last_in + 1) begin
      // A stall between the words lets the APPLY land first: the second word is then a
      // short word of the new profile
      $display(
          "[%0d] profile_rewrite: input stalled between the words, second word takes the new set",
          tb_cycle);
      begin
        int moved[5120];
        foreach (moved[i]) moved[i] = 0;
        for (int j = 0; j < second.n; j++)
        for (int b = 0; b < 10; b++) moved[10*(old_prof.n-1-j)+b] = second.llr[10*(second.n-1-j)+b];
        second.llr = moved;
      end
      second.prof = old_prof;
      second.shape = SHAPE_EARLY_LAST;
      second.shape_beats = ceil4(second.n);
      second.n = old_prof.n;
      second.k = old_prof.k;
      stim.predict(second);
    end
    wait_apply();
    $display(
        "[%0d] profile_rewrite: first word last beat %0d, second word first beat %0d, irq for APPLIED at %0d",
        tb_cycle, first.t_last_in, second.t_first_in, applied_at);
    apb.write(REG_IRQ_ENABLE, 0);
    apb.write(REG_IRQ_STATUS, 32'hFF);
    stim.prof[0] = old_prof;
    drain(20000);

    // Old profile back, threshold check on fresh words
    words.delete();
    for (int i = 0; i < 4; i++) words.push_back(random_word(rng.range(0, 3), 0));
    send_all(words);
    drain(20000);
  endtask

  // Reset in mid-traffic, then an access on every port in the first cycle after it
  task automatic reset_in_traffic(int reset_after, brc_ready_e ready_mode);
    brc_word words[$];
    brc_word first;
    int lost;
    int value;
    bit error;

    for (int i = 0; i < 24; i++) words.push_back(random_word(rng.range(0, 31), 0));
    out.set_mode(ready_mode, 60);
    det.gap_percent = 0;
    sending = 1;
    fork
      begin
        send_all(words);
        sending = 0;
      end
      begin
        wait_cycles(reset_after);
        @(posedge clk);
        #(HALF_PERIOD / 2);
        rst_n = 1'b0;
        det.abort = 1;
      end
    join_any
    wait (rst_n == 1'b0);
    wait_cycles(4);
    wait (sending == 0);
    lost = sb.flush();
    stim.reset_profiles();
    $display("[%0d] reset asserted in traffic; %0d accepted words dropped", tb_cycle, lost);

    // Release at a falling edge with every port busy
    first = random_word(rng.range(0, 31), 0);
    @(negedge clk);
    rst_n = 1'b1;
    det.abort = 0;
    out.set_mode(READY_TOGGLE);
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
        check_reset_profiles();
      end
    join
    $display("[%0d] first word after reset accepted at cycle %0d", tb_cycle, first.t_first_in);
  endtask

  task automatic test_reset_mid();
    brc_word words[$];
    reset_in_traffic(rng.range(300, 900), READY_ALWAYS);
    drain(20000);
    reset_in_traffic(rng.range(1500, 2500), READY_RANDOM);
    drain(20000);

    // Traffic again
    for (int i = 0; i < 24; i++) words.push_back(random_word(rng.range(0, 31), 0));
    out.set_mode(READY_ALWAYS);
    $display("[%0d] reset_mid: traffic after the resets", tb_cycle);
    send_all(words);
    drain(20000);
  endtask

  // Output stalls fill the store and hold the input
  task automatic test_backpressure();
    brc_word words[$];
    longint stalls_before;
    for (int i = 0; i < 150; i++) words.push_back(random_word(rng.range(0, 7), 0));
    sb.check_deadline = 0;
    det.gap_percent = 0;
    stalls_before = det.stall_cycles;
    fork
      send_all(words);
      begin
        out.set_mode(READY_STALLS, 200, 1500);
        wait_cycles(6000);
        $display("[%0d] backpressure: tready held low", tb_cycle);
        out.set_mode(READY_RANDOM, 0);
        wait_cycles(12000);
        $display("[%0d] backpressure: tready random", tb_cycle);
        out.set_mode(READY_RANDOM, 30);
        wait_cycles(6000);
        out.set_mode(READY_ALWAYS);
      end
    join
    drain(60000);
    $display("backpressure: input stall cycles %0d, output stall cycles %0d",
             det.stall_cycles - stalls_before, out.stalled_cycles);
    if (det.stall_cycles == stalls_before)
      sb.fail("store never filled: no input stall under a long output stall");
  endtask

  // ------------------------------------------------------------------------
  // Deadline, record, interrupt and counter scenarios

  // Interrupt output edges; irq_o changes at the edge before the one that samples it
  longint irq_rose_at = -1;
  longint irq_fell_at = -1;
  logic   irq_seen = 1'b0;
  always @(posedge clk) begin
    if (irq === 1'b1 && irq_seen !== 1'b1) irq_rose_at = tb_cycle - 1;
    if (irq !== 1'b1 && irq_seen === 1'b1) irq_fell_at = tb_cycle - 1;
    irq_seen = irq;
  end

  // Record FIFO as the specification describes it
  brc_word rec_model[$];
  int rec_model_dropped = 0;

  function automatic void model_push(brc_word w);
    if (rec_model.size() >= REC_DEPTH) begin
      if (rec_model_dropped < 65535) rec_model_dropped++;
    end else begin
      rec_model.push_back(w);
    end
  endfunction

  function automatic void model_pop();
    if (rec_model.size() > 0) void'(rec_model.pop_front());
  endfunction

  // Push and pop in one cycle: a FIFO full at the start drops the push, an empty one ignores
  // the pop
  function automatic void model_push_pop(brc_word w);
    bit full;
    full = rec_model.size() >= REC_DEPTH;
    model_pop();
    if (full) begin
      if (rec_model_dropped < 65535) rec_model_dropped++;
    end else begin
      rec_model.push_back(w);
    end
  endfunction

  function automatic bit makes_record(brc_word w);
    return w.exp_outcome == OUTCOME_UNCORRECTABLE || w.exp_reason != REASON_NONE;
  endfunction

  // Push the records of finished words in the order their slots were freed
  function automatic void model_push_done(brc_word words[$]);
    brc_word ordered[$];
    foreach (words[i])
    if (makes_record(words[i]) && words[i].t_last_out >= 0) ordered.push_back(words[i]);
    ordered.sort(w) with (w.t_last_out);
    foreach (ordered[i]) model_push(ordered[i]);
  endfunction

  // Wait for the rising edge with the given number
  task automatic wait_edge(longint target);
    do @(posedge clk); while (tb_cycle < target);
  endtask

  // Place an APB write so that its access phase ends at the given edge
  task automatic write_at(longint target, int addr, int data);
    if (tb_cycle > target - 3)
      sb.fail($sformatf("testbench: write to 0x%03h for edge %0d placed too late", addr, target));
    wait_edge(target - 2);
    apb.write(addr, data);
    if (apb.last_access != target)
      sb.fail($sformatf(
              "testbench: write to 0x%03h ended at edge %0d, not %0d", addr, apb.last_access, target
              ));
  endtask

  // Place an APB read so that its setup phase ends at the given edge
  task automatic read_at(longint target, int addr, output int data);
    wait_edge(target - 1);
    apb.read(addr, data);
    if (apb.last_access != target + 1)
      sb.fail(
          $sformatf(
          "testbench: read of 0x%03h set up at edge %0d, not %0d", addr, apb.last_access - 1, target
          ));
  endtask

  // Wait until every accepted word has left
  task automatic wait_idle(int extra = 8);
    longint start;
    start = tb_cycle;
    while (sb.outstanding() > 0 && tb_cycle - start < 20000) @(posedge clk);
    if (sb.outstanding() > 0) sb.report_pending();
    wait_cycles(extra);
  endtask

  // Profile on the hard path only, so that a failed word is never admitted
  task automatic hard_profile(int profile, int n, int k, int deadline, int guard, bit parity,
                              bit enable = 1);
    brc_tb_profile_t prof;
    prof = stim.prof[0];
    prof.n = n;
    prof.k = k;
    prof.deadline = deadline;
    prof.guard = guard;
    prof.soft_en = 0;
    prof.out_parity = parity;
    prof.enable = enable;
    program_profile(profile, prof);
  endtask

  // Word that fails the hard verdict (not admitted)
  function automatic brc_word failing_word(int stream, int profile);
    brc_word w;
    int parity;
    parity = stim.prof[profile].n - stim.prof[profile].k;
    do begin
      w = make_word(stream, profile, rng.range(parity / 2 + 2, parity), 0);
    end while (w.exp_outcome != OUTCOME_UNCORRECTABLE);
    return w;
  endfunction

  function automatic brc_word early_last_word(int stream, int profile, int beats);
    brc_word w;
    w = stim.new_word(stream, profile);
    w.shape = SHAPE_EARLY_LAST;
    w.shape_beats = beats;
    stim.inject(w, 2, 1);
    stim.predict(w);
    return w;
  endfunction

  function automatic brc_word missing_last_word(int stream, int profile, int extra_beats);
    brc_word w;
    w = stim.new_word(stream, profile);
    w.shape = SHAPE_MISSING_LAST;
    w.shape_beats = extra_beats;
    stim.inject(w, 1, 2);
    stim.predict(w);
    return w;
  endfunction

  // Within the hard decoder's reach, clean a fifth of the time
  function automatic brc_word passing_word(int stream, int profile);
    int parity;
    int erasures;
    parity = stim.prof[profile].n - stim.prof[profile].k;
    if (rng.chance(20)) return make_word(stream, profile, 0, 0);
    erasures = rng.chance(30) ? rng.range(1, parity / 2) : 0;
    return make_word(stream, profile, rng.range(1, (parity - erasures) / 2), erasures);
  endfunction

  function automatic void shuffle_words(ref brc_word words[$]);
    brc_word held;
    int j;
    for (int i = words.size() - 1; i > 0; i--) begin
      j = rng.range(0, i);
      held = words[i];
      words[i] = words[j];
      words[j] = held;
    end
  endfunction

  // Read the head record
  task automatic read_record(output brc_record_t record);
    int data[3];
    logic [95:0] bits;
    for (int j = 0; j < 3; j++) apb.read(REG_REC_DATA0 + 4 * j, data[j]);
    if (data[2][31:RECORD_W-64] != 0)
      sb.fail($sformatf("REC_DATA2 unused bits read 0x%08h", data[2]));
    bits   = {data[2], data[1], data[0]};
    record = bits[RECORD_W-1:0];
  endtask

  // Compare one record with its word
  function automatic void check_record(brc_record_t record, brc_word w);
    int low;
    int high;
    string seen;
    seen = $sformatf(
        "stream %0d tag 0x%04h outcome %0d reason %0d path %b err %0d erasures %0d tv %0d retained %0d latency %0d",
        record.stream,
        record.tag,
        record.outcome,
        record.reason,
        record.path,
        record.err_count,
        record.erasures,
        record.tv_index,
        record.retained,
        record.latency
    );
    if (int'(record.stream) != w.stream || int'(record.tag) != w.tag) begin
      sb.fail($sformatf("record order: head is %s, expected %s", seen, w.describe()));
      return;
    end
    if (record.outcome != w.exp_outcome || record.reason != w.exp_reason || record.path != 2'b00 ||
        int'(record.err_count) != w.exp_err_count || record.tv_index != 0 || record.retained)
      sb.fail($sformatf(
              "%s: record %s, expected outcome %0d reason %0d err %0d",
              w.describe(),
              seen,
              w.exp_outcome,
              w.exp_reason,
              w.exp_err_count
              ));
    if (w.exp_reason != REASON_PROFILE && int'(record.erasures) != w.exp_rho)
      sb.fail($sformatf(
              "%s: record erasures %0d, expected %0d", w.describe(), record.erasures, w.exp_rho));

    // The slot is freed the cycle after the last output beat; without parity output pass 2
    // may still be writing parity rows then, which the hard-path bound covers
    low  = w.latency + 1;
    high = w.prof.out_parity ? low : ((low > HARD_LATENCY_MAX + 1) ? low : HARD_LATENCY_MAX + 1);
    if (int'(record.latency) < low || int'(record.latency) > high)
      sb.fail($sformatf(
              "%s: record latency %0d, expected %0d..%0d (last input %0d, last output %0d)",
              w.describe(),
              record.latency,
              low,
              high,
              w.t_last_in,
              w.t_last_out
              ));
  endfunction

  // Check REC_STATUS against the model, then pop every record and compare it
  task automatic pop_all_records(string where);
    int status;
    brc_record_t record;
    apb.read(REG_REC_STATUS, status);
    if ((status & 'hFF) != rec_model.size() || ((status >> 16) & 'hFFFF) != rec_model_dropped)
      sb.fail($sformatf(
              "%s: REC_STATUS 0x%08h, expected %0d held and %0d dropped",
              where,
              status,
              rec_model.size(),
              rec_model_dropped
              ));
    while (rec_model.size() > 0) begin
      read_record(record);
      check_record(record, rec_model[0]);
      apb.write(REG_REC_POP, 1);
      model_pop();
    end

    // Drain what the model does not hold, so that one miss does not spread to later checks
    apb.read(REG_REC_STATUS, status);
    for (int extra = 0; (status & 'hFF) != 0 && extra < REC_DEPTH; extra++) begin
      read_record(record);
      sb.fail($sformatf(
              "%s: extra record stream %0d tag 0x%04h after the expected ones",
              where,
              record.stream,
              record.tag
              ));
      apb.write(REG_REC_POP, 1);
      apb.read(REG_REC_STATUS, status);
    end
    rec_model_dropped = (status >> 16) & 'hFFFF;
  endtask

  // Send words on the current settings and push their records into the model
  task automatic run_words(brc_word words[$]);
    send_all(words);
    wait_idle();
    model_push_done(words);
  endtask

  // Latency distribution of a run
  task automatic report_distribution(string name, brc_word words[$]);
    int lat_min;
    int lat_max;
    longint total;
    int count;
    int slack_min;
    int bucket;
    int hist[8];
    int edges[8] = '{0, 128, 192, 224, 256, 384, 512, 1024};
    string line;
    lat_min = 1 << 30;
    lat_max = -1;
    slack_min = 1 << 30;
    total = 0;
    count = 0;
    foreach (hist[i]) hist[i] = 0;
    foreach (words[i]) begin
      if (words[i].t_last_out < 0) continue;
      count++;
      total += words[i].latency;
      if (words[i].latency < lat_min) lat_min = words[i].latency;
      if (words[i].latency > lat_max) lat_max = words[i].latency;
      if (words[i].prof.deadline - words[i].latency < slack_min)
        slack_min = words[i].prof.deadline - words[i].latency;
      bucket = 0;
      for (int b = 0; b < 8; b++) if (words[i].latency >= edges[b]) bucket = b;
      hist[bucket]++;
    end
    if (count == 0) return;
    $display("%s: latency over %0d words min %0d mean %0.1f max %0d, least deadline slack %0d",
             name, count, lat_min, real'(total) / count, lat_max, slack_min);
    line = "";
    for (int b = 0; b < 8; b++) begin
      if (b < 7) line = {line, $sformatf(" [%0d,%0d):%0d", edges[b], edges[b+1], hist[b])};
      else line = {line, $sformatf(" [%0d,..):%0d", edges[b], hist[b])};
    end
    $display("%s: histogram%s", name, line);
  endtask

  // Urgency case of each word when it joined its stream
  function automatic void sample_urgency(brc_word words[$]);
    brc_word w;
    brc_word x;
    int shortest;
    int longest;
    bit at_leave;
    bit at_free;
    int urgency_case;
    foreach (words[i]) begin
      w = words[i];
      if (w.t_last_in < 0 || w.t_last_out < 0) continue;
      shortest = 1 << 30;
      longest  = -1;
      at_leave = 0;
      at_free  = 0;
      foreach (words[j]) begin
        x = words[j];
        if (j == i || x.stream != w.stream || x.t_last_in < 0 || x.t_last_in >= w.t_last_in)
          continue;
        if (x.t_last_out == w.t_last_in) at_leave = 1;
        if (x.t_last_out + 1 == w.t_last_in) at_free = 1;
        if (x.t_last_out < w.t_last_in) continue;
        if (x.prof.deadline < shortest) shortest = x.prof.deadline;
        if (x.prof.deadline > longest) longest = x.prof.deadline;
      end
      if (longest < 0) urgency_case = URG_JOIN_EMPTY;
      else if (w.prof.deadline < shortest) urgency_case = URG_SHORT_BEHIND_LONG;
      else if (w.prof.deadline > longest) urgency_case = URG_LONG_BEHIND_SHORT;
      else urgency_case = URG_EQUAL;
      cov.sample_urgency(urgency_case);
      if (at_leave) cov.sample_urgency(URG_JOIN_AT_LEAVE);
      if (at_free) cov.sample_urgency(URG_JOIN_AT_FREE);
    end
  endfunction

  // One seeded run over 32 evenly interleaved streams with about 5% hard failures
  task automatic deadline_run(string name, int count, bit check_deadline, brc_ready_e ready,
                              int ready_percent);
    brc_word words[$];
    brc_word round[$];
    longint stalls_before;
    longint start;
    int failed;
    int late;
    int guard;
    int deadline;

    // Guard covers the commit, one word of another stream and the abort; the deadline adds the
    // hard-path latency bound on top of it
    guard = ceil4(458) + 168;
    deadline = check_deadline ? HARD_LATENCY_MAX + guard : 12000;
    hard_profile(0, 458, 410, deadline, guard, 0);

    failed = 0;
    while (words.size() < count) begin
      round.delete();
      for (int s = 0; s < STREAMS; s++) begin
        brc_word w;
        int kind;
        kind = rng.range(0, 99);
        if (kind < 4) begin
          w = make_word(s, 0, rng.range(26, 48), rng.range(0, 2));
        end else if (kind < 5) begin
          w = stim.new_word(s, 0);
          stim.channel(w, MODEL_CHANNEL_BURST, 600, rng.range(300, 500));
          stim.predict(w);
        end else if (kind < 10) begin
          w = stim.new_word(s, 0);
          stim.channel(w, MODEL_CHANNEL_AWGN, 650, 100);
          stim.predict(w);
        end else begin
          w = passing_word(s, 0);
        end
        if (w.exp_outcome == OUTCOME_UNCORRECTABLE) failed++;
        round.push_back(w);
      end
      shuffle_words(round);
      foreach (round[i]) if (words.size() < count) words.push_back(round[i]);
    end
    $display("[%0d] %s: %0d words over 32 streams, %0d fail hard decoding (%0.1f%%), DEADLINE %0d",
             tb_cycle, name, words.size(), failed, 100.0 * failed / words.size(), deadline);

    sb.check_deadline = check_deadline;
    det.gap_percent = 0;
    det.random_tail_user = 1;
    out.set_mode(ready, ready_percent);
    wait_input_ready();
    stalls_before = det.stall_cycles;
    start = tb_cycle;
    send_all(words);
    $display("[%0d] %s: input done after %0d cycles", tb_cycle, name, tb_cycle - start);
    out.set_mode(READY_ALWAYS);
    drain(100000);

    late = 0;
    foreach (words[i])
      if (words[i].t_last_out >= 0 && words[i].latency > words[i].prof.deadline) late++;
    report_distribution(name, words);
    $display("%s: input stall cycles %0d, words past their deadline %0d, output stall cycles %0d",
             name, det.stall_cycles - stalls_before, late, out.stalled_cycles);
    sb.check_deadline = 1;
  endtask

  task automatic test_deadline5();
    max_cycles = 2000000;
    deadline_run("deadline5", 2000, 1, READY_ALWAYS, 100);
  endtask

  task automatic test_deadline5_ready70();
    max_cycles = 2000000;
    deadline_run("deadline5_ready70", 2000, 0, READY_RANDOM, 70);
  endtask

  // Completion records: fill, drop, pop, then pops that meet pushes
  task automatic test_records();
    brc_word words[$];
    brc_word calibration;
    int status;
    int latency;
    int fills[3] = '{0, 1, REC_DEPTH};

    // Parity output frees a slot exactly one cycle after the last output beat
    hard_profile(0, 458, 410, 12000, 600, 1);
    hard_profile(1, 458, 410, 12000, 600, 1, 0);
    det.gap_percent = 10;
    out.set_mode(READY_ALWAYS);

    // Twenty failed words among passing ones, nothing popped
    for (int i = 0; i < 13; i++) words.push_back(failing_word(rng.range(0, 31), 0));
    for (int i = 0; i < 2; i++)
      words.push_back(early_last_word(rng.range(0, 31), 0, rng.range(1, 100)));
    words.push_back(missing_last_word(rng.range(0, 31), 0, 2));
    for (int i = 0; i < 2; i++)
      words.push_back(make_word(rng.range(0, 31), 0, 0, rng.range(49, 60)));
    for (int i = 0; i < 2; i++) words.push_back(make_word(rng.range(0, 31), 1, 0, 0));
    for (int i = 0; i < 10; i++) words.push_back(passing_word(rng.range(0, 31), 0));
    shuffle_words(words);
    $display("[%0d] records: %0d words, 20 of them failing, no pops", tb_cycle, words.size());
    run_words(words);
    cov.sample_records(rec_model_dropped > 0);
    apb.read(REG_IRQ_STATUS, status);
    if (!status[IRQ_REC_AVAIL] || status[IRQ_REC_DROP] != (rec_model_dropped > 0))
      sb.fail($sformatf(
              "IRQ_STATUS 0x%02h with %0d records held and %0d dropped",
              status,
              rec_model.size(),
              rec_model_dropped
              ));

    // REC_AVAIL is a level and ignores W1C
    apb.write(REG_IRQ_STATUS, (1 << IRQ_REC_DROP) | (1 << IRQ_REC_AVAIL));
    apb.read(REG_IRQ_STATUS, status);
    if (!status[IRQ_REC_AVAIL] || status[IRQ_REC_DROP])
      sb.fail($sformatf("IRQ_STATUS 0x%02h after W1C of REC_DROP and REC_AVAIL", status));
    $display("[%0d] records: %0d held, %0d dropped, popping", tb_cycle, rec_model.size(),
             rec_model_dropped);
    pop_all_records("after fill");

    // Empty FIFO reads zero and ignores a pop
    begin
      int data;
      for (int j = 0; j < 3; j++) begin
        apb.read(REG_REC_DATA0 + 4 * j, data);
        if (data != 0) sb.fail($sformatf("REC_DATA%0d reads 0x%08h with the FIFO empty", j, data));
      end
      apb.write(REG_REC_POP, 32'hFFFF_FFFF);
      apb.read(REG_REC_STATUS, status);
      if (status != rec_model_dropped << 16)
        sb.fail($sformatf("REC_STATUS 0x%08h after a pop of the empty FIFO", status));
      apb.read(REG_IRQ_STATUS, status);
      if (status[IRQ_REC_AVAIL]) sb.fail("REC_AVAIL set with the FIFO empty");
    end

    // Push edge from the level interrupt: the slot is freed one cycle after the last output
    // beat, the record lands two cycles later and irq_o follows one cycle after that
    det.gap_percent = 0;
    apb.write(REG_IRQ_ENABLE, 1 << IRQ_REC_AVAIL);
    irq_rose_at = -1;
    calibration = failing_word(3, 0);
    run_words('{calibration});
    latency = calibration.latency;
    if (irq_rose_at != calibration.t_last_out + 2 + REC_PUSH_AFTER_FREE)
      sb.fail($sformatf(
              "record push: irq_o rose at %0d, expected %0d (last output beat %0d)",
              irq_rose_at,
              calibration.t_last_out + 2 + REC_PUSH_AFTER_FREE,
              calibration.t_last_out
              ));
    $display("[%0d] records: latency %0d, last output beat %0d, irq_o rose at %0d", tb_cycle,
             latency, calibration.t_last_out, irq_rose_at);
    pop_all_records("calibration");
    apb.write(REG_IRQ_ENABLE, 0);

    // A pop placed around the push of one failing word, with the FIFO empty, partly filled
    // and full
    foreach (fills[f]) begin
      for (int offset = -2; offset <= 2; offset++) begin
        brc_word fill_words[$];
        brc_word race;
        longint  push_edge;
        longint  pop_edge;
        for (int i = 0; i < fills[f]; i++) fill_words.push_back(failing_word(rng.range(0, 31), 0));
        if (fill_words.size() > 0) run_words(fill_words);
        race = failing_word(rng.range(0, 31), 0);
        fork
          det.send(race);
          begin
            while (race.t_last_in < 0) @(posedge clk);
            write_at(race.t_last_in + latency + 1 + REC_PUSH_AFTER_FREE + offset, REG_REC_POP, 1);
          end
        join
        wait_idle();
        pop_edge  = apb.last_access;
        push_edge = race.t_last_out + 1 + REC_PUSH_AFTER_FREE;
        if (pop_edge < push_edge) begin
          model_pop();
          model_push(race);
        end else if (pop_edge == push_edge) begin
          model_push_pop(race);
          cov.sample_race(
              fills[f] == 0 ? RACE_POP_PUSH_EMPTY :
                          (fills[f] == REC_DEPTH ? RACE_POP_PUSH_FULL : RACE_POP_PUSH));
        end else begin
          model_push(race);
          model_pop();
        end
        $display("[%0d] records: %0d held, pop at %0d, push at %0d: model holds %0d, %0d dropped",
                 tb_cycle, fills[f], pop_edge, push_edge, rec_model.size(), rec_model_dropped);
        pop_all_records(
            $sformatf("pop %0d cycles from a push into %0d held", pop_edge - push_edge, fills[f]));
      end
    end
    cov.sample_records(rec_model_dropped > 0);
  endtask

  // Reset, with an APB transfer whose setup phase is the first cycle after reset. The reset
  // synchronizer holds pready low until the transfer's fourth edge.
  task automatic reset_with_access(bit write, int addr, int wdata, output int rdata);
    int waited;
    @(negedge clk);
    rst_n = 1'b0;
    det.abort = 1;
    wait_cycles(8);
    void'(sb.flush());
    stim.reset_profiles();
    rec_model.delete();
    rec_model_dropped = 0;
    @(negedge clk);
    rst_n = 1'b1;
    det.abort = 0;
    apb_if.psel = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite = write;
    apb_if.paddr = APB_ADDR_W'(addr);
    apb_if.pwdata = write ? wdata : 0;
    apb_if.pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb_if.penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!apb_if.pready && waited < 50);
    rdata = int'(apb_if.prdata);
    if (!apb_if.pready || waited + 1 != RESET_APB_DONE_EDGE)
      sb.fail($sformatf(
              "apb: first access after reset completed at edge %0d, expected %0d",
              waited + 1,
              RESET_APB_DONE_EDGE
              ));
    if (apb_if.pslverr) sb.fail("apb: first access after reset got pslverr");
    @(negedge clk);
    apb.idle();
    $display("[%0d] reset released with a %s of 0x%03h in its first cycle", tb_cycle,
             write ? "write" : "read", addr);
  endtask

  // Check irq_o against IRQ_STATUS and IRQ_ENABLE
  task automatic check_irq_level(string where);
    int status;
    int enable;
    apb.read(REG_IRQ_STATUS, status);
    apb.read(REG_IRQ_ENABLE, enable);
    wait_cycles(2);
    if (irq !== ((status & enable & 'hFF) != 0))
      sb.fail(
          $sformatf(
          "%s: irq_o %b with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", where, irq, status, enable));
  endtask

  task automatic expect_status(int expected, string where);
    int status;
    apb.read(REG_IRQ_STATUS, status);
    if (status != expected)
      sb.fail($sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h", where, status, expected));
  endtask

  // W1C of one source placed around its set; the set edge comes from irq_o
  task automatic w1c_race(int source, brc_word race, int set_delay, int offset,
                          output longint set_edge);
    longint clear_edge;
    int status;
    bit expected;
    apb.write(REG_IRQ_ENABLE, 1 << source);
    apb.write(REG_IRQ_STATUS, 1 << source);
    wait_cycles(3);
    irq_rose_at = -1;
    irq_fell_at = -1;
    fork
      det.send(race);
      begin
        while (race.t_last_in < 0) @(posedge clk);
        write_at(race.t_last_in + set_delay + offset, REG_IRQ_STATUS, 1 << source);
      end
    join
    wait_idle();
    clear_edge = apb.last_access;
    set_edge   = irq_rose_at - 1;
    expected   = clear_edge <= set_edge;
    apb.read(REG_IRQ_STATUS, status);
    if (irq_rose_at < 0) sb.fail($sformatf("irq source %0d: irq_o never rose", source));
    else if (status[source] != expected)
      sb.fail($sformatf(
              "irq source %0d: set at %0d, W1C at %0d: bit reads %0d, expected %0d",
              source,
              set_edge,
              clear_edge,
              status[source],
              expected
              ));
    if (irq_rose_at >= 0 && clear_edge == set_edge) cov.sample_race(RACE_W1C_SET);
    $display("[%0d] irq source %0d: set at %0d, W1C at %0d, bit %0d", tb_cycle, source, set_edge,
             clear_edge, status[source]);
  endtask

  task automatic test_irq();
    int value;
    longint target;
    longint set_edge;
    brc_word w;
    brc_word words[$];
    int latency;
    int set_delay;
    int pending_sources[3] = '{IRQ_REC_AVAIL, IRQ_LENGTH, IRQ_UNCORRECTABLE};
    int race_sources[2] = '{IRQ_UNCORRECTABLE, IRQ_LENGTH};

    // APPLIED set, then a reset with a read of IRQ_STATUS in its first cycle
    apb.write(REG_CTRL, 1);
    wait_apply();
    expect_status(1 << IRQ_APPLIED, "after APPLY");
    reset_with_access(0, REG_IRQ_STATUS, 0, value);
    if (value != 0)
      sb.fail($sformatf("IRQ_STATUS reads 0x%02h in the first cycle after reset", value));
    reset_with_access(1, REG_IRQ_ENABLE, 1 << IRQ_APPLIED, value);
    apb.read(REG_IRQ_ENABLE, value);
    if (value != 1 << IRQ_APPLIED)
      sb.fail($sformatf("IRQ_ENABLE written in the first cycle after reset reads 0x%02h", value));
    expect_status(0, "after reset");
    check_irq_level("after reset");
    show_identity();
    check_reset_profiles();

    // APPLIED with idle inputs takes effect the cycle after the write, irq_o one cycle later
    irq_rose_at = -1;
    apb.write(REG_CTRL, 1);
    target = apb.last_access;
    wait_cycles(6);
    if (irq_rose_at != target + 2)
      sb.fail($sformatf(
              "APPLIED: CTRL written at %0d, irq_o rose at %0d, expected %0d",
              target,
              irq_rose_at,
              target + 2
              ));
    cov.sample_irq(IRQ_APPLIED);

    // Masking and W1C move irq_o one cycle after the write
    irq_fell_at = -1;
    apb.write(REG_IRQ_ENABLE, 0);
    target = apb.last_access;
    wait_cycles(3);
    if (irq_fell_at != target + 1)
      sb.fail($sformatf("IRQ_ENABLE cleared at %0d, irq_o fell at %0d", target, irq_fell_at));
    irq_rose_at = -1;
    apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
    target = apb.last_access;
    wait_cycles(3);
    if (irq_rose_at != target + 1)
      sb.fail($sformatf("IRQ_ENABLE set at %0d, irq_o rose at %0d", target, irq_rose_at));
    apb.write(REG_IRQ_STATUS, 0);
    expect_status(1 << IRQ_APPLIED, "after writing 0 to IRQ_STATUS");
    irq_fell_at = -1;
    apb.write(REG_IRQ_STATUS, 1 << IRQ_APPLIED);
    target = apb.last_access;
    wait_cycles(3);
    if (irq_fell_at != target + 1)
      sb.fail($sformatf("APPLIED cleared at %0d, irq_o fell at %0d", target, irq_fell_at));
    expect_status(0, "after W1C of APPLIED");

    hard_profile(0, 458, 410, 12000, 600, 1);
    apb.write(REG_IRQ_STATUS, 32'hFF);
    apb.write(REG_IRQ_ENABLE, 0);
    det.gap_percent = 0;
    out.set_mode(READY_ALWAYS);

    // Passing words raise nothing
    words.delete();
    for (int i = 0; i < 4; i++) words.push_back(passing_word(rng.range(0, 31), 0));
    run_words(words);
    expect_status(0, "after passing words");

    // A short word: LENGTH, UNCORRECTABLE and the record level
    w = early_last_word(7, 0, 60);
    run_words('{w});
    expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_LENGTH) | (1 << IRQ_UNCORRECTABLE),
                  "after a short word");
    check_irq_level("short word, all masked");
    foreach (pending_sources[i]) begin
      apb.write(REG_IRQ_ENABLE, 1 << pending_sources[i]);
      wait_cycles(2);
      if (irq !== 1'b1)
        sb.fail($sformatf("irq_o low with source %0d pending and enabled", pending_sources[i]));
      cov.sample_irq(pending_sources[i]);
    end
    apb.write(REG_IRQ_ENABLE, (1 << IRQ_APPLIED) | (1 << IRQ_REC_DROP));
    check_irq_level("short word, other sources enabled");
    apb.write(REG_IRQ_STATUS, 32'hFF);
    expect_status(1 << IRQ_REC_AVAIL, "after W1C of every bit");

    // Popping the last record drops the level, and irq_o one cycle later
    apb.write(REG_IRQ_ENABLE, 1 << IRQ_REC_AVAIL);
    begin
      brc_record_t record;
      read_record(record);
      check_record(record, rec_model[0]);
      irq_fell_at = -1;
      apb.write(REG_REC_POP, 1);
      model_pop();
      target = apb.last_access;
      wait_cycles(3);
      if (irq_fell_at != target + 1)
        sb.fail($sformatf("last record popped at %0d, irq_o fell at %0d", target, irq_fell_at));
    end
    expect_status(0, "after popping");

    // A failed word of full length: UNCORRECTABLE without LENGTH
    w = failing_word(8, 0);
    run_words('{w});
    latency = w.latency;
    expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE), "after a failed word");

    // Drops
    words.delete();
    for (int i = 0; i < REC_DEPTH; i++) words.push_back(failing_word(rng.range(0, 31), 0));
    run_words(words);
    expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE) | (1 << IRQ_REC_DROP),
                  "after a drop");
    apb.write(REG_IRQ_ENABLE, 1 << IRQ_REC_DROP);
    wait_cycles(2);
    if (irq !== 1'b1) sb.fail("irq_o low with REC_DROP pending and enabled");
    cov.sample_irq(IRQ_REC_DROP);

    // Set and W1C in one cycle: set wins. REC_DROP is set at the push, with the FIFO still
    // full.
    for (int offset = -2; offset <= 2; offset++) begin
      w = failing_word(rng.range(0, 31), 0);
      w1c_race(IRQ_REC_DROP, w, latency + 1 + REC_PUSH_AFTER_FREE, offset, set_edge);
      if (set_edge != w.t_last_out + 1 + REC_PUSH_AFTER_FREE)
        sb.fail(
            $sformatf(
            "REC_DROP set at %0d, expected %0d", set_edge, w.t_last_out + 1 + REC_PUSH_AFTER_FREE));
      model_push(w);
    end

    // UNCORRECTABLE and LENGTH: their set cycle is measured once, then the W1C sweeps it
    foreach (race_sources[i]) begin
      w = early_last_word(9, 0, 40);
      w1c_race(race_sources[i], w, 40, 0, set_edge);
      model_push(w);
      set_delay = int'(set_edge - w.t_last_in);
      for (int offset = -2; offset <= 2; offset++) begin
        w = early_last_word(9, 0, 40);
        w1c_race(race_sources[i], w, set_delay, offset, set_edge);
        if (set_edge - w.t_last_in != set_delay)
          sb.fail($sformatf(
                  "irq source %0d: set %0d cycles after the last input, not %0d",
                  race_sources[i],
                  set_edge - w.t_last_in,
                  set_delay
                  ));
        model_push(w);
      end
    end
    apb.write(REG_IRQ_ENABLE, 0);
    apb.write(REG_IRQ_STATUS, 32'hFF);
    pop_all_records("end of irq");
  endtask

  // Outcome counters over a mixed run, clear on write, and a clear meeting an increment
  task automatic test_counters();
    brc_word words[$];
    brc_word w;
    int value;
    int kinds[6];
    int first_one;
    int increment_delay;
    longint increment_edge;
    longint clear_edge;

    hard_profile(0, 458, 410, 12000, 600, 0);
    for (int i = 0; i < 150; i++) begin
      int stream;
      stream = rng.range(0, 31);
      case (i % 10)
        0, 1: w = make_word(stream, 0, 0, 0);
        2, 3, 4: w = passing_word(stream, 0);
        5: w = early_last_word(stream, 0, rng.range(1, 114));
        6: w = missing_last_word(stream, 0, rng.range(1, 4));
        7: w = make_word(stream, 1, 2, 0);
        8: w = make_word(stream, 0, rng.range(0, 3), rng.range(49, 80));
        default: w = failing_word(stream, 0);
      endcase
      words.push_back(w);
    end
    shuffle_words(words);
    det.gap_percent = 0;
    det.random_tail_user = 1;
    out.set_mode(READY_ALWAYS);
    $display("[%0d] counters: %0d mixed words", tb_cycle, words.size());
    send_all(words);
    drain(30000);

    // Every counter against the scoreboard
    for (int i = 0; i < COUNTERS; i++) begin
      apb.read(REG_COUNTER + 4 * i, value);
      if (value != sb.tally[i])
        sb.fail($sformatf("counter %0d reads %0d, expected %0d", i, value, sb.tally[i]));
    end
    foreach (kinds[i]) kinds[i] = 0;
    kinds[0] = sb.tally[CNT_HARD_CLEAN];
    kinds[1] = sb.tally[CNT_HARD_CORRECTED];
    kinds[2] = sb.tally[CNT_UNC_LENGTH];
    kinds[3] = sb.tally[CNT_UNC_PROFILE];
    kinds[4] = sb.tally[CNT_UNC_ERASURES];
    kinds[5] = sb.tally[CNT_UNC_NOT_ADMITTED];
    foreach (kinds[i])
      if (kinds[i] == 0) sb.fail($sformatf("counters: outcome kind %0d never occurred", i));
    $display(
        "[%0d] counters: clean %0d corrected %0d length %0d profile %0d erasures %0d not admitted %0d",
        tb_cycle, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4], kinds[5]);

    // No strobes, no clear; any other write clears
    apb.strobe = '0;
    apb.write(REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
    apb.strobe = '1;
    apb.read(REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
    if (value != sb.tally[CNT_HARD_CLEAN])
      sb.fail($sformatf("HARD_CLEAN reads %0d after a write with no strobes", value));
    for (int i = 0; i < COUNTERS; i++) begin
      apb.write(REG_COUNTER + 4 * i, (i % 2) ? 32'hFFFF_FFFF : 32'h0);
      apb.read(REG_COUNTER + 4 * i, value);
      if (value != 0) sb.fail($sformatf("counter %0d reads %0d after a write", i, value));
      sb.tally[i] = 0;
    end

    // Find the increment edge of HARD_CLEAN: a read returns the count as it was during its
    // setup cycle
    w = make_word(2, 0, 0, 0);
    fork
      send_all('{w});
      begin
        while (w.t_last_in < 0) @(posedge clk);
        do
        apb.read(REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
        while (value == 0 && tb_cycle < w.t_last_in + 2000);
      end
    join
    wait_idle();
    first_one = int'(apb.last_access - 1 - w.t_last_in);
    increment_delay = -1;
    for (int r = first_one - 4; r <= first_one; r++) begin
      apb.write(REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
      w = make_word(2, 0, 0, 0);
      fork
        send_all('{w});
        begin
          while (w.t_last_in < 0) @(posedge clk);
          read_at(w.t_last_in + r, REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
        end
      join
      wait_idle();
      if (value != 0 && increment_delay < 0) increment_delay = r - 1;
    end
    $display("[%0d] counters: HARD_CLEAN counts %0d cycles after the last input beat", tb_cycle,
             increment_delay);
    if (increment_delay < 0) sb.fail("counters: increment edge not found");

    // Clear placed around the increment; a clear in the same cycle leaves 1
    for (int offset = -2; offset <= 2 && increment_delay >= 0; offset++) begin
      apb.write(REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
      w = make_word(2, 0, 0, 0);
      fork
        send_all('{w});
        begin
          while (w.t_last_in < 0) @(posedge clk);
          write_at(w.t_last_in + increment_delay + offset, REG_COUNTER + 4 * CNT_HARD_CLEAN, 0);
        end
      join
      wait_idle();
      clear_edge = apb.last_access;
      increment_edge = w.t_last_in + increment_delay;
      apb.read(REG_COUNTER + 4 * CNT_HARD_CLEAN, value);
      if (value != ((clear_edge <= increment_edge) ? 1 : 0))
        sb.fail($sformatf(
                "counters: clear at %0d, increment at %0d: HARD_CLEAN reads %0d, expected %0d",
                clear_edge,
                increment_edge,
                value,
                (clear_edge <= increment_edge) ? 1 : 0
                ));
      if (clear_edge == increment_edge) cov.sample_race(RACE_CLEAR_INCREMENT);
      $display("[%0d] counters: clear %0d cycles from the increment, HARD_CLEAN %0d", tb_cycle,
               clear_edge - increment_edge, value);
    end
    for (int i = 0; i < COUNTERS; i++) begin
      apb.write(REG_COUNTER + 4 * i, 0);
      sb.tally[i] = 0;
    end
  endtask

  // Streams that queue long-deadline words ahead of a short-deadline one, among busy streams
  task automatic test_mixed_deadline();
    brc_word words[$];
    brc_word w;
    int target;
    int profile;
    longint stalls_before;

    // Long and short deadlines at two code sizes; the short ones sit at the specification's
    // lower limit of hard-path latency plus guard
    hard_profile(0, 458, 410, 12000, 600, 0);
    hard_profile(1, 458, 410, HARD_LATENCY_MAX + ceil4(458) + 168, ceil4(458) + 168, 0);
    hard_profile(2, 200, 152, 9000, 600, 0);
    hard_profile(3, 200, 152, HARD_LATENCY_MAX + ceil4(200) + 168, ceil4(200) + 168, 0);

    // Each target stream sends a burst of long-deadline words and then a short-deadline one,
    // back to back, so that the short word joins while the long ones are still inside
    target = 0;
    while (words.size() < 600) begin
      int run;
      run = rng.range(1, 4);
      for (int j = 0; j <= run; j++) begin
        if (j < run) profile = rng.chance(70) ? 0 : 2;
        else profile = rng.chance(60) ? 1 : 3;
        w = rng.chance(5) ? failing_word(target, profile) : passing_word(target, profile);
        words.push_back(w);
      end
      target = (target + 1) % 4;

      // Busy streams in between
      for (int j = rng.range(1, 6); j > 0; j--) begin
        profile = rng.chance(85) ? (rng.chance(60) ? 0 : 2) : (rng.chance(50) ? 1 : 3);
        w = rng.chance(5) ? failing_word(rng.range(4, 31), profile) :
            passing_word(rng.range(4, 31), profile);
        words.push_back(w);
      end
    end
    det.gap_percent = 0;
    det.random_tail_user = 1;
    out.set_mode(READY_ALWAYS);
    sb.check_deadline = 1;
    stalls_before = det.stall_cycles;
    $display("[%0d] mixed_deadline: %0d words, streams 0 to 3 put short deadlines behind long ones",
             tb_cycle, words.size());
    send_all(words);
    drain(30000);
    sample_urgency(words);
    report_distribution("mixed_deadline", words);
    for (int p = 0; p < PROFILES; p++) begin
      brc_word of_profile[$];
      foreach (words[i]) if (words[i].profile == p) of_profile.push_back(words[i]);
      report_distribution($sformatf(
                          "mixed_deadline profile %0d (deadline %0d)", p, stim.prof[p].deadline),
                          of_profile);
    end
    $display("mixed_deadline: input stall cycles %0d", det.stall_cycles - stalls_before);
  endtask

  // A one-word stream gets its next word while the first is released and freed
  task automatic test_same_cycle_release();
    int sizes[2][2] = '{'{458, 410}, '{40, 20}};
    brc_word first;
    brc_word second;
    brc_word words[$];
    int latency;
    int beats;
    int delta;
    int hit_before;
    int hit_leave;
    int hit_free;
    int hit_after;

    hard_profile(0, 458, 410, 12000, 600, 0);
    hard_profile(1, 40, 20, 12000, 600, 0);
    det.gap_percent = 0;
    det.random_tail_user = 1;
    out.set_mode(READY_ALWAYS);
    hit_before = 0;
    hit_leave  = 0;
    hit_free   = 0;
    hit_after  = 0;
    for (int p = 0; p < 2; p++) begin
      first = passing_word(5, p);
      send_all('{first});
      wait_idle();
      latency = first.latency;
      beats   = ceil4(sizes[p][0]);
      $display("[%0d] same_cycle_release: (%0d,%0d) latency %0d, %0d input beats", tb_cycle,
               sizes[p][0], sizes[p][1], latency, beats);

      // The second word's last beat sweeps from well before the first word's last output beat
      // to after its slot is freed
      for (int gap = latency - beats - 8; gap <= latency + 4; gap++) begin
        if (gap < 0) continue;
        first  = rng.chance(20) ? failing_word(5, p) : passing_word(5, p);
        second = rng.chance(20) ? failing_word(5, p) : passing_word(5, p);
        send_all('{first});
        wait_cycles(gap);
        send_all('{second});
        wait_idle(2);
        words.push_back(first);
        words.push_back(second);
        delta = int'(second.t_last_in - first.t_last_out);
        if (delta < 0) hit_before++;
        else if (delta == 0) hit_leave++;
        else if (delta == 1) hit_free++;
        else hit_after++;
      end
    end
    sample_urgency(words);
    $display(
        "same_cycle_release: %0d pairs, second word joined before the first left %0d, at its last beat %0d, at its free %0d, later %0d",
        words.size() / 2, hit_before, hit_leave, hit_free, hit_after);
    if (hit_leave == 0 || hit_free == 0)
      sb.fail("same_cycle_release: the sweep missed the release or the free cycle");
  endtask

  // ------------------------------------------------------------------------
  // Test sequence

  // Reset starts high so that its first assertion is an edge
  initial begin
    rst_n = 1'b1;
    s_enc_tvalid = 1'b0;
    s_enc_tdata = '0;
    s_enc_tuser = '0;
    s_enc_tlast = 1'b0;
    m_enc_tready = 1'b0;
    in_if.tvalid = 1'b0;
    in_if.tdata = '0;
    in_if.tuser = '0;
    in_if.tlast = 1'b0;
    out_if.tready = 1'b0;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;
    max_cycles = 400000;

    if (!$value$plusargs("test=%s", test_name)) test_name = "hard_b2b";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    $display("tb_brc_top: test %s seed %0d, P %0d OBUF_SLOTS %0d SOFT_EN %0d COMBINE_EN %0d",
             test_name, seed, P, OBUF_SLOTS, SOFT_EN, COMBINE_EN);

    rng  = new(longint'(seed));
    cov  = new();
    sb   = new(cov);
    stim = new(rng);
    det  = new(in_if, rng, sb);
    out  = new(out_if, rng, sb);
    apb  = new(apb_if, sb);
    fork
      out.drive_ready();
      out.collect();
    join_none

    apply_reset(10);
    show_identity();
    check_reset_profiles();

    case (test_name)
      "hard_b2b": test_hard_b2b(0);
      "hard_parity": test_hard_b2b(1);
      "hard_mix": test_hard_mix();
      "streams32": test_streams32();
      "malformed": test_malformed();
      "verdict_hole": test_verdict_hole();
      "profile_rewrite": test_profile_rewrite();
      "fill_root": test_fill_root();
      "reset_mid": test_reset_mid();
      "backpressure": test_backpressure();
      "deadline5": test_deadline5();
      "deadline5_ready70": test_deadline5_ready70();
      "records": test_records();
      "irq": test_irq();
      "counters": test_counters();
      "mixed_deadline": test_mixed_deadline();
      "same_cycle_release": test_same_cycle_release();
      default: sb.fail($sformatf("no test named %s", test_name));
    endcase

    check_counters();
    cov.report();
    if (sb.compared == 0) sb.fail("no word was checked");
    if (sb.errors == 0) begin
      $display("PASS %s seed %0d: %0d words checked", test_name, seed, sb.compared);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors, %0d words checked", test_name, seed, sb.errors,
               sb.compared);
      $fatal(1, "test failed");
    end
  end

endmodule : tb_brc_top
