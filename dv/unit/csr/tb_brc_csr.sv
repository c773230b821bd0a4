// Register block testbench

`include "brc_assert.svh"

module tb_brc_csr #(
    parameter bit SOFT_EN      = 1'b1,
    parameter bit COMBINE_EN   = 1'b1,
    parameter int SOFT_ENGINES = 2
);
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_combine_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int REC_DEPTH = 16;
  localparam int COUNTERS = 12;
  localparam int DROP_MAX = 65535;

  // pready rises after the third edge once rst_n rises, so a setup phase in the first cycle
  // sees two wait states
  localparam int RESET_WAITS = 2;
  localparam int WAIT_LIMIT = 16;
  localparam int ILLEGAL_SHAPES = 4;
  localparam int REL_ROUNDS = 20;
  localparam int ADAPT_ROUNDS = 12;
  localparam logic [3:0] TAU_RESET = 4'd2;

  // Cycles from a pending APPLY that lowers DL_min to its effect when the backlog fits: the
  // figures formed, the wait raised and the settle count of the backlog test
  localparam int BACKLOG_SETTLE = 4;
  localparam int APPLY_HOLD = BACKLOG_SETTLE + 4;
  localparam int DL_ROUNDS = 40;

  // Register offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] BUILD = 12'h004;
  localparam logic [11:0] CTRL = 12'h008;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] IRQ_STATUS = 12'h010;
  localparam logic [11:0] IRQ_ENABLE = 12'h014;
  localparam logic [11:0] TIME = 12'h018;
  localparam logic [11:0] REC_STATUS = 12'h020;
  localparam logic [11:0] REC_DATA0 = 12'h024;
  localparam logic [11:0] REC_DATA1 = 12'h028;
  localparam logic [11:0] REC_DATA2 = 12'h02C;
  localparam logic [11:0] REC_POP = 12'h030;
  localparam logic [11:0] ADAPT_STATUS = 12'h040;
  localparam logic [11:0] ADAPT_FAILS = 12'h044;
  localparam logic [11:0] ADAPT_STRIDE = 12'h008;
  localparam logic [11:0] PROF_SHADOW = 12'h100;
  localparam logic [11:0] PROF_ACTIVE = 12'h180;
  localparam logic [11:0] PROF_STRIDE = 12'h020;
  localparam logic [11:0] COUNTER0 = 12'h200;
  localparam logic [11:0] SLOT_STATE = 12'h300;
  localparam logic [11:0] SLOT_TAG = 12'h304;
  localparam logic [11:0] SLOT_ARM = 12'h308;
  localparam logic [11:0] SLOT_FREE = 12'h30C;
  localparam logic [11:0] SLOT_STRIDE = 12'h010;

  // Profile register indices
  localparam int PREG_CODE = 0;
  localparam int PREG_SOFT = 1;
  localparam int PREG_DEADLINE = 2;
  localparam int PREG_GUARD = 3;
  localparam int PREG_BUDGET = 4;
  localparam int PREG_FLAGS = 5;
  localparam int PREG_REL = 6;
  localparam int PREG_ADAPT = 7;
  localparam int PREGS = 8;

  // Expected reset values
  localparam logic [31:0] ID_VALUE = 32'h4252_0103;
  localparam int ENGINES_PRESENT = SOFT_EN ? SOFT_ENGINES : 0;
  localparam logic [31:0] BUILD_VALUE = 32'h0000_0408 | (32'(SOFT_EN) << 16)
      | (32'(COMBINE_EN) << 17) | (32'(ENGINES_PRESENT) << 18);
  localparam logic [31:0] BUILD_DEFAULT = 32'h000B_0408;
  localparam logic [31:0] PROF_RESET[PREGS] = '{
      32'h019A_01CA,
      32'h0078_B20A,
      32'h0000_2EE0,
      32'h0000_0258,
      32'h0000_1B58,
      32'h0000_0000,
      32'hBA98_FEDC,
      32'h02F0_0260
  };
  localparam logic [31:0] PROF_MASK[PREGS] = '{
      32'h03FF_03FF,
      32'h00FF_FF0F,
      32'h000F_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_000F,
      32'hFFFF_FFFF,
      32'hFFFF_07F1
  };
  localparam logic [31:0] ADAPT_STATUS_RESET = 32'h0000_0012;
  localparam logic [31:0] FLAGS_RESET0 = 32'h0000_0003;

  // Flags that an APPLY copies in this build
  localparam logic [31:0] FLAGS_KEPT = 32'h0000_0009 | (32'(SOFT_EN) << 1) | (32'(COMBINE_EN) << 2);

  // Counter indices
  localparam int CNT_HARD_CLEAN = 0;
  localparam int CNT_HARD_CORRECTED = 1;
  localparam int CNT_SOFT_CORRECTED = 2;
  localparam int CNT_UNC_LENGTH = 3;
  localparam int CNT_COMBINED = 10;
  localparam int CNT_COMBINE_MISMATCH = 11;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     dut_rst_n;
  logic                                     psel;
  logic                                     penable;
  logic                                     pwrite;
  logic              [      APB_ADDR_W-1:0] paddr;
  logic              [      APB_DATA_W-1:0] pwdata;
  logic              [    APB_DATA_W/8-1:0] pstrb;
  logic              [                 2:0] pprot;
  logic              [      APB_DATA_W-1:0] prdata;
  logic                                     pready;
  logic                                     pslverr;
  brc_profile_t      [        PROFILES-1:0] profiles;
  logic                                     dec_boundary;
  logic                                     enc_boundary;
  logic                                     record_valid;
  brc_record_t                              record;
  brc_final_evt_t                           final_evt;
  brc_slot_status_t  [   COMBINE_SLOTS-1:0] slot_status;
  brc_slot_cmd_t                            slot_cmd;
  logic                                     combine_mismatch;
  logic              [SOFT_ENGINES_MAX-1:0] engine_busy;
  brc_slot_cmd_t                            cmd_seen         [       $];
  logic                                     irq;
  time_t                                    time_now;
  logic              [      DEADLINE_W-1:0] dl_min;
  backlog_t                                 backlog_limit;
  logic                                     backlog_wait;
  logic                                     backlog_fits;

  // Threshold controllers as the register block sees them
  brc_adapt_cfg_t                           adapt_cfg        [PROFILES];
  logic                                     adapt_restart    [PROFILES];
  logic              [                 3:0] adapt_restart_tau[PROFILES];
  logic              [                 3:0] stub_tau         [PROFILES];
  brc_adapt_status_t                        stub_fields      [PROFILES];
  brc_adapt_status_t                        adapt_status     [PROFILES];
  logic                                     adapt_bound      [PROFILES];
  logic                                     step_valid       [PROFILES];
  logic              [                 3:0] step_tau         [PROFILES];
  logic                                     restart_last     [PROFILES];

  // Restarts seen, each with its threshold and configuration
  typedef struct {
    int             profile;
    logic [3:0]     tau;
    brc_adapt_cfg_t cfg;
  } restart_t;
  restart_t           restarts_seen [$];

  int unsigned        errors;
  int unsigned        checks;
  int unsigned        cycle;
  int unsigned        seed;
  logic        [31:0] value;
  logic               err;
  int unsigned        waits;
  bit                 waits_allowed;

  // Release the block from reset as the top level does
  brc_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(dut_rst_n)
  );

  brc_csr #(
      .P           (8),
      .OBUF_SLOTS  (64),
      .SOFT_EN     (SOFT_EN),
      .COMBINE_EN  (COMBINE_EN),
      .SOFT_ENGINES(SOFT_ENGINES)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (dut_rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .profiles_o         (profiles),
      .time_o             (time_now),
      .dec_boundary_i     (dec_boundary),
      .enc_boundary_i     (enc_boundary),
      .record_valid_i     (record_valid),
      .record_i           (record),
      .final_evt_i        (final_evt),
      .slot_status_i      (slot_status),
      .slot_cmd_o         (slot_cmd),
      .combine_mismatch_i (combine_mismatch),
      .engine_busy_i      (engine_busy),
      .dl_min_o           (dl_min),
      .backlog_limit_o    (backlog_limit),
      .backlog_wait_o     (backlog_wait),
      .backlog_fits_i     (backlog_fits),
      .adapt_cfg_o        (adapt_cfg),
      .adapt_restart_o    (adapt_restart),
      .adapt_restart_tau_o(adapt_restart_tau),
      .adapt_tau_i        (stub_tau),
      .adapt_status_i     (adapt_status),
      .adapt_bound_i      (adapt_bound),
      .irq_o              (irq)
  );

  // Stand-in for the controllers: a restart loads its threshold at the clock edge and wins over a
  // step that the testbench requests in the same cycle. The other status fields are driven by the
  // testbench. A restart is logged with the configuration of the next cycle, the one that the
  // APPLY made active.
  always_ff @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      for (int p = 0; p < PROFILES; p++) stub_tau[p] <= TAU_RESET;
    end else begin
      for (int p = 0; p < PROFILES; p++) begin
        if (adapt_restart[p]) stub_tau[p] <= adapt_restart_tau[p];
        else if (step_valid[p]) stub_tau[p] <= step_tau[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      adapt_status[p]     = stub_fields[p];
      adapt_status[p].tau = stub_tau[p];
    end
  end

  logic [3:0] restart_tau_last[PROFILES];

  always @(posedge clk) begin
    for (int p = 0; p < PROFILES; p++) begin
      if (dut_rst_n && restart_last[p]) begin
        restarts_seen.push_back('{profile: p, tau: restart_tau_last[p], cfg: adapt_cfg[p]});
      end
      restart_last[p] <= dut_rst_n && adapt_restart[p];
      restart_tau_last[p] <= adapt_restart_tau[p];
    end
  end

  // Cycles at which the backlog limit and DL_min last changed, seen mid-cycle
  int unsigned        limit_change_cycle;
  int unsigned        dl_min_change_cycle;
  backlog_t           limit_seen;
  logic        [19:0] dl_min_seen;

  always @(negedge clk) begin
    if (backlog_limit !== limit_seen) limit_change_cycle <= cycle;
    if (dl_min !== dl_min_seen) dl_min_change_cycle <= cycle;
    limit_seen  <= backlog_limit;
    dl_min_seen <= dl_min;
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Collect slot commands as the combine unit would see them
  always @(posedge clk) begin
    if (dut_rst_n && slot_cmd.valid) cmd_seen.push_back(slot_cmd);
  end

  // Outputs stay quiet while the block is in reset. The clock's first fall at time zero comes
  // before any reset edge, so it is skipped.
  always @(negedge clk) begin
    if ($time > 0 && !dut_rst_n && (pready || irq)) begin
      $display("ERROR pready or irq high in reset");
      errors++;
    end
  end

  // Compare and count
  task automatic check(input string what, input logic [31:0] got, input logic [31:0] want);
    checks++;
    if (got !== want) begin
      $display("ERROR %s: got 0x%08h, want 0x%08h", what, got, want);
      errors++;
    end
  endtask

  // Start a transfer with its setup phase
  task automatic apb_setup(input logic [11:0] addr, input logic write, input logic [31:0] data,
                           input logic [3:0] strb);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= strb;
    pprot   <= 3'($urandom_range(0, 7));
  endtask

  // Run the access phase, wait for pready and collect the response
  task automatic apb_access(output logic [31:0] data, output logic error);
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    #1;
    while (!pready && waits < WAIT_LIMIT) begin
      @(negedge clk);
      waits++;
      #1;
    end
    if (waits > 0 && !waits_allowed) begin
      $display("ERROR %0d wait states at 0x%03h", waits, paddr);
      errors++;
    end
    if (!pready) begin
      $display("ERROR no pready at 0x%03h", paddr);
      errors++;
    end
    data  = prdata;
    error = pslverr;
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write_strb(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic error);
    logic [31:0] unused_data;
    @(negedge clk);
    apb_setup(addr, 1'b1, data, strb);
    apb_access(unused_data, error);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic error;
    apb_write_strb(addr, data, 4'hF, error);
    if (error) begin
      $display("ERROR pslverr on write to 0x%03h", addr);
      errors++;
    end
  endtask

  task automatic apb_read_err(input logic [11:0] addr, output logic [31:0] data,
                              output logic error);
    @(negedge clk);
    apb_setup(addr, 1'b0, $urandom, 4'h0);
    apb_access(data, error);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_read_err(addr, data, error);
    if (error) begin
      $display("ERROR pslverr on read of 0x%03h", addr);
      errors++;
    end
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want);
    logic [31:0] data;
    apb_read(addr, data);
    check($sformatf("read 0x%03h", addr), data, want);
  endtask

  function automatic logic [11:0] prof_addr(input logic [11:0] base, input int p, input int r);
    return base + 12'(p) * PROF_STRIDE + 12'(4 * r);
  endfunction

  // One final event, one cycle
  task automatic send_final(input brc_outcome_e outcome, input brc_reason_e reason,
                            input logic soft_dec, input logic combined);
    @(negedge clk);
    final_evt.valid         <= 1'b1;
    final_evt.outcome       <= outcome;
    final_evt.reason        <= reason;
    final_evt.path.soft_dec <= soft_dec;
    final_evt.path.combined <= combined;
    @(negedge clk);
    final_evt <= '0;
  endtask

  // Record with every field distinct
  function automatic brc_record_t make_record(input int unsigned index);
    brc_record_t rec;
    rec.stream        = 5'(index * 7 + 3);
    rec.tag           = 16'(16'hA000 + index * 97);
    rec.outcome       = (index % 2 == 0) ? OUTCOME_UNCORRECTABLE : OUTCOME_CORRECTED;
    rec.reason        = brc_reason_e'(3'(index % 8));
    rec.path.soft_dec = index[0];
    rec.path.combined = index[1];
    rec.err_count     = 7'(index * 5 + 1);
    rec.erasures      = 10'(index * 33 + 2);
    rec.tv_index      = 10'(1023 - index * 11);
    rec.retain_slot   = 2'(index);
    rec.retained      = index[2];
    rec.latency       = 16'(16'hF00D + index * 1234);
    rec.margin        = 6'(index * 13 + 5);
    rec.soft_engine   = (ENGINES_PRESENT > 1) && index[0] && !index[2];
    return rec;
  endfunction

  // Record words as laid out field by field in the specification
  function automatic logic [95:0] record_words(input brc_record_t rec);
    logic [95:0] words;
    words = '0;
    words[4:0] = rec.stream;
    words[20:5] = rec.tag;
    words[22:21] = rec.outcome;
    words[25:23] = rec.reason;
    words[26] = rec.path.soft_dec;
    words[27] = rec.path.combined;
    words[34:28] = rec.err_count;
    words[44:35] = rec.erasures;
    words[54:45] = rec.tv_index;
    words[56:55] = rec.retain_slot;
    words[57] = rec.retained;
    words[73:58] = rec.latency;
    words[79:74] = rec.margin;
    words[80] = rec.soft_engine;
    return words;
  endfunction

  task automatic push_record(input brc_record_t rec);
    @(negedge clk);
    record_valid <= 1'b1;
    record       <= rec;
    @(negedge clk);
    record_valid <= 1'b0;
  endtask

  task automatic expect_head(input brc_record_t rec);
    logic [95:0] words;
    words = record_words(rec);
    expect_reg(REC_DATA0, words[31:0]);
    expect_reg(REC_DATA1, words[63:32]);
    expect_reg(REC_DATA2, words[95:64]);
  endtask

  // Reset, then wait until pready can rise
  task automatic do_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (RESET_WAITS + 1) @(negedge clk);
  endtask

  // Reset values of every register
  task automatic check_reset_values();
    logic         [31:0] time_a;
    logic         [31:0] time_b;
    brc_profile_t        active0;
    expect_reg(ID, ID_VALUE);
    expect_reg(BUILD, BUILD_VALUE);
    if (SOFT_EN && COMBINE_EN && SOFT_ENGINES == 2) begin
      check("BUILD of the default build", BUILD_VALUE, BUILD_DEFAULT);
    end
    expect_reg(CTRL, 32'h0);
    expect_reg(STATUS, 32'h0);
    expect_reg(IRQ_STATUS, 32'h0);
    expect_reg(REC_STATUS, 32'h0);
    expect_reg(REC_DATA0, 32'h0);
    expect_reg(REC_DATA1, 32'h0);
    expect_reg(REC_DATA2, 32'h0);
    expect_reg(REC_POP, 32'h0);
    for (int p = 0; p < PROFILES; p++) begin
      for (int r = 0; r < PREGS; r++) begin
        logic [31:0] want;
        want = (r == PREG_FLAGS && p == 0) ? FLAGS_RESET0 : PROF_RESET[r];
        expect_reg(prof_addr(PROF_SHADOW, p, r), want);
        expect_reg(prof_addr(PROF_ACTIVE, p, r), (r == PREG_FLAGS) ? (want & FLAGS_KEPT) : want);
      end
    end
    for (int i = 0; i < COUNTERS; i++) begin
      expect_reg(COUNTER0 + 12'(4 * i), 32'h0);
    end
    for (int p = 0; p < PROFILES; p++) begin
      expect_reg(ADAPT_STATUS + 12'(p) * ADAPT_STRIDE, ADAPT_STATUS_RESET);
      expect_reg(ADAPT_FAILS + 12'(p) * ADAPT_STRIDE, 32'h0);
      check($sformatf("profile %0d controller configuration", p), 32'(adapt_cfg[p] == ADAPT_RESET),
            32'h1);
    end

    // Back-to-back reads are three cycles apart
    apb_read(TIME, time_a);
    apb_read(TIME, time_b);
    check("TIME advance", time_b - time_a, 32'd3);
    check("TIME width", time_b & 32'hFF00_0000, 32'h0);

    // TIME reads the count that the block exports
    @(negedge clk);
    apb_setup(TIME, 1'b0, 32'h0, 4'h0);
    time_a = 32'(time_now);
    apb_access(time_b, err);
    check("TIME equals time_o", time_b, time_a);

    // Shortest deadline and backlog limit of the reset set: (458, 410), DEADLINE 12,000 and
    // EXPIRE_GUARD 600 enabled in profile 0 only
    check("DL_min at reset", 32'(dl_min), 32'd12000);
    check("backlog limit at reset", 32'(backlog_limit), 32'(12000 - 103 - 600 - BACKLOG_MARGIN));
    check("backlog wait at reset", 32'(backlog_wait), 32'h0);

    active0 = PROFILE_RESET0;
    active0.soft_en = SOFT_EN;
    check("profile 0 out", 32'(profiles[0] == active0), 32'h1);
    for (int p = 1; p < PROFILES; p++) begin
      check($sformatf("profile %0d out", p), 32'(profiles[p] == PROFILE_RESET_OFF), 32'h1);
    end
    for (int p = 0; p < PROFILES; p++) begin
      check_rel_out(p, PROF_RESET[PREG_SOFT], PROF_RESET[PREG_REL]);
    end
  endtask

  // Compare the table of a profile's snapshot with its PROF_SOFT and PROF_REL words
  task automatic check_rel_out(input int p, input logic [31:0] soft_word,
                               input logic [31:0] rel_word);
    brc_rel_table_t table_out;
    table_out = profiles[p].rel;
    for (int c = 0; c < 4; c++) begin
      check($sformatf("profile %0d REL_KEEP[%0d] out", p, c), 32'(table_out.keep[c]),
            32'(rel_word[4*c+:4]));
      check($sformatf("profile %0d REL_FIX[%0d] out", p, c), 32'(table_out.fix[c]),
            32'(rel_word[16+4*c+:4]));
    end
    check($sformatf("profile %0d REL_SOFT_KEEP out", p), 32'(table_out.soft_keep),
          32'(soft_word[15:12]));
    check($sformatf("profile %0d REL_SOFT_FIX out", p), 32'(table_out.soft_fix),
          32'(soft_word[19:16]));
    check($sformatf("profile %0d UNC_CAP out", p), 32'(table_out.unc_cap), 32'(soft_word[23:20]));
  endtask

  // Write, then read, each with its setup phase in the first cycle after a reset
  task automatic first_cycle_write();
    logic [31:0] data;
    logic        error;
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    waits_allowed = 1'b1;
    apb_setup(IRQ_ENABLE, 1'b1, 32'h0000_00A5, 4'hF);
    apb_access(data, error);
    check("first-cycle write error", 32'(error), 32'h0);
    check("first-cycle write wait states", waits, RESET_WAITS);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    apb_setup(prof_addr(PROF_SHADOW, 0, PREG_CODE), 1'b0, 32'h0, 4'h0);
    apb_access(data, error);
    check("first-cycle read error", 32'(error), 32'h0);
    check("first-cycle read wait states", waits, RESET_WAITS);
    check("first-cycle read data", data, PROF_RESET[PREG_CODE]);
    waits_allowed = 1'b0;
    expect_reg(IRQ_ENABLE, 32'h0);
    apb_write(IRQ_ENABLE, 32'h0000_00A5);
    expect_reg(IRQ_ENABLE, 32'h0000_00A5);
    apb_write(IRQ_ENABLE, 32'h0);
  endtask

  // Reset asserted in the access phase, with the transfer dropped or held through the reset
  task automatic reset_in_access();
    logic [31:0] data;
    logic        error;
    $display("test: reset in the access phase");

    // Dropped write has no effect
    apb_write(IRQ_ENABLE, 32'h0000_0011);
    @(negedge clk);
    apb_setup(IRQ_ENABLE, 1'b1, 32'h0000_00C3, 4'hF);
    @(negedge clk);
    penable <= 1'b1;
    #1;
    rst_n <= 1'b0;
    #1;
    check("pready in reset", 32'(pready), 32'h0);
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    repeat (2) @(negedge clk);
    rst_n <= 1'b1;
    repeat (RESET_WAITS + 1) @(negedge clk);
    expect_reg(IRQ_ENABLE, 32'h0);

    // Held write completes after the reset and takes effect
    @(negedge clk);
    apb_setup(IRQ_ENABLE, 1'b1, 32'h0000_005A, 4'hF);
    @(negedge clk);
    penable <= 1'b1;
    #1;
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    waits_allowed = 1'b1;
    waits = 0;
    #1;
    while (!pready && waits < WAIT_LIMIT) begin
      @(negedge clk);
      waits++;
      #1;
    end
    check("held write wait states", waits, RESET_WAITS + 1);
    check("held write error", 32'(pslverr), 32'h0);
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    waits_allowed = 1'b0;
    expect_reg(IRQ_ENABLE, 32'h0000_005A);

    // Held read returns the value after the reset
    @(negedge clk);
    apb_setup(IRQ_ENABLE, 1'b0, 32'h0, 4'h0);
    @(negedge clk);
    penable <= 1'b1;
    #1;
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    waits = 0;
    #1;
    while (!pready && waits < WAIT_LIMIT) begin
      @(negedge clk);
      waits++;
      #1;
    end
    data  = prdata;
    error = pslverr;
    check("held read wait states", waits, RESET_WAITS + 1);
    check("held read error", 32'(error), 32'h0);
    check("held read data", data, 32'h0);
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic error;
    logic [11:0] unmapped[] = '{
        12'h01C,
        12'h034,
        12'h03C,
        12'h060,
        12'h07C,
        12'h0FC,
        12'h230,
        12'h2FC,
        12'h340,
        12'h3FC,
        12'h400,
        12'h800,
        12'hFFC
    };

    $display("test: access types");

    // Shadow fields keep only their bits
    for (int p = 0; p < PROFILES; p++) begin
      for (int r = 0; r < PREGS; r++) begin
        apb_write(prof_addr(PROF_SHADOW, p, r), 32'hFFFF_FFFF);
        expect_reg(prof_addr(PROF_SHADOW, p, r), PROF_MASK[r]);
        apb_write(prof_addr(PROF_SHADOW, p, r), 32'h0);
        expect_reg(prof_addr(PROF_SHADOW, p, r), 32'h0);
      end
    end
    apb_write(IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(IRQ_ENABLE, 32'h0000_01FF);
    apb_write(IRQ_ENABLE, 32'h0);

    // Writes to read-only registers are ignored without error
    apb_write(ID, 32'h0);
    apb_write(BUILD, 32'h0);
    apb_write(STATUS, 32'hFFFF_FFFF);
    apb_write(REC_STATUS, 32'hFFFF_FFFF);
    apb_write(REC_DATA0, 32'hFFFF_FFFF);
    apb_write(prof_addr(PROF_ACTIVE, 0, PREG_CODE), 32'h0);
    apb_write(prof_addr(PROF_ACTIVE, 0, PREG_FLAGS), 32'h0);
    expect_reg(ID, ID_VALUE);
    expect_reg(BUILD, BUILD_VALUE);
    expect_reg(STATUS, 32'h0);
    expect_reg(REC_STATUS, 32'h0);
    expect_reg(prof_addr(PROF_ACTIVE, 0, PREG_CODE), PROF_RESET[PREG_CODE]);
    expect_reg(prof_addr(PROF_ACTIVE, 0, PREG_FLAGS), FLAGS_RESET0 & FLAGS_KEPT);

    // Unmapped addresses fail, read 0 and change nothing
    $display("test: %0d unmapped addresses", unmapped.size());
    foreach (unmapped[i]) begin
      apb_read_err(unmapped[i], data, error);
      check($sformatf("pslverr read 0x%03h", unmapped[i]), 32'(error), 32'h1);
      check($sformatf("data read 0x%03h", unmapped[i]), data, 32'h0);
      apb_write_strb(unmapped[i], 32'hFFFF_FFFF, 4'hF, error);
      check($sformatf("pslverr write 0x%03h", unmapped[i]), 32'(error), 32'h1);
    end
    expect_reg(prof_addr(PROF_SHADOW, 0, PREG_CODE), 32'h0);
    expect_reg(IRQ_ENABLE, 32'h0);

    // Byte strobes are ignored, all-zero strobes write nothing
    apb_write_strb(IRQ_ENABLE, 32'h0000_0081, 4'b0010, error);
    expect_reg(IRQ_ENABLE, 32'h0000_0081);
    apb_write_strb(IRQ_ENABLE, 32'h0000_0000, 4'b0000, error);
    check("zero strobe error", 32'(error), 32'h0);
    expect_reg(IRQ_ENABLE, 32'h0000_0081);
    apb_write(IRQ_ENABLE, 32'h0);

    // Low address bits are ignored
    expect_reg(ID + 12'h3, ID_VALUE);
  endtask

  task automatic write_profile(input int p, input logic [9:0] n, input logic [9:0] k,
                               input logic [3:0] eta, input logic [3:0] flags);
    apb_write(prof_addr(PROF_SHADOW, p, PREG_CODE), {6'h0, k, 6'h0, n});
    apb_write(prof_addr(PROF_SHADOW, p, PREG_SOFT), {20'h0, 4'h3, 4'h0, eta});
    apb_write(prof_addr(PROF_SHADOW, p, PREG_DEADLINE), 32'h0009_0000 + 32'(p));
    apb_write(prof_addr(PROF_SHADOW, p, PREG_GUARD), 32'h0000_0100 + 32'(p));
    apb_write(prof_addr(PROF_SHADOW, p, PREG_BUDGET), 32'h0000_2000 + 32'(p));
    apb_write(prof_addr(PROF_SHADOW, p, PREG_FLAGS), {28'h0, flags});
  endtask

  task automatic expect_active_matches_shadow(input int p, input logic [3:0] flags_want);
    logic [31:0] data;
    for (int r = 0; r < PREGS; r++) begin
      apb_read(prof_addr(PROF_SHADOW, p, r), data);
      if (r == PREG_FLAGS) data = {28'h0, flags_want} & FLAGS_KEPT;
      expect_reg(prof_addr(PROF_ACTIVE, p, r), data);
    end
  endtask

  task automatic test_apply();
    logic [31:0] data;
    $display("test: APPLY at a boundary and while words are open");

    // Restore reset shadows for profiles 2 and 3
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    for (int p = 0; p < PROFILES; p++) begin
      for (int r = 0; r < PREGS; r++) begin
        apb_write(prof_addr(PROF_SHADOW, p, r),
                  (r == PREG_FLAGS && p == 0) ? FLAGS_RESET0 : PROF_RESET[r]);
      end
    end
    write_profile(1, 10'd255, 10'd223, 4'd5, 4'b1011);
    apb_write(CTRL, 32'h1);
    expect_reg(CTRL, 32'h1);
    expect_reg(STATUS, 32'h1);

    // Both inputs must be between words
    repeat (20) @(negedge clk);
    expect_reg(prof_addr(PROF_ACTIVE, 1, PREG_CODE), PROF_RESET[PREG_CODE]);
    dec_boundary <= 1'b1;
    repeat (5) @(negedge clk);
    expect_reg(CTRL, 32'h1);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b1;
    repeat (5) @(negedge clk);
    expect_reg(CTRL, 32'h1);
    expect_reg(IRQ_STATUS, 32'h0);
    dec_boundary <= 1'b1;
    @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    expect_reg(CTRL, 32'h0);
    expect_reg(STATUS, 32'h0);
    expect_active_matches_shadow(1, 4'b1011);
    check("profile 1 out n", 32'(profiles[1].n), 32'd255);
    check("profile 1 out k", 32'(profiles[1].k), 32'd223);
    check("profile 1 out out_parity", 32'(profiles[1].out_parity), 32'h1);
    expect_reg(IRQ_STATUS, 32'h80);
    apb_write(IRQ_STATUS, 32'h80);
    expect_reg(IRQ_STATUS, 32'h0);

    // Illegal profiles, enabled or not, keep their reset fields with ENABLE clear
    write_profile(2, 10'd600, 10'd560, 4'd4, 4'b0011);
    write_profile(3, 10'd100, 10'd30, 4'd4, 4'b0000);
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    expect_reg(STATUS, 32'h2);
    for (int p = 2; p < PROFILES; p++) begin
      for (int r = 0; r < PREGS; r++) begin
        expect_reg(prof_addr(PROF_ACTIVE, p, r), PROF_RESET[r]);
      end
    end

    // A later legal APPLY clears the refusal
    write_profile(2, 10'd204, 10'd188, 4'd6, 4'b0111);
    write_profile(3, 10'd100, 10'd60, 4'd4, 4'b0000);
    apb_write(CTRL, 32'h1);
    @(negedge clk);
    expect_reg(STATUS, 32'h0);
    expect_active_matches_shadow(2, 4'b0111);
    expect_active_matches_shadow(3, 4'b0000);

    // Shadow write and APPLY in the same cycle copy the old shadow
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    apb_write(CTRL, 32'h1);
    @(negedge clk);
    apb_setup(prof_addr(PROF_SHADOW, 2, PREG_BUDGET), 1'b1, 32'h0000_1234, 4'hF);
    @(negedge clk);
    penable      <= 1'b1;
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    psel         <= 1'b0;
    penable      <= 1'b0;
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    expect_reg(prof_addr(PROF_SHADOW, 2, PREG_BUDGET), 32'h0000_1234);
    expect_reg(prof_addr(PROF_ACTIVE, 2, PREG_BUDGET), 32'h0000_2002);
    expect_reg(CTRL, 32'h0);

    // APPLY written in the cycle a pending one fires stays pending
    apb_write(CTRL, 32'h1);
    @(negedge clk);
    apb_setup(CTRL, 1'b1, 32'h1, 4'hF);
    @(negedge clk);
    penable      <= 1'b1;
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    psel         <= 1'b0;
    penable      <= 1'b0;
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    expect_reg(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    expect_reg(CTRL, 32'h0);
    expect_reg(prof_addr(PROF_ACTIVE, 2, PREG_BUDGET), 32'h0000_1234);

    // Writing 0 does not request
    apb_write(CTRL, 32'h0);
    expect_reg(CTRL, 32'h0);
    apb_write(IRQ_STATUS, 32'hFF);
    apb_read(IRQ_STATUS, data);
    check("IRQ after APPLY test", data, 32'h0);
  endtask

  // Apply the shadows and return. The inputs stay between words long enough for an APPLY that
  // lowers DL_min to pass its wait with the backlog fitting.
  task automatic apply_now();
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    repeat (APPLY_HOLD) @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    expect_reg(CTRL, 32'h0);
  endtask

  // Each illegal code shape, enabled and disabled, leaves the active profile as it was
  task automatic test_illegal_profiles();
    int unsigned shape_n[ILLEGAL_SHAPES] = '{600, 0, 8, 8};
    int unsigned shape_k[ILLEGAL_SHAPES] = '{500, 0, 8, 0};
    logic [31:0] previous[PREGS];
    logic [31:0] data;
    $display("test: illegal profiles are refused");
    write_profile(1, 10'd255, 10'd223, 4'd5, 4'b0011);
    apply_now();
    expect_reg(STATUS, 32'h0);
    for (int shape = 0; shape < ILLEGAL_SHAPES; shape++) begin
      for (int enable = 0; enable < 2; enable++) begin
        $display("test: (%0d, %0d) with ENABLE %0d", shape_n[shape], shape_k[shape], enable);

        // Start from a legal enabled profile
        write_profile(1, 10'd255, 10'd223, 4'd5, 4'b0011);
        apply_now();
        for (int r = 0; r < PREGS; r++) apb_read(prof_addr(PROF_ACTIVE, 1, r), previous[r]);
        check("legal start flags", previous[PREG_FLAGS], 32'h3 & FLAGS_KEPT);
        apb_write(IRQ_STATUS, 32'hFF);

        // Refuse the illegal shape
        apb_write(prof_addr(PROF_SHADOW, 1, PREG_CODE), {
                  6'h0, 10'(shape_k[shape]), 6'h0, 10'(shape_n[shape])});
        apb_write(prof_addr(PROF_SHADOW, 1, PREG_FLAGS), {28'h0, 3'b001, 1'(enable)});
        apply_now();
        expect_reg(STATUS, 32'h2);
        expect_reg(IRQ_STATUS, 32'h80);
        for (int r = 0; r < PREGS; r++) begin
          expect_reg(prof_addr(PROF_ACTIVE, 1, r),
                     (r == PREG_FLAGS) ? (previous[r] & ~32'h1) : previous[r]);
        end
        check("refused n out", 32'(profiles[1].n), 32'd255);
        check("refused k out", 32'(profiles[1].k), 32'd223);
        check("refused enable out", 32'(profiles[1].enable), 32'h0);
        check("refused profile legal", 32'(profile_legal(profiles[1])), 32'h1);
        apb_read(prof_addr(PROF_SHADOW, 1, PREG_CODE), data);
        check("refused shadow kept", data, {6'h0, 10'(shape_k[shape]), 6'h0, 10'(shape_n[shape])});
      end
    end

    // Restore profile 1
    for (int r = 0; r < PREGS; r++) apb_write(prof_addr(PROF_SHADOW, 1, r), PROF_RESET[r]);
    apply_now();
    expect_reg(STATUS, 32'h0);
    apb_write(IRQ_STATUS, 32'hFF);
  endtask

  task automatic test_counters();
    logic [31:0] want[COUNTERS];
    $display("test: counters");
    foreach (want[i]) want[i] = 0;

    // One event of each kind
    send_final(OUTCOME_CLEAN, REASON_NONE, 1'b0, 1'b0);
    want[CNT_HARD_CLEAN]++;
    send_final(OUTCOME_CORRECTED, REASON_NONE, 1'b0, 1'b0);
    want[CNT_HARD_CORRECTED]++;
    send_final(OUTCOME_CORRECTED, REASON_NONE, 1'b1, 1'b1);
    want[CNT_SOFT_CORRECTED]++;
    want[CNT_COMBINED]++;
    for (int r = 1; r < 8; r++) begin
      send_final(OUTCOME_UNCORRECTABLE, brc_reason_e'(r), r >= 5, 1'b0);
      want[CNT_UNC_LENGTH+r-1]++;
    end
    send_final(OUTCOME_UNCORRECTABLE, REASON_EXPIRED, 1'b1, 1'b1);
    want[CNT_UNC_LENGTH+6]++;
    want[CNT_COMBINED]++;
    for (int i = 0; i < COUNTERS; i++) begin
      expect_reg(COUNTER0 + 12'(4 * i), want[i]);
    end

    // IRQ sources from the events: length, integrity, uncorrectable, expired
    expect_reg(IRQ_STATUS, 32'h0000_006C);
    apb_write(IRQ_STATUS, 32'hFF);

    // Any write clears one counter
    apb_write(COUNTER0 + 12'(4 * CNT_COMBINED), 32'h1234_5678);
    expect_reg(COUNTER0 + 12'(4 * CNT_COMBINED), 32'h0);
    expect_reg(COUNTER0 + 12'(4 * CNT_HARD_CLEAN), 32'h1);

    // Increment and clear in one cycle leave one
    @(negedge clk);
    apb_setup(COUNTER0 + 12'(4 * CNT_HARD_CLEAN), 1'b1, 32'h0, 4'hF);
    @(negedge clk);
    penable                 <= 1'b1;
    final_evt.valid         <= 1'b1;
    final_evt.outcome       <= OUTCOME_CLEAN;
    final_evt.reason        <= REASON_NONE;
    final_evt.path.soft_dec <= 1'b0;
    final_evt.path.combined <= 1'b0;
    @(negedge clk);
    psel      <= 1'b0;
    penable   <= 1'b0;
    final_evt <= '0;
    expect_reg(COUNTER0 + 12'(4 * CNT_HARD_CLEAN), 32'h1);

    // Saturation near the top
    @(negedge clk);
    force u_dut.u_counters.count_q[CNT_HARD_CORRECTED] = 32'hFFFF_FFFD;
    @(negedge clk);
    release u_dut.u_counters.count_q[CNT_HARD_CORRECTED];
    for (int i = 0; i < 5; i++) begin
      send_final(OUTCOME_CORRECTED, REASON_NONE, 1'b0, 1'b0);
    end
    expect_reg(COUNTER0 + 12'(4 * CNT_HARD_CORRECTED), 32'hFFFF_FFFF);
    apb_write(COUNTER0 + 12'(4 * CNT_HARD_CORRECTED), 32'h0);
    expect_reg(COUNTER0 + 12'(4 * CNT_HARD_CORRECTED), 32'h0);
    apb_write(IRQ_STATUS, 32'hFF);
  endtask

  task automatic test_records();
    brc_record_t recs[$];
    logic [31:0] data;
    $display("test: record FIFO");

    // Fill and read back in order
    for (int i = 0; i < REC_DEPTH; i++) begin
      recs.push_back(make_record(i));
      push_record(recs[i]);
    end
    expect_reg(REC_STATUS, 32'd16);
    expect_reg(IRQ_STATUS, 32'h1);
    expect_head(recs[0]);

    // Push into a full FIFO drops and counts
    push_record(make_record(99));
    expect_reg(REC_STATUS, 32'h0001_0010);
    expect_reg(IRQ_STATUS, 32'h3);

    // Push and pop together on a full FIFO: the push is dropped
    @(negedge clk);
    apb_setup(REC_POP, 1'b1, 32'h0, 4'hF);
    @(negedge clk);
    penable      <= 1'b1;
    record_valid <= 1'b1;
    record       <= make_record(98);
    @(negedge clk);
    psel         <= 1'b0;
    penable      <= 1'b0;
    record_valid <= 1'b0;
    void'(recs.pop_front());
    expect_reg(REC_STATUS, 32'h0002_000F);
    expect_head(recs[0]);

    // Drain, checking every head
    while (recs.size() > 0) begin
      expect_head(recs[0]);
      apb_write(REC_POP, 32'h0);
      void'(recs.pop_front());
    end
    expect_reg(REC_STATUS, 32'h0002_0000);
    expect_reg(REC_DATA0, 32'h0);
    expect_reg(REC_DATA1, 32'h0);
    expect_reg(REC_DATA2, 32'h0);

    // Pop of an empty FIFO does nothing; push and pop together on empty land the push
    apb_write(REC_POP, 32'h0);
    expect_reg(REC_STATUS, 32'h0002_0000);
    @(negedge clk);
    apb_setup(REC_POP, 1'b1, 32'h0, 4'hF);
    @(negedge clk);
    penable      <= 1'b1;
    record_valid <= 1'b1;
    record       <= make_record(42);
    @(negedge clk);
    psel         <= 1'b0;
    penable      <= 1'b0;
    record_valid <= 1'b0;
    expect_reg(REC_STATUS, 32'h0002_0001);
    expect_head(make_record(42));

    // A pop with zero strobes is no write
    apb_write_strb(REC_POP, 32'h0, 4'h0, data[0]);
    expect_reg(REC_STATUS, 32'h0002_0001);
    apb_write(REC_POP, 32'h1);
    expect_reg(REC_STATUS, 32'h0002_0000);

    // Drop count saturates
    $display("test: drop counter saturation");
    for (int i = 0; i < REC_DEPTH; i++) push_record(make_record(i));
    @(negedge clk);
    record_valid <= 1'b1;
    record       <= make_record(7);
    repeat (DROP_MAX + 10) @(negedge clk);
    record_valid <= 1'b0;
    expect_reg(REC_STATUS, 32'hFFFF_0010);
    apb_write(IRQ_STATUS, 32'hFF);
  endtask

  // Reliability fields: shadow writes, APPLY, the snapshot, a refused APPLY and the record margin
  task automatic test_rel();
    logic        [31:0] soft_saved [PROFILES];
    logic        [31:0] rel_saved  [PROFILES];
    logic        [31:0] soft_active[PROFILES];
    logic        [31:0] rel_active [PROFILES];
    logic        [31:0] soft_new   [PROFILES];
    logic        [31:0] rel_new    [PROFILES];
    logic        [31:0] code_saved;
    brc_record_t        rec;
    $display("test: reliability fields");

    // Start from applied shadows
    for (int p = 0; p < PROFILES; p++) begin
      apb_read(prof_addr(PROF_SHADOW, p, PREG_SOFT), soft_saved[p]);
      apb_read(prof_addr(PROF_SHADOW, p, PREG_REL), rel_saved[p]);
      expect_reg(prof_addr(PROF_ACTIVE, p, PREG_SOFT), soft_saved[p]);
      expect_reg(prof_addr(PROF_ACTIVE, p, PREG_REL), rel_saved[p]);
      soft_active[p] = soft_saved[p];
      rel_active[p]  = rel_saved[p];
    end

    // Every field at each value from 0 to 15, then random tables
    for (int round = 0; round < REL_ROUNDS; round++) begin
      for (int p = 0; p < PROFILES; p++) begin
        logic [3:0] keep;
        logic [3:0] fix;
        logic [3:0] cap;
        if (round < 16) begin
          keep       = 4'(round + p);
          fix        = 4'(round + p + 5);
          cap        = 4'(round + p + 11);
          rel_new[p] = {8{4'(round + p)}};
        end else begin
          keep       = 4'($urandom);
          fix        = 4'($urandom);
          cap        = 4'($urandom);
          rel_new[p] = $urandom;
        end
        soft_new[p] = (soft_saved[p] & 32'h0000_0F0F) | {8'h0, cap, fix, keep, 12'h0};

        // Reserved bits are dropped
        apb_write(prof_addr(PROF_SHADOW, p, PREG_SOFT), soft_new[p] | 32'hFF00_00F0);
        apb_write(prof_addr(PROF_SHADOW, p, PREG_REL), rel_new[p]);
      end

      // Shadows read back, active copies and the snapshot wait for APPLY
      for (int p = 0; p < PROFILES; p++) begin
        expect_reg(prof_addr(PROF_SHADOW, p, PREG_SOFT), soft_new[p]);
        expect_reg(prof_addr(PROF_SHADOW, p, PREG_REL), rel_new[p]);
        expect_reg(prof_addr(PROF_ACTIVE, p, PREG_SOFT), soft_active[p]);
        expect_reg(prof_addr(PROF_ACTIVE, p, PREG_REL), rel_active[p]);
        check_rel_out(p, soft_active[p], rel_active[p]);
      end
      apply_now();
      expect_reg(STATUS, 32'h0);
      for (int p = 0; p < PROFILES; p++) begin
        expect_reg(prof_addr(PROF_ACTIVE, p, PREG_SOFT), soft_new[p]);
        expect_reg(prof_addr(PROF_ACTIVE, p, PREG_REL), rel_new[p]);
        check_rel_out(p, soft_new[p], rel_new[p]);
        soft_active[p] = soft_new[p];
        rel_active[p]  = rel_new[p];
      end
    end

    // A refused profile keeps its old table
    $display("test: refused APPLY keeps the reliability table");
    apb_read(prof_addr(PROF_SHADOW, 1, PREG_CODE), code_saved);
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_CODE), {6'h0, 10'd500, 6'h0, 10'd600});
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_SOFT), soft_active[1] ^ 32'h00FF_F000);
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_REL), ~rel_active[1]);
    apply_now();
    expect_reg(STATUS, 32'h2);
    expect_reg(prof_addr(PROF_ACTIVE, 1, PREG_SOFT), soft_active[1]);
    expect_reg(prof_addr(PROF_ACTIVE, 1, PREG_REL), rel_active[1]);
    check_rel_out(1, soft_active[1], rel_active[1]);

    // Restore the shadows
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_CODE), code_saved);
    for (int p = 0; p < PROFILES; p++) begin
      apb_write(prof_addr(PROF_SHADOW, p, PREG_SOFT), soft_saved[p]);
      apb_write(prof_addr(PROF_SHADOW, p, PREG_REL), rel_saved[p]);
    end
    apply_now();
    expect_reg(STATUS, 32'h0);
    for (int p = 0; p < PROFILES; p++) begin
      check_rel_out(p, soft_saved[p], rel_saved[p]);
    end
    apb_write(IRQ_STATUS, 32'hFF);

    // Margin in REC_DATA2 15:10, with bits 31:16 reading 0
    $display("test: record margin in REC_DATA2");
    rec = '1;
    rec.soft_engine = ENGINES_PRESENT > 1;
    push_record(rec);
    expect_reg(REC_DATA0, 32'hFFFF_FFFF);
    expect_reg(REC_DATA1, 32'hFFFF_FFFF);
    expect_reg(REC_DATA2, (ENGINES_PRESENT > 1) ? 32'h0001_FFFF : 32'h0000_FFFF);
    apb_write(REC_POP, 32'h0);
    for (int margin = 0; margin < 64; margin += 9) begin
      rec = '0;
      rec.margin = 6'(margin);
      push_record(rec);
      expect_reg(REC_DATA0, 32'h0);
      expect_reg(REC_DATA1, 32'h0);
      expect_reg(REC_DATA2, 32'(margin) << 10);
      apb_write(REC_POP, 32'h0);
    end
    push_record(make_record(5));
    expect_head(make_record(5));
    apb_write(REC_POP, 32'h0);
    expect_reg(REC_DATA2, 32'h0);
    apb_write(IRQ_STATUS, 32'hFF);
  endtask

  task automatic test_irq();
    logic [31:0] data;
    $display("test: interrupts");

    // REC_AVAIL is a level and W1C leaves it
    apb_write(IRQ_ENABLE, 32'h1);
    @(negedge clk);
    check("irq with records", 32'(irq), 32'h1);
    apb_write(IRQ_STATUS, 32'h1);
    expect_reg(IRQ_STATUS, 32'h1);
    for (int i = 0; i < REC_DEPTH; i++) apb_write(REC_POP, 32'h0);
    expect_reg(IRQ_STATUS, 32'h0);
    @(negedge clk);
    check("irq without records", 32'(irq), 32'h0);

    // Latched source drives irq only when enabled
    send_final(OUTCOME_UNCORRECTABLE, REASON_EXPIRED, 1'b1, 1'b0);
    expect_reg(IRQ_STATUS, 32'h60);
    check("irq masked", 32'(irq), 32'h0);
    apb_write(IRQ_ENABLE, 32'h40);
    @(negedge clk);
    check("irq enabled", 32'(irq), 32'h1);
    apb_write(IRQ_STATUS, 32'h40);
    @(negedge clk);
    check("irq after W1C", 32'(irq), 32'h0);
    expect_reg(IRQ_STATUS, 32'h20);

    // Set and W1C of one bit in one cycle: set wins
    @(negedge clk);
    apb_setup(IRQ_STATUS, 1'b1, 32'h0000_0024, 4'hF);
    @(negedge clk);
    penable                 <= 1'b1;
    final_evt.valid         <= 1'b1;
    final_evt.outcome       <= OUTCOME_UNCORRECTABLE;
    final_evt.reason        <= REASON_LENGTH;
    final_evt.path.soft_dec <= 1'b0;
    final_evt.path.combined <= 1'b0;
    @(negedge clk);
    psel      <= 1'b0;
    penable   <= 1'b0;
    final_evt <= '0;
    expect_reg(IRQ_STATUS, 32'h24);
    apb_write(IRQ_STATUS, 32'hFF);
    expect_reg(IRQ_STATUS, 32'h0);
    apb_write(IRQ_ENABLE, 32'h0);
    apb_read(IRQ_ENABLE, data);
    check("IRQ_ENABLE cleared", data, 32'h0);
  endtask

  // One mismatch event, one cycle
  task automatic pulse_mismatch();
    @(negedge clk);
    combine_mismatch <= 1'b1;
    @(negedge clk);
    combine_mismatch <= 1'b0;
  endtask

  // Slot registers, commands, the mismatch counter and its interrupt
  task automatic test_slots();
    logic [31:0] data;
    logic error;
    $display("test: combine slots (COMBINE_EN %0d)", COMBINE_EN);
    apb_write(IRQ_STATUS, 32'hFF);
    cmd_seen.delete();
    if (!COMBINE_EN) begin
      for (int s = 0; s < COMBINE_SLOTS; s++) begin
        for (int r = 0; r < 4; r++) begin
          apb_read_err(SLOT_STATE + 12'(s) * SLOT_STRIDE + 12'(4 * r), data, error);
          check("slot block read error", 32'(error), 32'h1);
          check("slot block read data", data, 32'h0);
          apb_write_strb(SLOT_STATE + 12'(s) * SLOT_STRIDE + 12'(4 * r), 32'hFFFF_FFFF, 4'hF,
                         error);
          check("slot block write error", 32'(error), 32'h1);
        end
      end
      pulse_mismatch();
      expect_reg(COUNTER0 + 12'(4 * CNT_COMBINE_MISMATCH), 32'h0);
      expect_reg(IRQ_STATUS, 32'h0);
      check("no slot commands", 32'(cmd_seen.size()), 32'h0);
      return;
    end

    // Status fields in their places, for random values
    for (int round = 0; round < 8; round++) begin
      for (int s = 0; s < COMBINE_SLOTS; s++) begin
        slot_status[s] = brc_slot_status_t'($urandom);
      end
      for (int s = 0; s < COMBINE_SLOTS; s++) begin
        brc_slot_status_t st;
        logic [31:0] want;
        st   = slot_status[s];
        want = {st.refused, 22'h0, st.stream, st.profile_id, st.state};
        expect_reg(SLOT_STATE + 12'(s) * SLOT_STRIDE, want);
        expect_reg(SLOT_TAG + 12'(s) * SLOT_STRIDE, {16'h0, st.tag});
        expect_reg(SLOT_ARM + 12'(s) * SLOT_STRIDE, 32'h0);
        expect_reg(SLOT_FREE + 12'(s) * SLOT_STRIDE, 32'h0);
      end
    end
    slot_status = '0;

    // Writes to the status registers are ignored; ARM and FREE pass on once each
    apb_write(SLOT_STATE + SLOT_STRIDE, 32'hFFFF_FFFF);
    apb_write(SLOT_TAG + SLOT_STRIDE, 32'hFFFF_FFFF);
    check("no command from status writes", 32'(cmd_seen.size()), 32'h0);
    for (int s = 0; s < COMBINE_SLOTS; s++) begin
      logic [ 4:0] stream;
      logic [15:0] tag;
      stream = 5'($urandom);
      tag    = 16'($urandom);
      apb_write(SLOT_ARM + 12'(s) * SLOT_STRIDE, {$urandom_range(2047) << 21, stream, tag});
      apb_write(SLOT_FREE + 12'(s) * SLOT_STRIDE, $urandom);
      check("two commands", 32'(cmd_seen.size()), 32'h2);
      if (cmd_seen.size() == 2) begin
        check("ARM op", 32'(cmd_seen[0].op), 32'(SLOT_CMD_ARM));
        check("ARM slot", 32'(cmd_seen[0].slot), 32'(s));
        check("ARM stream", 32'(cmd_seen[0].stream), 32'(stream));
        check("ARM tag", 32'(cmd_seen[0].tag), 32'(tag));
        check("FREE op", 32'(cmd_seen[1].op), 32'(SLOT_CMD_FREE));
        check("FREE slot", 32'(cmd_seen[1].slot), 32'(s));
      end
      cmd_seen.delete();
    end
    apb_write_strb(SLOT_ARM, 32'h1234, 4'h0, error);
    apb_write_strb(SLOT_FREE, 32'h0, 4'h0, error);
    check("no command with zero strobes", 32'(cmd_seen.size()), 32'h0);

    // Mismatch counts and raises IRQ_COMBINE; a clear in the event cycle leaves one
    for (int i = 0; i < 3; i++) pulse_mismatch();
    expect_reg(COUNTER0 + 12'(4 * CNT_COMBINE_MISMATCH), 32'd3);
    expect_reg(IRQ_STATUS, 32'h10);
    apb_write(IRQ_ENABLE, 32'h10);
    @(negedge clk);
    check("irq from a mismatch", 32'(irq), 32'h1);
    @(negedge clk);
    apb_setup(COUNTER0 + 12'(4 * CNT_COMBINE_MISMATCH), 1'b1, 32'h0, 4'hF);
    @(negedge clk);
    penable          <= 1'b1;
    combine_mismatch <= 1'b1;
    @(negedge clk);
    psel             <= 1'b0;
    penable          <= 1'b0;
    combine_mismatch <= 1'b0;
    expect_reg(COUNTER0 + 12'(4 * CNT_COMBINE_MISMATCH), 32'h1);
    apb_write(IRQ_STATUS, 32'h10);
    expect_reg(IRQ_STATUS, 32'h0);
    apb_write(IRQ_ENABLE, 32'h0);
    apb_write(COUNTER0 + 12'(4 * CNT_COMBINE_MISMATCH), 32'h0);
  endtask

  // Controller configuration from a PROF_ADAPT word, field by field
  function automatic brc_adapt_cfg_t adapt_fields(input logic [31:0] word);
    brc_adapt_cfg_t cfg;
    cfg.adapt_en = word[0];
    cfg.win      = word[7:4];
    cfg.probe    = word[10:8];
    cfg.tau_min  = word[19:16];
    cfg.tau_max  = word[23:20];
    cfg.hyst     = word[31:24];
    return cfg;
  endfunction

  function automatic logic [31:0] adapt_word(input logic en, input int win, input int probe,
                                             input int tau_min, input int tau_max, input int hyst);
    return {8'(hyst), 4'(tau_max), 4'(tau_min), 5'h0, 3'(probe), 4'(win), 3'h0, en};
  endfunction

  // Request a controller step that lands at the next clock edge
  task automatic step_at_next_edge(input int p, input logic [3:0] tau);
    step_valid[p] <= 1'b1;
    step_tau[p]   <= tau;
  endtask

  task automatic controller_step(input int p, input logic [3:0] tau);
    @(negedge clk);
    step_at_next_edge(p, tau);
    @(negedge clk);
    step_valid <= '{default: 0};
  endtask

  // The active threshold as ACT_SOFT, ADAPT_STATUS and the snapshot show it
  task automatic expect_thresh(input int p, input logic [3:0] tau);
    logic [31:0] data;
    apb_read(prof_addr(PROF_ACTIVE, p, PREG_SOFT), data);
    check($sformatf("profile %0d ACT_SOFT threshold", p), 32'(data[11:8]), 32'(tau));
    apb_read(ADAPT_STATUS + 12'(p) * ADAPT_STRIDE, data);
    check($sformatf("profile %0d ADAPT_STATUS threshold", p), 32'(data[3:0]), 32'(tau));
    check($sformatf("profile %0d threshold out", p), 32'(profiles[p].erase_thresh), 32'(tau));
  endtask

  // Restarts since the last check, in profile order
  task automatic expect_restarts(input string what, input int profile_list[$],
                                 input logic [3:0] tau_list[$]);
    repeat (2) @(negedge clk);
    check($sformatf("%s: restarts", what), restarts_seen.size(), profile_list.size());
    foreach (profile_list[i]) begin
      if (i < restarts_seen.size()) begin
        brc_adapt_cfg_t want_cfg;
        logic [31:0] word;
        apb_read(prof_addr(PROF_SHADOW, profile_list[i], PREG_ADAPT), word);
        want_cfg = adapt_fields(word);
        check($sformatf("%s: restart %0d profile", what, i), restarts_seen[i].profile,
              profile_list[i]);
        check($sformatf("%s: restart %0d threshold", what, i), 32'(restarts_seen[i].tau),
              32'(tau_list[i]));
        check($sformatf("%s: restart %0d configuration", what, i),
              32'(restarts_seen[i].cfg == want_cfg), 32'h1);
      end
    end
    restarts_seen.delete();
  endtask

  // The controllers see the active configuration outside an APPLY
  task automatic expect_cfg_out();
    logic [31:0] word;
    for (int p = 0; p < PROFILES; p++) begin
      apb_read(prof_addr(PROF_ACTIVE, p, PREG_ADAPT), word);
      check($sformatf("profile %0d configuration out", p), 32'(adapt_cfg[p] == adapt_fields(word)),
            32'h1);
      check($sformatf("profile %0d adaptation in the snapshot", p),
            32'(profiles[p].adapt == adapt_fields(word)), 32'h1);
    end
  endtask

  // Restore every shadow to its reset value and apply, restarting every controller
  task automatic restore_profiles();
    for (int p = 0; p < PROFILES; p++) begin
      for (int r = 0; r < PREGS; r++) begin
        apb_write(prof_addr(PROF_SHADOW, p, r),
                  (r == PREG_FLAGS && p == 0) ? FLAGS_RESET0 : PROF_RESET[r]);
      end
    end
    apply_now();
    expect_reg(STATUS, 32'h0);
    restarts_seen.delete();
  endtask

  // PROF_ADAPT fields, random shadows and the APPLY rule with a reference of its own
  task automatic test_adapt_fields();
    logic [31:0] shadow_soft   [PROFILES];
    logic [31:0] shadow_adapt  [PROFILES];
    logic [31:0] active_adapt  [PROFILES];
    logic [31:0] active_flags  [PROFILES];
    logic [31:0] shadow_flags  [PROFILES];
    logic [ 3:0] tau           [PROFILES];
    logic        marked        [PROFILES];
    int          refusals;
    int          restart_count;
    $display("test: PROF_ADAPT fields and random APPLY rounds");
    restore_profiles();
    for (int p = 0; p < PROFILES; p++) begin
      shadow_soft[p]  = PROF_RESET[PREG_SOFT];
      active_adapt[p] = PROF_RESET[PREG_ADAPT];
      shadow_flags[p] = (p == 0) ? FLAGS_RESET0 : 32'h0;
      active_flags[p] = shadow_flags[p] & FLAGS_KEPT;
      tau[p]          = TAU_RESET;
      marked[p]       = 1'b0;
    end
    refusals = 0;
    restart_count = 0;
    for (int round = 0; round < ADAPT_ROUNDS; round++) begin
      logic           [3:0] candidate;
      logic                 legal;
      int                   want_list   [$];
      logic           [3:0] want_tau    [$];
      logic                 any_refused;
      brc_adapt_cfg_t       cfg;

      // Random fields, often legal; PROF_SOFT is written in some rounds only
      for (int p = 0; p < PROFILES; p++) begin
        int lo;
        int hi;
        if ($urandom_range(3, 0) != 0) begin
          lo = $urandom_range(15, 0);
          hi = ($urandom_range(4, 0) == 0) ? $urandom_range(15, 0) : $urandom_range(15, lo);
          shadow_adapt[p] = adapt_word(
              $urandom_range(
                  1, 0
              ),
              ($urandom_range(
                  5, 0
              ) == 0) ? $urandom_range(
                  15, 11
              ) : $urandom_range(
                  10, 0
              ),
              $urandom_range(
                  7, 0
              ),
              lo,
              hi,
              $urandom_range(
                  255, 0)
          );
          apb_write(prof_addr(PROF_SHADOW, p, PREG_ADAPT), shadow_adapt[p] | 32'h0000_F80E);
          marked[p] = 1'b1;
        end else begin
          apb_read(prof_addr(PROF_SHADOW, p, PREG_ADAPT), shadow_adapt[p]);
        end
        if ($urandom_range(1, 0) != 0) begin
          shadow_soft[p] = (PROF_RESET[PREG_SOFT] & 32'hFFFF_F0FF) |
              (32'($urandom_range(15, 0)) << 8);
          apb_write(prof_addr(PROF_SHADOW, p, PREG_SOFT), shadow_soft[p]);
          marked[p] = 1'b1;
        end
      end

      // Read back, with the active copies and the controllers' view unchanged
      for (int p = 0; p < PROFILES; p++) begin
        expect_reg(prof_addr(PROF_SHADOW, p, PREG_ADAPT), shadow_adapt[p] & PROF_MASK[PREG_ADAPT]);
        expect_reg(prof_addr(PROF_ACTIVE, p, PREG_ADAPT), active_adapt[p]);
        expect_thresh(p, tau[p]);
      end
      expect_cfg_out();

      // Move some unmarked controllers
      for (int p = 0; p < PROFILES; p++) begin
        cfg = adapt_fields(active_adapt[p]);
        if (!marked[p] && ($urandom_range(1, 0) != 0)) begin
          tau[p] = cfg.adapt_en ? 4'($urandom_range(cfg.tau_max, cfg.tau_min)) :
              4'($urandom_range(15, 0));
          controller_step(p, tau[p]);
        end
      end

      // Expected outcome of the APPLY
      any_refused = 1'b0;
      for (int p = 0; p < PROFILES; p++) begin
        cfg = adapt_fields(shadow_adapt[p]);
        candidate = marked[p] ? shadow_soft[p][11:8] : tau[p];
        legal = (cfg.win <= 10) && (cfg.tau_min <= cfg.tau_max)
            && (!cfg.adapt_en || ((candidate >= cfg.tau_min) && (candidate <= cfg.tau_max)));
        if (legal) begin
          active_adapt[p] = shadow_adapt[p] & PROF_MASK[PREG_ADAPT];
          active_flags[p] = shadow_flags[p] & FLAGS_KEPT;
          tau[p] = candidate;
          if (marked[p]) begin
            want_list.push_back(p);
            want_tau.push_back(candidate);
          end
          marked[p] = 1'b0;
        end else begin
          active_flags[p] = active_flags[p] & ~32'h1;
          any_refused = 1'b1;
          refusals++;
        end
      end
      restart_count += want_list.size();
      apply_now();
      expect_reg(STATUS, any_refused ? 32'h2 : 32'h0);
      expect_restarts($sformatf("round %0d", round), want_list, want_tau);
      for (int p = 0; p < PROFILES; p++) begin
        expect_reg(prof_addr(PROF_ACTIVE, p, PREG_ADAPT), active_adapt[p]);
        expect_reg(prof_addr(PROF_ACTIVE, p, PREG_FLAGS), active_flags[p]);
        expect_thresh(p, tau[p]);
      end
      expect_cfg_out();
    end
    $display("test: %0d rounds, %0d refused profiles, %0d restarts", ADAPT_ROUNDS, refusals,
             restart_count);
    if (refusals == 0) begin
      $display("ERROR no refused profile in the random rounds");
      errors++;
    end
    restore_profiles();
    apb_write(IRQ_STATUS, 32'h1FF);
  endtask

  // Marks: which profiles an APPLY restarts
  task automatic test_adapt_marks();
    logic [31:0] word;
    $display("test: APPLY restarts marked profiles only");
    restore_profiles();

    // An unmarked profile keeps its controller's threshold while its other fields are copied
    controller_step(0, 4'd5);
    apb_write(prof_addr(PROF_SHADOW, 0, PREG_DEADLINE), 32'h0000_3456);
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0500);
    apply_now();
    expect_restarts("PROF_SOFT write", '{1}, '{4'd7});
    expect_thresh(0, 4'd5);
    expect_thresh(1, 4'd7);
    expect_reg(prof_addr(PROF_ACTIVE, 0, PREG_DEADLINE), 32'h0000_3456);
    expect_reg(prof_addr(PROF_SHADOW, 0, PREG_SOFT), PROF_RESET[PREG_SOFT]);

    // An APPLY with nothing written restarts nothing
    apply_now();
    expect_restarts("no write", '{}, '{});
    expect_thresh(0, 4'd5);
    expect_thresh(1, 4'd7);

    // A PROF_ADAPT write, even of the same value, restarts with the shadow threshold
    apb_write(prof_addr(PROF_SHADOW, 0, PREG_ADAPT), PROF_RESET[PREG_ADAPT]);
    apply_now();
    expect_restarts("PROF_ADAPT write", '{0}, '{TAU_RESET});
    expect_thresh(0, TAU_RESET);
    expect_thresh(1, 4'd7);

    // Writes with no strobe and writes to the active copy do not mark
    apb_write_strb(prof_addr(PROF_SHADOW, 1, PREG_SOFT), 32'h0, 4'h0, err);
    apb_write(prof_addr(PROF_ACTIVE, 1, PREG_SOFT), 32'h0);
    apb_write(prof_addr(PROF_ACTIVE, 1, PREG_ADAPT), 32'h0);
    apply_now();
    expect_restarts("no marking write", '{}, '{});

    // A write in the APPLY cycle marks for the next APPLY, and this APPLY sees the old shadow
    $display("test: PROF_SOFT and PROF_ADAPT writes in the APPLY cycle");
    controller_step(2, 4'd4);
    apb_write(prof_addr(PROF_SHADOW, 3, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0400);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    apb_write(CTRL, 32'h1);
    @(negedge clk);
    apb_setup(prof_addr(PROF_SHADOW, 2, PREG_SOFT), 1'b1, PROF_RESET[PREG_SOFT] ^ 32'h0000_0B00,
              4'hF);
    @(negedge clk);
    penable      <= 1'b1;
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    psel         <= 1'b0;
    penable      <= 1'b0;
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    expect_reg(CTRL, 32'h0);
    expect_restarts("write in the APPLY cycle", '{3}, '{4'd6});
    expect_thresh(2, 4'd4);
    expect_thresh(3, 4'd6);
    expect_reg(prof_addr(PROF_SHADOW, 2, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0B00);
    apply_now();
    expect_restarts("APPLY after the write", '{2}, '{4'd9});
    expect_thresh(2, 4'd9);

    // A marked profile written again in the APPLY cycle restarts now and at the next APPLY
    apb_write(prof_addr(PROF_SHADOW, 3, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0100);
    apb_write(CTRL, 32'h1);
    @(negedge clk);
    apb_setup(prof_addr(PROF_SHADOW, 3, PREG_ADAPT), 1'b1, adapt_word(1'b0, 3, 1, 1, 12, 5), 4'hF);
    @(negedge clk);
    penable      <= 1'b1;
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    psel         <= 1'b0;
    penable      <= 1'b0;
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    repeat (2) @(negedge clk);
    check("marked profile restarted in the APPLY cycle", restarts_seen.size(), 1);
    if (restarts_seen.size() == 1) begin
      check("restart configuration is the old shadow", 32'(restarts_seen[0].cfg == adapt_fields(
            PROF_RESET[PREG_ADAPT])), 32'h1);
      check("restart threshold", 32'(restarts_seen[0].tau), 32'd3);
    end
    restarts_seen.delete();
    expect_reg(prof_addr(PROF_ACTIVE, 3, PREG_ADAPT), PROF_RESET[PREG_ADAPT]);
    expect_thresh(3, 4'd3);
    apply_now();
    expect_restarts("APPLY after the PROF_ADAPT write", '{3}, '{4'd3});
    expect_reg(prof_addr(PROF_ACTIVE, 3, PREG_ADAPT), adapt_word(1'b0, 3, 1, 1, 12, 5));

    // A step in the APPLY cycle is taken for an unmarked profile and lost for a marked one
    $display("test: controller step in the APPLY cycle");
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0100);
    apb_write(CTRL, 32'h1);
    @(negedge clk);
    step_at_next_edge(0, 4'd8);
    step_at_next_edge(1, 4'd12);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    step_valid   <= '{default: 0};
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    expect_restarts("step in the APPLY cycle", '{1}, '{4'd3});
    expect_thresh(0, 4'd8);
    expect_thresh(1, 4'd3);
    apb_read(prof_addr(PROF_SHADOW, 0, PREG_SOFT), word);
    check("shadow threshold of the stepped profile", 32'(word[11:8]), 32'(TAU_RESET));
    restore_profiles();
    apb_write(IRQ_STATUS, 32'h1FF);
  endtask

  // Refused APPLY: empty range, long window, threshold out of range
  task automatic test_adapt_refused();
    logic  [31:0] previous  [PREGS];
    logic  [31:0] bad_adapt [    3];
    logic  [ 3:0] bad_thresh[    3];
    string        bad_name  [    3];
    $display("test: refused adaptation fields");
    restore_profiles();
    bad_adapt[0]  = adapt_word(1'b0, 6, 2, 9, 3, 2);
    bad_thresh[0] = 4'd2;
    bad_name[0]   = "TAU_MIN above TAU_MAX";
    bad_adapt[1]  = adapt_word(1'b0, 11, 2, 0, 15, 2);
    bad_thresh[1] = 4'd2;
    bad_name[1]   = "WIN 11";
    bad_adapt[2]  = adapt_word(1'b1, 6, 2, 2, 6, 2);
    bad_thresh[2] = 4'd9;
    bad_name[2]   = "threshold above TAU_MAX with ADAPT_EN";

    for (int c = 0; c < 3; c++) begin
      $display("test: refused for %s", bad_name[c]);

      // Start from a legal profile with a moved controller
      apb_write(prof_addr(PROF_SHADOW, 0, PREG_ADAPT), adapt_word(1'b1, 4, 1, 1, 8, 3));
      apb_write(prof_addr(PROF_SHADOW, 0, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0600);
      apply_now();
      expect_reg(STATUS, 32'h0);
      expect_restarts("legal start", '{0}, '{4'd4});
      controller_step(0, 4'd6);
      for (int r = 0; r < PREGS; r++) apb_read(prof_addr(PROF_ACTIVE, 0, r), previous[r]);
      apb_write(IRQ_STATUS, 32'h1FF);

      // Refuse
      apb_write(prof_addr(PROF_SHADOW, 0, PREG_ADAPT), bad_adapt[c]);
      apb_write(prof_addr(PROF_SHADOW, 0, PREG_SOFT),
                (PROF_RESET[PREG_SOFT] & 32'hFFFF_F0FF) | (32'(bad_thresh[c]) << 8));
      apb_write(prof_addr(PROF_SHADOW, 0, PREG_DEADLINE), 32'h0000_7777);
      apply_now();
      expect_reg(STATUS, 32'h2);
      expect_reg(IRQ_STATUS, 32'h80);
      expect_restarts(bad_name[c], '{}, '{});
      for (int r = 0; r < PREGS; r++) begin
        expect_reg(prof_addr(PROF_ACTIVE, 0, r),
                   (r == PREG_FLAGS) ? (previous[r] & ~32'h1) : previous[r]);
      end
      expect_thresh(0, 4'd6);
      check("refused profile legal", 32'(profile_legal(profiles[0])), 32'h1);

      // The mark stays, so a repeated APPLY is refused again and a corrected shadow restarts
      apply_now();
      expect_reg(STATUS, 32'h2);
      expect_restarts("repeated APPLY", '{}, '{});
      expect_thresh(0, 4'd6);
      apb_write(prof_addr(PROF_SHADOW, 0, PREG_DEADLINE), 32'h0000_2EE0);
      apb_write(prof_addr(PROF_SHADOW, 0, PREG_ADAPT), adapt_word(1'b1, 4, 1, 1, 9, 3));
      apply_now();
      expect_reg(STATUS, 32'h0);
      expect_restarts("corrected shadow", '{0}, '{bad_thresh[c]});
      expect_thresh(0, bad_thresh[c]);
      restore_profiles();
    end

    // An unmarked profile is checked with the controller's threshold, and a marked one with the
    // shadow's
    $display("test: legality with the threshold the APPLY makes active, marks kept on refusal");
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_CODE), PROF_RESET[PREG_CODE]);
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_FLAGS), 32'h1);
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_ADAPT), adapt_word(1'b1, 5, 2, 2, 6, 1));
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0600);
    apply_now();
    expect_reg(STATUS, 32'h0);
    expect_restarts("range 2 to 6", '{1}, '{4'd4});
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0B00);
    apply_now();
    expect_reg(STATUS, 32'h2);
    expect_restarts("shadow threshold 9", '{}, '{});
    expect_thresh(1, 4'd4);
    expect_reg(prof_addr(PROF_ACTIVE, 1, PREG_FLAGS), 32'h0);
    apply_now();
    expect_reg(STATUS, 32'h2);
    expect_restarts("still marked with threshold 9", '{}, '{});
    expect_thresh(1, 4'd4);
    expect_reg(prof_addr(PROF_ACTIVE, 1, PREG_FLAGS), 32'h0);
    expect_reg(prof_addr(PROF_SHADOW, 1, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0B00);

    // An unmarked profile is checked with the controller's threshold, here outside the shadow
    // range that a refused APPLY left in place
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0600);
    apply_now();
    expect_reg(STATUS, 32'h0);
    expect_restarts("threshold 4 again", '{1}, '{4'd4});
    controller_step(1, 4'd6);
    apb_write(prof_addr(PROF_SHADOW, 2, PREG_DEADLINE), 32'h0000_2EE1);
    apply_now();
    expect_reg(STATUS, 32'h0);
    expect_restarts("unmarked with threshold 6", '{}, '{});
    expect_thresh(1, 4'd6);
    expect_reg(prof_addr(PROF_ACTIVE, 1, PREG_FLAGS), 32'h1);
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_ADAPT), adapt_word(1'b1, 5, 2, 2, 5, 1));
    apb_write(prof_addr(PROF_SHADOW, 1, PREG_SOFT), PROF_RESET[PREG_SOFT] ^ 32'h0000_0100);
    apply_now();
    expect_reg(STATUS, 32'h0);
    expect_restarts("marked, controller outside the new range", '{1}, '{4'd3});
    expect_thresh(1, 4'd3);
    restore_profiles();
    apb_write(IRQ_STATUS, 32'h1FF);
  endtask

  // ADAPT_STATUS and ADAPT_FAILS fields, and the bound interrupt
  task automatic test_adapt_status();
    logic [31:0] data;
    $display("test: ADAPT_STATUS and ADAPT_FAILS");
    for (int round = 0; round < ADAPT_ROUNDS; round++) begin
      for (int p = 0; p < PROFILES; p++) begin
        stub_fields[p] = brc_adapt_status_t'({$urandom, $urandom});
        if (round == 0) stub_fields[p] = '1;
        controller_step(p, (round == 0) ? 4'hF : 4'($urandom));
      end
      for (int p = 0; p < PROFILES; p++) begin
        brc_adapt_status_t st;
        st = adapt_status[p];
        expect_reg(ADAPT_STATUS + 12'(p) * ADAPT_STRIDE, {
                   5'h0, st.count, 8'h0, st.bound_seen, st.probing, st.at_bound, st.dir_up, st.tau
                   });
        expect_reg(ADAPT_FAILS + 12'(p) * ADAPT_STRIDE, {5'h0, st.last, 5'h0, st.fails});
        expect_thresh(p, st.tau);
      end
    end

    // Writes are ignored without error
    apb_write(ADAPT_STATUS, 32'h0);
    apb_write(ADAPT_FAILS + 3 * ADAPT_STRIDE, 32'h0);
    apb_read(ADAPT_FAILS + 3 * ADAPT_STRIDE, data);
    check("ADAPT_FAILS after a write", data, {
          5'h0, adapt_status[3].last, 5'h0, adapt_status[3].fails});
    stub_reset_fields();
    restore_profiles();

    // Bound pulses set bit 8, and W1C clears it
    $display("test: ADAPT_BOUND interrupt");
    apb_write(IRQ_STATUS, 32'h1FF);
    for (int p = 0; p < PROFILES; p++) begin
      @(negedge clk);
      adapt_bound[p] <= 1'b1;
      @(negedge clk);
      adapt_bound <= '{default: 0};
      expect_reg(IRQ_STATUS, 32'h100);
      check("irq masked", 32'(irq), 32'h0);
      apb_write(IRQ_ENABLE, 32'h100);
      @(negedge clk);
      check("irq from a bound", 32'(irq), 32'h1);
      apb_write(IRQ_STATUS, 32'h0FF);
      expect_reg(IRQ_STATUS, 32'h100);
      apb_write(IRQ_STATUS, 32'h100);
      expect_reg(IRQ_STATUS, 32'h0);
      @(negedge clk);
      check("irq after W1C", 32'(irq), 32'h0);
      apb_write(IRQ_ENABLE, 32'h0);
    end

    // Set and W1C in one cycle: set wins
    @(negedge clk);
    apb_setup(IRQ_STATUS, 1'b1, 32'h0000_0100, 4'hF);
    @(negedge clk);
    penable        <= 1'b1;
    adapt_bound[1] <= 1'b1;
    adapt_bound[3] <= 1'b1;
    @(negedge clk);
    psel        <= 1'b0;
    penable     <= 1'b0;
    adapt_bound <= '{default: 0};
    expect_reg(IRQ_STATUS, 32'h100);
    apb_write(IRQ_STATUS, 32'h1FF);
    expect_reg(IRQ_STATUS, 32'h0);
  endtask

  // Controller status fields as they leave reset
  task automatic stub_reset_fields();
    for (int p = 0; p < PROFILES; p++) begin
      stub_fields[p] = '0;
      stub_fields[p].dir_up = 1'b1;
    end
  endtask

  // STATUS as the engine busy bits make it, absent engines masked
  function automatic logic [31:0] status_word(input logic [1:0] low,
                                              input logic [SOFT_ENGINES_MAX-1:0] busy);
    logic [31:0] word;
    word = {30'h0, low};
    for (int e = 0; e < SOFT_ENGINES_MAX; e++) begin
      word[2+e] = busy[e] && (e < ENGINES_PRESENT);
    end
    return word;
  endfunction

  // Read STATUS with one busy value in the setup phase and another in the access phase
  task automatic read_status_split(input logic [SOFT_ENGINES_MAX-1:0] setup_busy,
                                   input logic [SOFT_ENGINES_MAX-1:0] access_busy,
                                   output logic [31:0] data);
    logic error;
    @(negedge clk);
    apb_setup(STATUS, 1'b0, 32'h0, 4'h0);
    engine_busy <= setup_busy;
    @(negedge clk);
    penable     <= 1'b1;
    engine_busy <= access_busy;
    #1;
    check("STATUS read without wait states", 32'(pready), 32'h1);
    data  = prdata;
    error = pslverr;
    check("STATUS read error", 32'(error), 32'h0);
    @(negedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Engine busy bits in STATUS
  task automatic test_engine_status();
    logic [31:0] data;
    $display("test: engine busy bits in STATUS, engines present: %0d", ENGINES_PRESENT);

    // Each value alone, held over the whole access
    for (int v = 0; v < 2 ** SOFT_ENGINES_MAX; v++) begin
      @(negedge clk);
      engine_busy <= SOFT_ENGINES_MAX'(v);
      expect_reg(STATUS, status_word(2'b00, SOFT_ENGINES_MAX'(v)));
    end

    // The value of the setup phase is returned, not that of the access phase
    for (int a = 0; a < 2 ** SOFT_ENGINES_MAX; a++) begin
      for (int b = 0; b < 2 ** SOFT_ENGINES_MAX; b++) begin
        read_status_split(SOFT_ENGINES_MAX'(a), SOFT_ENGINES_MAX'(b), data);
        check($sformatf("STATUS with busy %0d then %0d", a, b), data, status_word(
              2'b00, SOFT_ENGINES_MAX'(a)));
      end
    end

    // A busy value one cycle before the setup phase is not the one returned
    @(negedge clk);
    engine_busy <= '1;
    read_status_split('0, '1, data);
    check("STATUS after a busy pulse", data, status_word(2'b00, '0));

    // Busy bits beside a pending APPLY, and writes ignored
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    apb_write(CTRL, 32'h1);
    for (int v = 0; v < 2 ** SOFT_ENGINES_MAX; v++) begin
      @(negedge clk);
      engine_busy <= SOFT_ENGINES_MAX'(v);
      apb_write(STATUS, 32'h0);
      expect_reg(STATUS, status_word(2'b01, SOFT_ENGINES_MAX'(v)));
    end
    apply_now();
    @(negedge clk);
    engine_busy <= '0;
    expect_reg(STATUS, 32'h0);
    apb_write(IRQ_STATUS, 32'h1FF);
  endtask

  // STATUS read with its setup phase in the first cycle after a reset. Read data is taken in the
  // last wait state, so the busy value of that cycle is returned.
  task automatic first_cycle_status();
    logic [SOFT_ENGINES_MAX-1:0] want;
    logic [SOFT_ENGINES_MAX-1:0] next;
    $display("test: STATUS read in the first cycle after reset");
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    waits_allowed = 1'b1;
    apb_setup(STATUS, 1'b0, 32'h0, 4'h0);
    want = '1;
    engine_busy <= want;
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    #1;
    while (!pready && waits < WAIT_LIMIT) begin
      next = want + 1'b1;
      engine_busy <= next;
      want = next;
      @(negedge clk);
      waits++;
      #1;
    end
    engine_busy <= ~want;
    check("first-cycle STATUS wait states", waits, RESET_WAITS);
    check("first-cycle STATUS error", 32'(pslverr), 32'h0);
    check("first-cycle STATUS data", prdata, status_word(2'b00, want));
    @(negedge clk);
    psel        <= 1'b0;
    penable     <= 1'b0;
    engine_busy <= '0;
    waits_allowed = 1'b0;
    expect_reg(STATUS, 32'h0);
  endtask

  // Record bit 80, the engine of a soft job, in REC_DATA2 bit 16
  task automatic test_record_engine();
    brc_record_t        rec;
    logic        [31:0] data;
    $display("test: record engine bit in REC_DATA2");
    apb_write(IRQ_STATUS, 32'h1FF);
    for (int e = 0; e < ENGINES_PRESENT; e++) begin
      rec = '0;
      rec.path.soft_dec = 1'b1;
      rec.soft_engine = 1'(e);
      push_record(rec);
      expect_reg(REC_DATA0, 32'h0400_0000);
      expect_reg(REC_DATA1, 32'h0);
      expect_reg(REC_DATA2, 32'(e) << 16);
      apb_write(REC_POP, 32'h0);
    end

    // A hard-path record and a soft one with every other field set
    rec = '0;
    rec.outcome = OUTCOME_UNCORRECTABLE;
    rec.reason = REASON_LENGTH;
    push_record(rec);
    expect_head(rec);
    apb_write(REC_POP, 32'h0);
    rec = '1;
    rec.soft_engine = ENGINES_PRESENT > 1;
    rec.path.soft_dec = 1'b1;
    push_record(rec);
    expect_head(rec);
    apb_read(REC_STATUS, data);
    check("records held", 32'(data[7:0]), 32'h1);
    apb_write(REC_POP, 32'h0);
    expect_reg(REC_DATA2, 32'h0);

    // A record behind others keeps its engine
    for (int i = 0; i < 8; i++) push_record(make_record(i));
    for (int i = 0; i < 8; i++) begin
      expect_head(make_record(i));
      apb_write(REC_POP, 32'h0);
    end
    apb_read(REC_STATUS, data);
    check("records left", 32'(data[7:0]), 32'h0);
    apb_write(IRQ_STATUS, 32'h1FF);
  endtask


  // Profile fields that the shortest deadline depends on, as the testbench programs them
  typedef struct {
    bit enable;
    bit out_parity;
    bit bad_code;
    int n;
    int k;
    int deadline;
    int guard;
  } dl_profile_t;

  dl_profile_t dl_shadow[PROFILES];
  dl_profile_t dl_active[PROFILES];

  function automatic int model_beats(input dl_profile_t profile);
    int symbols;
    symbols = profile.out_parity ? profile.n : profile.k;
    return (symbols + 3) / 4;
  endfunction

  // DL_min: shortest enabled DEADLINE, or the longest of all when none is enabled
  function automatic int model_dl_min(input dl_profile_t set[PROFILES]);
    int shortest;
    int longest;
    bit any;
    shortest = 0;
    longest = 0;
    any = 0;
    foreach (set[p]) begin
      if (set[p].deadline > longest) longest = set[p].deadline;
      if (set[p].enable && (!any || set[p].deadline < shortest)) shortest = set[p].deadline;
      if (set[p].enable) any = 1;
    end
    return any ? shortest : longest;
  endfunction

  function automatic int model_limit(input dl_profile_t set[PROFILES]);
    int out_max;
    int guard_max;
    int limit;
    out_max   = 0;
    guard_max = 0;
    foreach (set[p]) begin
      if (model_beats(set[p]) > out_max) out_max = model_beats(set[p]);
      if (set[p].enable && set[p].guard > guard_max) guard_max = set[p].guard;
    end
    limit = model_dl_min(set) - out_max - guard_max - BACKLOG_MARGIN;
    if (limit < 0) limit = 0;
    if (limit > 2 ** BACKLOG_W - 1) limit = 2 ** BACKLOG_W - 1;
    return limit;
  endfunction

  // The set an APPLY copies: a refused profile keeps its active fields and loses ENABLE
  function automatic void model_applied(output dl_profile_t set[PROFILES]);
    foreach (set[p]) begin
      set[p] = dl_shadow[p].bad_code ? dl_active[p] : dl_shadow[p];
      if (dl_shadow[p].bad_code) set[p].enable = 0;
    end
  endfunction

  // Write the fields of one shadow
  task automatic dl_write(input int p, input dl_profile_t profile);
    int n;
    n = profile.bad_code ? 600 : profile.n;
    apb_write(prof_addr(PROF_SHADOW, p, PREG_CODE), {6'h0, 10'(profile.k), 6'h0, 10'(n)});
    apb_write(prof_addr(PROF_SHADOW, p, PREG_DEADLINE), 32'(profile.deadline));
    apb_write(prof_addr(PROF_SHADOW, p, PREG_GUARD), 32'(profile.guard));
    apb_write(prof_addr(PROF_SHADOW, p, PREG_FLAGS), {
              28'h0, profile.out_parity, 2'b00, profile.enable});
    dl_shadow[p] = profile;
  endtask

  function automatic dl_profile_t dl_profile(input bit enable, input int n, input int k,
                                             input bit out_parity, input int deadline,
                                             input int guard);
    return
    '{
        enable: enable,
        out_parity: out_parity,
        bad_code: 0,
        n: n,
        k: k,
        deadline: deadline,
        guard: guard
    }
    ;
  endfunction

  // Outputs and registers of the active set against the model
  task automatic expect_active_set(input string what);
    int dl_want;
    dl_want = model_dl_min(dl_active);
    @(negedge clk);
    check($sformatf("%s: DL_min", what), 32'(dl_min), 32'(dl_want));
    check($sformatf("%s: backlog limit", what), 32'(backlog_limit), 32'(model_limit(dl_active)));
    check($sformatf("%s: backlog wait", what), 32'(backlog_wait), 32'h0);
    for (int p = 0; p < PROFILES; p++) begin
      int window;
      window = dl_active[p].enable ? dl_active[p].deadline :
          ((dl_active[p].deadline > dl_want) ? dl_active[p].deadline : dl_want);
      check($sformatf("%s: profile %0d window out", what, p), 32'(profiles[p].deadline),
            32'(window));
      check($sformatf("%s: profile %0d enable out", what, p), 32'(profiles[p].enable),
            32'(dl_active[p].enable));
      expect_reg(prof_addr(PROF_ACTIVE, p, PREG_DEADLINE), 32'(dl_active[p].deadline));
    end
  endtask

  // Apply the shadows with the backlog not fitting. An APPLY that lowers DL_min waits with the
  // new limit until the backlog fits, and any other takes effect at the first boundary.
  task automatic dl_apply(input string what);
    dl_profile_t next    [PROFILES];
    bit          lowers;
    bit          refused;
    model_applied(next);
    lowers  = model_dl_min(next) < model_dl_min(dl_active);
    refused = 0;
    foreach (dl_shadow[p]) refused |= dl_shadow[p].bad_code;
    backlog_fits <= 1'b0;
    apb_write(CTRL, 32'h1);
    @(negedge clk);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    if (lowers) begin
      repeat (APPLY_HOLD + 4) @(negedge clk);
      expect_reg(STATUS, 32'h11 | (32'(refused_q_model) << 1));
      expect_reg(CTRL, 32'h1);
      check($sformatf("%s: new limit in the wait", what), 32'(backlog_limit), 32'(model_limit(next
            )));
      check($sformatf("%s: DL_min in the wait", what), 32'(dl_min), 32'(model_dl_min(dl_active)));
      backlog_fits <= 1'b1;
    end
    @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    backlog_fits <= 1'b1;
    foreach (dl_active[p]) dl_active[p] = next[p];
    refused_q_model = refused;
    expect_reg(STATUS, 32'(refused) << 1);
    expect_active_set(what);
  endtask

  bit refused_q_model;

  // DL_min, out_max, G_max, the limit and the windows of directed and random sets
  task automatic test_dl_figures();
    $display("test: shortest deadline, backlog limit and windows");
    restore_profiles();
    refused_q_model = 0;
    for (int p = 0; p < PROFILES; p++) begin
      dl_shadow[p] = dl_profile(p == 0, 458, 410, 0, 12000, 600);
      dl_active[p] = dl_shadow[p];
    end
    expect_active_set("reset set");

    // Shortest of several enabled, with the largest guard and out(w) from different profiles
    $display("test: DL_min of three enabled profiles, out_max with OUT_PARITY");
    dl_write(1, dl_profile(1, 96, 48, 1, 9000, 200));
    dl_write(2, dl_profile(1, 204, 172, 0, 15000, 900));
    dl_write(3, dl_profile(0, 512, 464, 1, 4000, 4000));
    dl_apply("three enabled");

    // A disabled profile with the shortest DEADLINE takes DL_min as its window and adds no guard
    $display("test: disabled profiles take DL_min as their window");
    dl_write(0, dl_profile(0, 458, 410, 0, 12000, 600));
    dl_write(1, dl_profile(0, 96, 48, 0, 2000, 200));
    dl_write(2, dl_profile(1, 204, 172, 0, 15000, 900));
    dl_apply("one enabled");

    // With none enabled, DL_min is the longest DEADLINE and G_max is zero
    $display("test: none enabled");
    dl_write(2, dl_profile(0, 204, 172, 0, 15000, 900));
    dl_apply("none enabled");

    // Floor at zero, and a DL_min above the range of backlog_t saturates
    $display("test: limit floored at zero and saturated");
    dl_write(0, dl_profile(1, 458, 410, 0, 700, 600));
    dl_apply("floor");
    check("floored limit", 32'(backlog_limit), 32'h0);
    dl_write(0, dl_profile(1, 458, 410, 0, 20'hFFFFF, 600));
    dl_write(1, dl_profile(1, 96, 48, 0, 20'hFFFF0, 65535));
    dl_write(2, dl_profile(1, 204, 172, 0, 20'hFFFFE, 0));
    dl_write(3, dl_profile(1, 512, 464, 1, 20'hFFFFF, 100));
    dl_apply("saturation");
    check("saturated limit", 32'(backlog_limit), 32'(2 ** BACKLOG_W - 1));
    dl_write(1, dl_profile(1, 96, 48, 0, 16000 + 65535 + 128 + BACKLOG_MARGIN, 65535));
    dl_write(3, dl_profile(1, 512, 464, 1, 20'hFFFFF, 65535));
    dl_apply("just below saturation");

    // Random sets, some with a refused profile
    $display("test: %0d random sets", DL_ROUNDS);
    for (int round = 0; round < DL_ROUNDS; round++) begin
      for (int p = 0; p < PROFILES; p++) begin
        dl_profile_t profile;
        int          parity;
        parity = $urandom_range(10, 48);
        profile.n = $urandom_range(2 * parity, 512);
        profile.k = profile.n - parity;
        profile.enable = ($urandom_range(0, 2) != 0);
        profile.out_parity = $urandom_range(0, 1);
        profile.bad_code = ($urandom_range(0, 5) == 0);
        profile.deadline = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 2 ** 20 - 1) :
            $urandom_range(300, 30000);
        profile.guard = $urandom_range(0, 2000);
        dl_write(p, profile);
      end
      dl_apply($sformatf("round %0d", round));
    end
    restore_profiles();
    apb_write(IRQ_STATUS, 32'h1FF);
  endtask

  // Cycles from the last change of the backlog limit to the APPLY's effect
  function automatic int settle_seen();
    return int'(dl_min_change_cycle) - int'(limit_change_cycle);
  endfunction

  // The APPLY wait for the output backlog
  task automatic test_backlog_wait();
    dl_profile_t next[PROFILES];
    logic [31:0] data;
    $display("test: APPLY that lowers DL_min waits for the output backlog");
    restore_profiles();
    refused_q_model = 0;
    for (int p = 0; p < PROFILES; p++) begin
      dl_shadow[p] = dl_profile(p == 0, 458, 410, 0, 12000, 600);
      dl_active[p] = dl_shadow[p];
    end
    apb_write(IRQ_STATUS, 32'h1FF);

    // Held while the backlog does not fit, at a boundary and with the new limit
    backlog_fits <= 1'b0;
    dl_write(0, dl_profile(1, 458, 410, 0, 3000, 600));
    model_applied(next);
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    repeat (40) @(negedge clk);
    check("wait raised", 32'(backlog_wait), 32'h1);
    check("limit in the wait", 32'(backlog_limit), 32'(model_limit(next)));
    check("DL_min in the wait", 32'(dl_min), 32'd12000);
    check("window in the wait", 32'(profiles[0].deadline), 32'd12000);
    expect_reg(STATUS, 32'h11);
    expect_reg(CTRL, 32'h1);
    expect_reg(IRQ_STATUS, 32'h0);
    expect_reg(prof_addr(PROF_ACTIVE, 0, PREG_DEADLINE), 32'd12000);

    // Writing 1 to CTRL while pending changes nothing
    apb_write(CTRL, 32'h1);
    expect_reg(STATUS, 32'h11);

    // Backlog fitting between words does not apply it
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    @(negedge clk);
    backlog_fits <= 1'b1;
    repeat (3) @(negedge clk);
    backlog_fits <= 1'b0;
    @(negedge clk);
    check("held in a word", 32'(dl_min), 32'd12000);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    repeat (3) @(negedge clk);
    check("held with the backlog over", 32'(dl_min), 32'd12000);

    // Taken in the cycle in which the backlog fits
    backlog_fits <= 1'b1;
    @(negedge clk);
    check("applied when the backlog fits", 32'(dl_min), 32'd3000);
    check("wait cleared", 32'(backlog_wait), 32'h0);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    foreach (dl_active[p]) dl_active[p] = next[p];
    expect_reg(STATUS, 32'h0);
    expect_reg(IRQ_STATUS, 32'h80);
    apb_write(IRQ_STATUS, 32'h1FF);
    expect_active_set("after the wait");

    // With the backlog fitting throughout, the APPLY waits for the settle count only
    $display("test: settle count of the backlog test");
    dl_write(1, dl_profile(1, 96, 48, 1, 2500, 300));
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    repeat (APPLY_HOLD + 2) @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    model_applied(next);
    foreach (dl_active[p]) dl_active[p] = next[p];
    expect_active_set("settle");
    check("cycles from the new limit to the APPLY", settle_seen() >= BACKLOG_SETTLE + 1, 1);
    check("no longer than the settle count with the backlog fitting",
          settle_seen() <= BACKLOG_SETTLE + 2, 1);

    // A new limit in the wait restarts the count
    $display("test: shadow written in the wait");
    backlog_fits <= 1'b0;
    dl_write(1, dl_profile(1, 96, 48, 1, 2000, 300));
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    repeat (20) @(negedge clk);
    model_applied(next);
    check("first limit in the wait", 32'(backlog_limit), 32'(model_limit(next)));
    dl_write(1, dl_profile(1, 96, 48, 1, 2200, 300));
    backlog_fits <= 1'b1;
    repeat (APPLY_HOLD + 2) @(negedge clk);
    model_applied(next);
    foreach (dl_active[p]) dl_active[p] = next[p];
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    expect_active_set("rewritten in the wait");
    check("cycles from the rewritten limit to the APPLY", settle_seen() >= BACKLOG_SETTLE + 1, 1);

    // A wait ends without the backlog when the shadows no longer lower DL_min
    $display("test: wait dropped by a shadow write");
    backlog_fits <= 1'b0;
    dl_write(1, dl_profile(1, 96, 48, 1, 1500, 300));
    apb_write(CTRL, 32'h1);
    repeat (10) @(negedge clk);
    expect_reg(STATUS, 32'h11);
    dl_write(1, dl_profile(1, 96, 48, 1, 2600, 300));
    repeat (4) @(negedge clk);
    expect_reg(STATUS, 32'h01);
    check("limit of the active set again", 32'(backlog_limit), 32'(model_limit(dl_active)));
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    model_applied(next);
    foreach (dl_active[p]) dl_active[p] = next[p];
    expect_reg(STATUS, 32'h0);
    expect_active_set("wait dropped");

    // An APPLY that keeps DL_min does not wait, even with the backlog over and the limit moved
    $display("test: no wait when DL_min does not fall");
    dl_write(2, dl_profile(1, 204, 172, 0, 2800, 1500));
    dl_write(3, dl_profile(0, 512, 464, 1, 100, 10));
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    check("same DL_min applied at once", 32'(backlog_wait), 32'h0);
    model_applied(next);
    foreach (dl_active[p]) dl_active[p] = next[p];
    expect_reg(STATUS, 32'h0);
    expect_active_set("same DL_min, other limit");

    // A refused profile keeps its fields and loses ENABLE, so a short DEADLINE in its shadow
    // does not lower DL_min, and an enabled one that is refused raises it
    $display("test: refused profile in the new set");
    dl_shadow[1].bad_code = 1;
    dl_shadow[1].deadline = 500;
    dl_write(1, dl_shadow[1]);
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    model_applied(next);
    foreach (dl_active[p]) dl_active[p] = next[p];
    check("refused profile does not wait", 32'(backlog_wait), 32'h0);
    expect_reg(STATUS, 32'h2);
    expect_active_set("refused profile");
    check("DL_min raised by the refusal", 32'(dl_min), 32'd2800);

    // A refused profile beside a lowering one: the wait uses the refused profile's old fields
    dl_write(0, dl_profile(1, 458, 410, 0, 1800, 600));
    model_applied(next);
    apb_write(CTRL, 32'h1);
    dec_boundary <= 1'b1;
    enc_boundary <= 1'b1;
    repeat (20) @(negedge clk);
    expect_reg(STATUS, 32'h13);
    check("limit with a refused profile", 32'(backlog_limit), 32'(model_limit(next)));
    backlog_fits <= 1'b1;
    @(negedge clk);
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    foreach (dl_active[p]) dl_active[p] = next[p];
    expect_reg(STATUS, 32'h2);
    expect_active_set("lowering with a refused profile");

    // Reset in the wait
    $display("test: reset in the wait");
    backlog_fits <= 1'b0;
    dl_write(0, dl_profile(1, 458, 410, 0, 1000, 600));
    apb_write(CTRL, 32'h1);
    repeat (10) @(negedge clk);
    check("wait before the reset", 32'(backlog_wait), 32'h1);
    do_reset();
    backlog_fits <= 1'b1;
    check_reset_values();
    restarts_seen.delete();
    apb_read(IRQ_STATUS, data);
    check("IRQ after the reset in the wait", data, 32'h0);
  endtask

  task automatic test_reset_mid_traffic();
    $display("test: reset in the middle of traffic");
    for (int i = 0; i < 5; i++) push_record(make_record(i));
    send_final(OUTCOME_CLEAN, REASON_NONE, 1'b0, 1'b0);
    apb_write(IRQ_ENABLE, 32'hFF);
    write_profile(1, 10'd300, 10'd260, 4'd8, 4'b0001);
    apb_write(prof_addr(PROF_SHADOW, 2, PREG_ADAPT), 32'h0);
    controller_step(3, 4'd9);
    stub_fields[3] = '1;
    apb_write(CTRL, 32'h1);

    // Reset while a record is being pushed and an access is open
    @(negedge clk);
    apb_setup(IRQ_ENABLE, 1'b1, 32'h0, 4'hF);
    record_valid <= 1'b1;
    record       <= make_record(3);
    @(negedge clk);
    rst_n        <= 1'b0;
    psel         <= 1'b0;
    penable      <= 1'b0;
    record_valid <= 1'b0;
    dec_boundary <= 1'b0;
    enc_boundary <= 1'b0;
    stub_reset_fields();
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    repeat (RESET_WAITS + 1) @(negedge clk);
    check_reset_values();
    expect_reg(IRQ_ENABLE, 32'h0);

    // Reset clears the marks
    restarts_seen.delete();
    apply_now();
    expect_restarts("APPLY after reset", '{}, '{});
    apb_write(IRQ_STATUS, 32'h1FF);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors           = 0;
    checks           = 0;
    waits            = 0;
    waits_allowed    = 1'b0;
    cycle            = 0;
    rst_n            = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    pstrb            = '0;
    pprot            = '0;
    dec_boundary     = 1'b0;
    enc_boundary     = 1'b0;
    record_valid     = 1'b0;
    record           = '0;
    final_evt        = '0;
    slot_status      = '0;
    combine_mismatch = 1'b0;
    engine_busy      = '0;
    backlog_fits     = 1'b1;
    step_valid       = '{default: 0};
    step_tau         = '{default: 0};
    adapt_bound      = '{default: 0};
    restart_last     = '{default: 0};
    stub_reset_fields();

    $display("test: reset values");
    do_reset();
    check_reset_values();
    $display("test: write and read in the first cycle after reset");
    first_cycle_write();
    check_reset_values();
    test_access_types();
    test_apply();
    test_illegal_profiles();
    test_counters();
    test_records();
    test_irq();
    test_rel();
    test_slots();
    test_adapt_fields();
    test_adapt_marks();
    test_adapt_refused();
    test_adapt_status();
    test_engine_status();
    test_record_engine();
    test_dl_figures();
    test_backlog_wait();
    test_reset_mid_traffic();
    $display("test: write and read in the first cycle after the second reset");
    first_cycle_write();
    first_cycle_status();
    reset_in_access();

    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $display("FAIL %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_csr
