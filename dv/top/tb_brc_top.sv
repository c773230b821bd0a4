// Codec top-level testbench

module tb_brc_top;
  import brc_pkg::*;
  import brc_model_pkg::*;
  import brc_tb_pkg::*;

  parameter int P = 8;
  parameter int OBUF_SLOTS = 64;
  parameter bit SOFT_EN = 1'b1;
  parameter bit COMBINE_EN = 1'b1;
  parameter int SOFT_ENGINES = 2;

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
      .COMBINE_EN  (COMBINE_EN),
      .SOFT_ENGINES(SOFT_ENGINES)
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
  brc_adapt adapt;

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

  // Follow the threshold controllers from the ports and the register writes
  always @(posedge clk) begin
    if (adapt != null) begin
      adapt.on_cycle(tb_cycle, rst_n !== 1'b1,
                     apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1 &&
                         apb_if.pwrite === 1'b1 && apb_if.pstrb != '0,
                     int'(apb_if.paddr), int'(apb_if.pwdata),
                     in_if.tvalid === 1'b1 && in_if.tready === 1'b1, in_if.tlast === 1'b1,
                     s_enc_tvalid === 1'b1 && s_enc_tready === 1'b1, s_enc_tlast === 1'b1);
    end
  end

  // Date an APPLY that waits for the output backlog from irq_o, or bound it by a read of CTRL
  // or STATUS that shows it no longer pending
  always @(posedge clk) begin
    if (adapt != null && rst_n === 1'b1) begin
      adapt.on_irq(tb_cycle, irq === 1'b1);
      if (apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1 &&
          apb_if.pwrite === 1'b0 && (int'(apb_if.paddr) & ~3) inside {REG_CTRL, REG_STATUS} &&
          apb_if.prdata[0] === 1'b0)
        adapt.apply_seen_by(tb_cycle);
    end
  end

  // Check outputs low in reset
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_if.pready)
  else $error("pready high during reset");

  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("irq high during reset");

  a_enc_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_enc_tready && !m_enc_tvalid)
  else $error("encoder tready or tvalid high during reset");

  // Encoder scenarios take over the encoder port and its checks
  bit enc_traffic = 1'b0;
  brc_rng enc_rng = null;
  int enc_ready_percent = 100;
  int enc_burst_percent = 0;
  int enc_ready_hold = 0;

  // Check encoder output idles
  always @(posedge clk) begin
    if (rst_n && !enc_traffic && m_enc_tvalid === 1'b1 && sb != null)
      sb.fail("m_enc: tvalid raised with no encoder input");
  end

  // Drive encoder output ready
  always @(negedge clk) begin
    if (!enc_traffic || enc_rng == null) begin
      m_enc_tready <= (rng != null) ? rng.chance(50) : 1'b0;
    end else if (enc_ready_hold > 0) begin
      enc_ready_hold--;
      m_enc_tready <= 1'b0;
    end else if (enc_burst_percent > 0 && enc_rng.chance(enc_burst_percent)) begin
      enc_ready_hold = enc_rng.range(8, 160);
      m_enc_tready <= 1'b0;
    end else begin
      m_enc_tready <= enc_rng.chance(enc_ready_percent);
    end
  end

  // ------------------------------------------------------------------------
  // Scenario start
  //
  // Each scenario waits for the start in a separate process, so that the
  // simulator compiles each one as a separate routine. One routine holding
  // several scenarios takes the C++ compiler many times longer.

  event test_start;
  int   test_claims = 0;
  bit   test_finished = 1'b0;

`define BRC_TB_TEST(name, call) \
  initial begin \
    @(test_start); \
    if (test_name == name) begin \
      test_claims++; \
      call; \
      test_finished = 1'b1; \
    end \
  end

  // ------------------------------------------------------------------------
  // Steps and scenarios

  `include "brc_tb_steps.svh"
  `include "brc_tb_hard_tests.svh"
  `include "brc_tb_event_tests.svh"
  `include "brc_tb_soft_tests.svh"
  `include "brc_tb_chase_tests.svh"
  `include "brc_tb_admit_tests.svh"
  `include "brc_tb_budget_tests.svh"
  `include "brc_tb_deadline_tests.svh"
  `include "brc_tb_dlmix_tests.svh"
  `include "brc_tb_enc_tests.svh"
  `include "brc_tb_combine_tests.svh"
  `include "brc_tb_reg_tests.svh"
  `include "brc_tb_mixed_tests.svh"
  `include "brc_tb_rel_tests.svh"
  `include "brc_tb_adapt_tests.svh"
  `include "brc_tb_engine_tests.svh"
  `include "brc_tb_offer_tests.svh"
  `include "brc_tb_held_tests.svh"
  `include "brc_tb_finish_tests.svh"

  `BRC_TB_TEST("hard_b2b", test_hard_b2b(0))
  `BRC_TB_TEST("hard_parity", test_hard_b2b(1))
  `BRC_TB_TEST("hard_mix", test_hard_mix())
  `BRC_TB_TEST("streams32", test_streams32())
  `BRC_TB_TEST("malformed", test_malformed())
  `BRC_TB_TEST("verdict_hole", test_verdict_hole())
  `BRC_TB_TEST("profile_rewrite", test_profile_rewrite())
  `BRC_TB_TEST("fill_root", test_fill_root())
  `BRC_TB_TEST("reset_mid", test_reset_mid())
  `BRC_TB_TEST("backpressure", test_backpressure())
  `BRC_TB_TEST("deadline5", test_deadline5())
  `BRC_TB_TEST("deadline5_ready70", test_deadline5_ready70())
  `BRC_TB_TEST("records", test_records())
  `BRC_TB_TEST("irq", test_irq())
  `BRC_TB_TEST("counters", test_counters())
  `BRC_TB_TEST("mixed_deadline", test_mixed_deadline())
  `BRC_TB_TEST("same_cycle_release", test_same_cycle_release())
  `BRC_TB_TEST("soft_latency", test_soft_latency())
  `BRC_TB_TEST("soft_interval", test_soft_interval())
  `BRC_TB_TEST("deadline5_soft", test_deadline5_soft())
  `BRC_TB_TEST("chase", test_chase())
  `BRC_TB_TEST("chase_scale", test_chase_scale())
  `BRC_TB_TEST("soft_ties", test_soft_ties())
  `BRC_TB_TEST("soft_erasures", test_soft_erasures())
  `BRC_TB_TEST("soft_expire_iter", test_soft_expire_iter())
  `BRC_TB_TEST("soft_expire_sweep", test_soft_expire_sweep())
  `BRC_TB_TEST("soft_apply", test_soft_apply())
  `BRC_TB_TEST("soft_queue_full", test_soft_queue_full())
  `BRC_TB_TEST("soft_saturate", test_soft_saturate())
  `BRC_TB_TEST("soft_reset_mid", test_soft_reset_mid())
  `BRC_TB_TEST("soft_integrity", test_soft_integrity())
  `BRC_TB_TEST("soft_dr17", test_soft_dr17())
  `BRC_TB_TEST("soft_single_stream", test_soft_single_stream())
  `BRC_TB_TEST("soft_dr20", test_soft_dr20())
  `BRC_TB_TEST("soft_dr20_b", test_soft_dr20_b())
  `BRC_TB_TEST("soft_budget_sweep", test_soft_budget_sweep())
  `BRC_TB_TEST("soft_mixed_profiles", test_soft_mixed_profiles())
  `BRC_TB_TEST("rel_hard_classes", test_rel_hard_classes())
  `BRC_TB_TEST("rel_soft_mix", test_rel_soft_mix())
  `BRC_TB_TEST("rel_events", test_rel_events())
  `BRC_TB_TEST("rel_table_rewrite", test_rel_table_rewrite())
  `BRC_TB_TEST("rel_regs", test_rel_regs())
  `BRC_TB_TEST("adapt_best_min", test_adapt_best_min())
  `BRC_TB_TEST("adapt_best_max", test_adapt_best_max())
  `BRC_TB_TEST("adapt_cliff", test_adapt_cliff())
  `BRC_TB_TEST("adapt_apply_other", test_adapt_apply_other())
  `BRC_TB_TEST("adapt_apply_own", test_adapt_apply_own())
  `BRC_TB_TEST("adapt_bound_irq", test_adapt_bound_irq())
  `BRC_TB_TEST("adapt_empty_range", test_adapt_empty_range())
  `BRC_TB_TEST("adapt_two_profiles", test_adapt_two_profiles())
  `BRC_TB_TEST("adapt_step_apply", test_adapt_step_apply())
  `BRC_TB_TEST("adapt_reset_mid", test_adapt_reset_mid())
  `BRC_TB_TEST("adapt_regs", test_adapt_regs())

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
    $display(
        "tb_brc_top: test %s seed %0d, P %0d OBUF_SLOTS %0d SOFT_EN %0d COMBINE_EN %0d SOFT_ENGINES %0d",
        test_name, seed, P, OBUF_SLOTS, SOFT_EN, COMBINE_EN, SOFT_ENGINES);

    rng = new(longint'(seed));
    cov = new();
    sb = new(cov);
    stim = new(rng);
    stim.soft_build = SOFT_EN;
    det = new(in_if, rng, sb);
    out = new(out_if, rng, sb);
    apb = new(apb_if, sb);
    adapt = new(stim, cov, sb);
    stim.adapt = adapt;
    det.adapt = adapt;
    fork
      out.drive_ready();
      out.collect();
    join_none

    apply_reset(10);
    show_identity();
    check_reset_profiles();

    // Start the test in its group and wait for it to end
    ->test_start;
    @(posedge clk);
    if (test_claims == 0) begin
      sb.fail($sformatf("no test named %s", test_name));
    end else begin
      wait (test_finished);
    end

    check_counters();
    check_adapt_status();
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
