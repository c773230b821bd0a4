// Register block

`include "brc_assert.svh"

module brc_csr
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_combine_pkg::*;
  import brc_csr_pkg::*;
#(
    parameter int P              = 8,
    parameter int OBUF_SLOTS     = 64,
    parameter bit SOFT_EN        = 1'b1,
    parameter bit COMBINE_EN     = 1'b1,
    parameter int SOFT_ENGINES   = 2,
    parameter int BACKLOG_SETTLE = 4
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    psel_i,
    input  logic                                    penable_i,
    input  logic                                    pwrite_i,
    input  logic             [      APB_ADDR_W-1:0] paddr_i,
    input  logic             [      APB_DATA_W-1:0] pwdata_i,
    input  logic             [    APB_DATA_W/8-1:0] pstrb_i,
    input  logic             [                 2:0] pprot_i,
    output logic             [      APB_DATA_W-1:0] prdata_o,
    output logic                                    pready_o,
    output logic                                    pslverr_o,
    output brc_profile_t     [        PROFILES-1:0] profiles_o,
    output time_t                                   time_o,
    input  logic                                    dec_boundary_i,
    input  logic                                    enc_boundary_i,
    input  logic                                    record_valid_i,
    input  brc_record_t                             record_i,
    input  brc_final_evt_t                          final_evt_i,
    input  brc_slot_status_t [   COMBINE_SLOTS-1:0] slot_status_i,
    output brc_slot_cmd_t                           slot_cmd_o,
    input  logic                                    combine_mismatch_i,
    input  logic             [SOFT_ENGINES_MAX-1:0] engine_busy_i,

    // Shortest deadline and output backlog
    output logic     [DEADLINE_W-1:0] dl_min_o,
    output backlog_t                  backlog_limit_o,
    output logic                      backlog_wait_o,
    input  logic                      backlog_fits_i,

    // Threshold controllers
    output brc_adapt_cfg_t                    adapt_cfg_o        [PROFILES],
    output logic                              adapt_restart_o    [PROFILES],
    output logic              [LLR_MAG_W-1:0] adapt_restart_tau_o[PROFILES],
    input  logic              [LLR_MAG_W-1:0] adapt_tau_i        [PROFILES],
    input  brc_adapt_status_t                 adapt_status_i     [PROFILES],
    input  logic                              adapt_bound_i      [PROFILES],

    output logic irq_o
);

  localparam int REC_DEPTH = 16;
  localparam int REC_COUNT_W = $clog2(REC_DEPTH + 1);
  localparam int DROP_W = 16;
  localparam int REC_WORDS = 3;
  localparam int REC_PAD_W = REC_WORDS * APB_DATA_W;

  // Block code, major and minor release
  localparam logic [APB_DATA_W-1:0] ID_VALUE = {16'h4252, 8'd1, 8'd3};

  // Word addresses
  localparam logic [WORD_ADDR_W-1:0] ADDR_ID = WORD_ADDR_W'(12'h000 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_BUILD = WORD_ADDR_W'(12'h004 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_CTRL = WORD_ADDR_W'(12'h008 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_STATUS = WORD_ADDR_W'(12'h00C >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_STATUS = WORD_ADDR_W'(12'h010 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_IRQ_ENABLE = WORD_ADDR_W'(12'h014 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_TIME = WORD_ADDR_W'(12'h018 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_REC_STATUS = WORD_ADDR_W'(12'h020 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_REC_DATA0 = WORD_ADDR_W'(12'h024 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_REC_DATA1 = WORD_ADDR_W'(12'h028 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_REC_DATA2 = WORD_ADDR_W'(12'h02C >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_REC_POP = WORD_ADDR_W'(12'h030 >> 2);
  localparam logic [WORD_ADDR_W-1:0] ADDR_COUNTER0 = WORD_ADDR_W'(12'h200 >> 2);

  // Controller status registers
  localparam logic AREG_STATUS = 1'b0;
  localparam logic AREG_FAILS = 1'b1;

  // Field positions
  localparam int STATUS_DIR_BIT = 4;
  localparam int STATUS_AT_BOUND_BIT = 5;
  localparam int STATUS_PROBING_BIT = 6;
  localparam int STATUS_BOUND_SEEN_BIT = 7;
  localparam int STATUS_COUNT_LSB = 16;
  localparam int FAILS_LAST_LSB = 16;
  localparam int BUILD_SLOTS_LSB = 4;
  localparam int BUILD_SOFT_EN = 16;
  localparam int BUILD_COMBINE_EN = 17;
  localparam int BUILD_ENGINES_LSB = 18;
  localparam int BUILD_ENGINES_W = 2;
  localparam int REC_DROP_LSB = 16;
  localparam int STATUS_PENDING = 0;
  localparam int STATUS_REFUSED = 1;
  localparam int STATUS_BUSY_LSB = 2;
  localparam int STATUS_BACKLOG_WAIT = 4;
  localparam int CTRL_APPLY = 0;

  // Soft engines present, none in the hard-only builds
  localparam int ENGINES_PRESENT = SOFT_EN ? SOFT_ENGINES : 0;
  localparam logic [SOFT_ENGINES_MAX-1:0] ENGINE_MASK =
      SOFT_ENGINES_MAX'((1 << ENGINES_PRESENT) - 1);
  localparam logic [BUILD_ENGINES_W-1:0] BUILD_ENGINES = BUILD_ENGINES_W'(ENGINES_PRESENT);

  localparam logic [APB_DATA_W-1:0] BUILD_VALUE =
      APB_DATA_W'(P[3:0])
      | (APB_DATA_W'(OBUF_SLOTS[6:0]) << BUILD_SLOTS_LSB)
      | (APB_DATA_W'(SOFT_EN) << BUILD_SOFT_EN)
      | (APB_DATA_W'(COMBINE_EN) << BUILD_COMBINE_EN)
      | (APB_DATA_W'(BUILD_ENGINES) << BUILD_ENGINES_LSB);

  // APB phases
  logic                            ready_q;
  logic                            sample;
  logic                            access;
  logic                            wr_en;
  logic        [  WORD_ADDR_W-1:0] word_addr;
  prof_addr_t                      prof_addr;
  logic                            addr_is_prof;
  logic                            addr_is_counter;
  logic        [COUNTER_IDX_W-1:0] addr_counter;
  adapt_addr_t                     adapt_addr;
  logic                            addr_is_adapt;
  slot_addr_t                      slot_addr;
  logic                            addr_is_slot;
  logic                            mapped;
  logic        [   APB_DATA_W-1:0] rdata;
  logic        [   APB_DATA_W-1:0] prdata_q;
  logic                            pslverr_q;

  // Read data of the units
  logic        [   APB_DATA_W-1:0] prof_rdata;
  logic        [   APB_DATA_W-1:0] adapt_rdata;
  logic        [   APB_DATA_W-1:0] slot_rdata;
  logic        [      COUNT_W-1:0] count_rdata;

  // Profiles
  logic                            apply_pending;
  logic                            apply_fire;
  logic                            refused;

  // Interrupts and time
  logic        [        IRQ_W-1:0] irq_status_q;
  logic        [        IRQ_W-1:0] irq_status_d;
  logic        [        IRQ_W-1:0] irq_set;
  logic        [        IRQ_W-1:0] irq_view;
  logic        [        IRQ_W-1:0] irq_enable_q;
  logic                            irq_q;
  logic        [       TIME_W-1:0] time_q;

  // Records
  logic                            rec_pop;
  logic                            rec_empty;
  logic                            rec_drop;
  logic        [    REC_PAD_W-1:0] rec_words;
  logic        [  REC_COUNT_W-1:0] rec_count;
  logic        [       DROP_W-1:0] drop_count;

  // Decode the address
  assign access = psel_i && penable_i && ready_q;
  assign word_addr = paddr_i[APB_ADDR_W-1:BYTE_SEL_W];
  assign prof_addr = prof_addr_t'(paddr_i);
  assign addr_is_prof = prof_addr.block == PROF_BLOCK;
  assign addr_is_counter = (word_addr >= ADDR_COUNTER0) &&
      (word_addr < ADDR_COUNTER0 + WORD_ADDR_W'(COUNTERS));
  assign addr_counter = word_addr[COUNTER_IDX_W-1:0];
  assign adapt_addr = adapt_addr_t'(paddr_i);
  assign addr_is_adapt = adapt_addr.block == ADAPT_BLOCK;
  assign slot_addr = slot_addr_t'(paddr_i);
  assign addr_is_slot = COMBINE_EN && (slot_addr.block == SLOT_BLOCK);

  always_comb begin
    mapped = addr_is_prof || addr_is_adapt || addr_is_counter || addr_is_slot;
    case (word_addr)
      ADDR_ID, ADDR_BUILD, ADDR_CTRL, ADDR_STATUS, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_TIME,
          ADDR_REC_STATUS, ADDR_REC_DATA0, ADDR_REC_DATA1, ADDR_REC_DATA2, ADDR_REC_POP:
      mapped = 1'b1;
      default: ;
    endcase
  end

  // Ignore writes with no strobe
  assign wr_en = access && pwrite_i && mapped && (pstrb_i != '0);

  // Select read data
  always_comb begin
    rdata = '0;
    if (addr_is_prof) begin
      rdata = prof_rdata;
    end else if (addr_is_adapt) begin
      rdata = adapt_rdata;
    end else if (addr_is_counter) begin
      rdata = count_rdata;
    end else if (addr_is_slot) begin
      rdata = slot_rdata;
    end else begin
      case (word_addr)
        ADDR_ID: rdata = ID_VALUE;
        ADDR_BUILD: rdata = BUILD_VALUE;
        ADDR_CTRL: rdata[CTRL_APPLY] = apply_pending;
        ADDR_STATUS: begin
          rdata[STATUS_PENDING] = apply_pending;
          rdata[STATUS_REFUSED] = refused;
          rdata[STATUS_BUSY_LSB+:SOFT_ENGINES_MAX] = engine_busy_i & ENGINE_MASK;
          rdata[STATUS_BACKLOG_WAIT] = backlog_wait_o;
        end
        ADDR_IRQ_STATUS: rdata[IRQ_W-1:0] = irq_view;
        ADDR_IRQ_ENABLE: rdata[IRQ_W-1:0] = irq_enable_q;
        ADDR_TIME: rdata[TIME_W-1:0] = time_q;
        ADDR_REC_STATUS: begin
          rdata[REC_COUNT_W-1:0] = rec_count;
          rdata[REC_DROP_LSB+:DROP_W] = drop_count;
        end
        ADDR_REC_DATA0: rdata = rec_words[0*APB_DATA_W+:APB_DATA_W];
        ADDR_REC_DATA1: rdata = rec_words[1*APB_DATA_W+:APB_DATA_W];
        ADDR_REC_DATA2: rdata = rec_words[2*APB_DATA_W+:APB_DATA_W];
        default: rdata = '0;
      endcase
    end
  end

  // Capture the response in the setup phase and in every wait state. Wait states occur only in
  // the first cycle out of reset, so an access whose setup phase fell in reset reads fresh data.
  assign sample = psel_i && !access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (sample) begin
        prdata_q  <= pwrite_i ? '0 : rdata;
        pslverr_q <= !mapped;
      end
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = ready_q;
  assign pslverr_o = pslverr_q;

  // Profiles, APPLY and the shortest deadline
  brc_csr_profiles #(
      .SOFT_EN       (SOFT_EN),
      .COMBINE_EN    (COMBINE_EN),
      .BACKLOG_SETTLE(BACKLOG_SETTLE)
  ) u_profiles (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .shadow_write_i     (wr_en && addr_is_prof && !prof_addr.active),
      .apply_write_i      (wr_en && (word_addr == ADDR_CTRL) && pwdata_i[CTRL_APPLY]),
      .active_sel_i       (prof_addr.active),
      .profile_i          (prof_addr.profile),
      .index_i            (prof_addr.index),
      .wdata_i            (pwdata_i),
      .rdata_o            (prof_rdata),
      .apply_pending_o    (apply_pending),
      .apply_fire_o       (apply_fire),
      .refused_o          (refused),
      .dec_boundary_i     (dec_boundary_i),
      .enc_boundary_i     (enc_boundary_i),
      .profiles_o         (profiles_o),
      .dl_min_o           (dl_min_o),
      .backlog_limit_o    (backlog_limit_o),
      .backlog_wait_o     (backlog_wait_o),
      .backlog_fits_i     (backlog_fits_i),
      .adapt_cfg_o        (adapt_cfg_o),
      .adapt_restart_o    (adapt_restart_o),
      .adapt_restart_tau_o(adapt_restart_tau_o),
      .adapt_tau_i        (adapt_tau_i)
  );

  // Read controller state
  always_comb begin
    brc_adapt_status_t adapt_status;
    adapt_status = adapt_status_i[adapt_addr.profile];
    adapt_rdata  = '0;
    case (adapt_addr.index)
      AREG_STATUS: begin
        adapt_rdata[LLR_MAG_W-1:0] = adapt_status.tau;
        adapt_rdata[STATUS_DIR_BIT] = adapt_status.dir_up;
        adapt_rdata[STATUS_AT_BOUND_BIT] = adapt_status.at_bound;
        adapt_rdata[STATUS_PROBING_BIT] = adapt_status.probing;
        adapt_rdata[STATUS_BOUND_SEEN_BIT] = adapt_status.bound_seen;
        adapt_rdata[STATUS_COUNT_LSB+:ADAPT_CNT_W] = adapt_status.count;
      end
      AREG_FAILS: begin
        adapt_rdata[ADAPT_CNT_W-1:0] = adapt_status.fails;
        adapt_rdata[FAILS_LAST_LSB+:ADAPT_CNT_W] = adapt_status.last;
      end
      default: adapt_rdata = '0;
    endcase
  end

  // Record FIFO
  assign rec_pop = wr_en && (word_addr == ADDR_REC_POP);

  brc_csr_records #(
      .DEPTH (REC_DEPTH),
      .DROP_W(DROP_W),
      .WORDS (REC_WORDS)
  ) u_records (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_valid_i(record_valid_i),
      .record_i      (record_i),
      .pop_i         (rec_pop),
      .empty_o       (rec_empty),
      .drop_o        (rec_drop),
      .count_o       (rec_count),
      .drop_count_o  (drop_count),
      .words_o       (rec_words)
  );

  // Outcome counters, cleared by a write
  brc_csr_counters #(
      .COMBINE_EN(COMBINE_EN)
  ) u_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .final_evt_i       (final_evt_i),
      .combine_mismatch_i(combine_mismatch_i),
      .sample_i          (sample),
      .clear_i           (pwrite_i && mapped && (pstrb_i != '0) && addr_is_counter),
      .access_i          (access),
      .index_i           (addr_counter),
      .count_o           (count_rdata)
  );

  // Combine slots
  brc_csr_slots #(
      .COMBINE_EN(COMBINE_EN)
  ) u_slots (
      .write_i      (wr_en && addr_is_slot),
      .addr_i       (slot_addr),
      .wdata_i      (pwdata_i),
      .rdata_o      (slot_rdata),
      .slot_status_i(slot_status_i),
      .slot_cmd_o   (slot_cmd_o)
  );

  // Collect interrupt events
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_REC_DROP] = rec_drop;
    irq_set[IRQ_APPLIED] = apply_fire;
    irq_set[IRQ_COMBINE] = COMBINE_EN && combine_mismatch_i;
    for (int p = 0; p < PROFILES; p++) begin
      irq_set[IRQ_ADAPT_BOUND] = irq_set[IRQ_ADAPT_BOUND] || adapt_bound_i[p];
    end
    if (final_evt_i.valid) begin
      irq_set[IRQ_LENGTH] = (final_evt_i.reason == REASON_LENGTH);
      irq_set[IRQ_INTEGRITY] = (final_evt_i.reason == REASON_INTEGRITY);
      irq_set[IRQ_EXPIRED] = (final_evt_i.reason == REASON_EXPIRED);
      irq_set[IRQ_UNCORRECTABLE] = (final_evt_i.outcome == OUTCOME_UNCORRECTABLE);
    end
  end

  // Set wins over a W1C in the same cycle
  always_comb begin
    irq_status_d = irq_status_q;
    if (wr_en && (word_addr == ADDR_IRQ_STATUS)) begin
      irq_status_d = irq_status_d & ~pwdata_i[IRQ_W-1:0];
    end
    irq_status_d = irq_status_d | irq_set;
    irq_status_d[IRQ_REC_AVAIL] = 1'b0;
  end

  always_comb begin
    irq_view = irq_status_q;
    irq_view[IRQ_REC_AVAIL] = !rec_empty;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      time_q       <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      if (wr_en && (word_addr == ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= pwdata_i[IRQ_W-1:0];
      end
      irq_q  <= |(irq_view & irq_enable_q);
      time_q <= time_q + 1'b1;
    end
  end

  assign irq_o  = irq_q;
  assign time_o = time_q;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, prof_addr.byte_sel, adapt_addr.byte_sel};

  // APB protocol
  `BRC_ASSERT(a_apb_enable_in_select, penable_i |-> psel_i, clk_i, rst_ni)
  `BRC_ASSERT(a_apb_setup_to_access, psel_i && !penable_i |=> psel_i && penable_i, clk_i, rst_ni)
  `BRC_ASSERT(a_apb_access_stable, psel_i && !(penable_i && pready_o) |=> $stable(paddr_i)
                                   && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i),
              clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_apb_select_known, psel_i, clk_i, rst_ni)
  `BRC_ASSERT(a_apb_addr_known, psel_i |-> !$isunknown(paddr_i) && !$isunknown(pwrite_i), clk_i,
              rst_ni)
  `BRC_ASSERT(a_wait_after_reset_only, ready_q |=> ready_q, clk_i, rst_ni)
  `BRC_ASSERT(a_access_waits, psel_i && penable_i && !pready_o |=> psel_i && penable_i, clk_i,
              rst_ni)
  `BRC_COVER(c_wait_state, psel_i && penable_i && !pready_o, clk_i, rst_ni)

  // Register invariants
  `BRC_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_busy_known, engine_busy_i, clk_i, rst_ni)

  // A record names an engine only for a soft job, and only one that the build has
  `BRC_ASSERT(
      a_rec_engine,
      record_valid_i && record_i.soft_engine |-> record_i.path.soft_dec && (int'(record_i.soft_engine) < ENGINES_PRESENT),
      clk_i, rst_ni)

  for (genvar p = 0; p < PROFILES; p++) begin : g_status_check
    `BRC_ASSERT(a_status_tau, adapt_status_i[p].tau == adapt_tau_i[p], clk_i, rst_ni)
  end
  `BRC_COVER(c_bound_irq, irq_set[IRQ_ADAPT_BOUND], clk_i, rst_ni)

  if (SOFT_ENGINES < 1 || SOFT_ENGINES > SOFT_ENGINES_MAX) begin : g_bad_engines
    $error("SOFT_ENGINES must be 1 or 2");
  end

  `BRC_ASSERT(a_slot_cmd_write, slot_cmd_o.valid |-> wr_en && COMBINE_EN, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_mismatch_known, combine_mismatch_i, clk_i, rst_ni)
  `BRC_COVER(c_irq_set_clear, wr_en && (word_addr == ADDR_IRQ_STATUS) && (irq_set != '0), clk_i,
             rst_ni)
  `BRC_COVER(c_backlog_wait_read, access && (word_addr == ADDR_STATUS) && backlog_wait_o, clk_i,
             rst_ni)

endmodule : brc_csr
