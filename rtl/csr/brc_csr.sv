// Register block

`include "brc_assert.svh"

module brc_csr
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_combine_pkg::*;
#(
    parameter int P            = 8,
    parameter int OBUF_SLOTS   = 64,
    parameter bit SOFT_EN      = 1'b1,
    parameter bit COMBINE_EN   = 1'b1,
    parameter int SOFT_ENGINES = 2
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

    // Threshold controllers
    output brc_adapt_cfg_t                    adapt_cfg_o        [PROFILES],
    output logic                              adapt_restart_o    [PROFILES],
    output logic              [LLR_MAG_W-1:0] adapt_restart_tau_o[PROFILES],
    input  logic              [LLR_MAG_W-1:0] adapt_tau_i        [PROFILES],
    input  brc_adapt_status_t                 adapt_status_i     [PROFILES],
    input  logic                              adapt_bound_i      [PROFILES],

    output logic irq_o
);

  localparam int BYTE_SEL_W = 2;
  localparam int WORD_ADDR_W = APB_ADDR_W - BYTE_SEL_W;
  localparam int REC_DEPTH = 16;
  localparam int REC_COUNT_W = $clog2(REC_DEPTH + 1);
  localparam int DROP_W = 16;
  localparam int REC_WORDS = 3;
  localparam int REC_PAD_W = REC_WORDS * APB_DATA_W;
  localparam int COUNTERS = 12;
  localparam int COUNT_W = 32;
  localparam int COUNTER_IDX_W = $clog2(COUNTERS);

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

  // Profile block decode: 0x100 shadow, 0x180 active
  localparam int PROF_BLOCK_W = 4;
  localparam logic [PROF_BLOCK_W-1:0] PROF_BLOCK = 4'b0001;
  localparam int PROF_REG_W = 3;
  localparam logic [PROF_REG_W-1:0] PREG_CODE = 3'd0;
  localparam logic [PROF_REG_W-1:0] PREG_SOFT = 3'd1;
  localparam logic [PROF_REG_W-1:0] PREG_DEADLINE = 3'd2;
  localparam logic [PROF_REG_W-1:0] PREG_GUARD = 3'd3;
  localparam logic [PROF_REG_W-1:0] PREG_BUDGET = 3'd4;
  localparam logic [PROF_REG_W-1:0] PREG_FLAGS = 3'd5;
  localparam logic [PROF_REG_W-1:0] PREG_REL = 3'd6;
  localparam logic [PROF_REG_W-1:0] PREG_ADAPT = 3'd7;

  // Controller status decode: 0x040 + 0x8 * p
  localparam int ADAPT_BLOCK_W = 7;
  localparam logic [ADAPT_BLOCK_W-1:0] ADAPT_BLOCK = 7'b0000_010;
  localparam logic AREG_STATUS = 1'b0;
  localparam logic AREG_FAILS = 1'b1;

  // Slot block decode: 0x300 + 0x10 * s
  localparam int SLOT_BLOCK_W = 6;
  localparam logic [SLOT_BLOCK_W-1:0] SLOT_BLOCK = 6'b0011_00;
  localparam int SLOT_REG_W = 2;
  localparam logic [SLOT_REG_W-1:0] SREG_STATE = 2'd0;
  localparam logic [SLOT_REG_W-1:0] SREG_TAG = 2'd1;
  localparam logic [SLOT_REG_W-1:0] SREG_ARM = 2'd2;
  localparam logic [SLOT_REG_W-1:0] SREG_FREE = 2'd3;

  // Counter indices
  localparam int CNT_HARD_CLEAN = 0;
  localparam int CNT_HARD_CORRECTED = 1;
  localparam int CNT_SOFT_CORRECTED = 2;
  localparam int CNT_UNC_BASE = 2;
  localparam int CNT_COMBINED = 10;
  localparam int CNT_COMBINE_MISMATCH = 11;

  // Field positions
  localparam int CODE_K_LSB = 16;
  localparam int SOFT_THRESH_LSB = 8;
  localparam int SOFT_KEEP_LSB = 12;
  localparam int SOFT_FIX_LSB = 16;
  localparam int SOFT_CAP_LSB = 20;
  localparam int REL_FIX_LSB = 16;
  localparam int ADAPT_EN_BIT = 0;
  localparam int ADAPT_WIN_LSB = 4;
  localparam int ADAPT_PROBE_LSB = 8;
  localparam int ADAPT_TAU_MIN_LSB = 16;
  localparam int ADAPT_TAU_MAX_LSB = 20;
  localparam int ADAPT_HYST_LSB = 24;
  localparam int STATUS_DIR_BIT = 4;
  localparam int STATUS_AT_BOUND_BIT = 5;
  localparam int STATUS_PROBING_BIT = 6;
  localparam int STATUS_BOUND_SEEN_BIT = 7;
  localparam int STATUS_COUNT_LSB = 16;
  localparam int FAILS_LAST_LSB = 16;
  localparam int FLAG_ENABLE = 0;
  localparam int FLAG_SOFT_EN = 1;
  localparam int FLAG_RETAIN = 2;
  localparam int FLAG_OUT_PARITY = 3;
  localparam int BUILD_SLOTS_LSB = 4;
  localparam int BUILD_SOFT_EN = 16;
  localparam int BUILD_COMBINE_EN = 17;
  localparam int BUILD_ENGINES_LSB = 18;
  localparam int BUILD_ENGINES_W = 2;
  localparam int REC_DROP_LSB = 16;
  localparam int STATUS_PENDING = 0;
  localparam int STATUS_REFUSED = 1;
  localparam int STATUS_BUSY_LSB = 2;
  localparam int CTRL_APPLY = 0;
  localparam int SLOT_PROFILE_LSB = 2;
  localparam int SLOT_STREAM_LSB = 4;
  localparam int SLOT_REFUSED = 31;
  localparam int ARM_STREAM_LSB = 16;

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

  // Byte address of a profile register
  typedef struct packed {
    logic [PROF_BLOCK_W-1:0] block;
    logic                    active;
    logic [PROF_W-1:0]       profile;
    logic [PROF_REG_W-1:0]   index;
    logic [BYTE_SEL_W-1:0]   byte_sel;
  } prof_addr_t;

  // Byte address of a controller status register
  typedef struct packed {
    logic [ADAPT_BLOCK_W-1:0] block;
    logic [PROF_W-1:0]        profile;
    logic                     index;
    logic [BYTE_SEL_W-1:0]    byte_sel;
  } adapt_addr_t;

  // Byte address of a slot register
  typedef struct packed {
    logic [SLOT_BLOCK_W-1:0]   block;
    logic [COMBINE_SLOT_W-1:0] slot;
    logic [SLOT_REG_W-1:0]     index;
    logic [BYTE_SEL_W-1:0]     byte_sel;
  } slot_addr_t;

  // Clear the bits the build cannot use
  function automatic brc_profile_t build_mask(input brc_profile_t profile);
    brc_profile_t masked;
    masked = profile;
    if (!SOFT_EN) masked.soft_en = 1'b0;
    if (!COMBINE_EN) masked.retain = 1'b0;
    return masked;
  endfunction

  // Active copy as stored. The controller holds the active threshold, so the stored copy keeps
  // zero in its place.
  function automatic brc_profile_t active_store(input brc_profile_t profile);
    brc_profile_t stored;
    stored = build_mask(profile);
    stored.erase_thresh = '0;
    return stored;
  endfunction

  // Read one profile register
  function automatic logic [APB_DATA_W-1:0] profile_read(input brc_profile_t profile,
                                                         input logic [PROF_REG_W-1:0] sel);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (sel)
      PREG_CODE: begin
        value[N_W-1:0] = profile.n;
        value[CODE_K_LSB+:N_W] = profile.k;
      end
      PREG_SOFT: begin
        value[ETA_W-1:0] = profile.eta;
        value[SOFT_THRESH_LSB+:LLR_MAG_W] = profile.erase_thresh;
        value[SOFT_KEEP_LSB+:REL_W] = profile.rel.soft_keep;
        value[SOFT_FIX_LSB+:REL_W] = profile.rel.soft_fix;
        value[SOFT_CAP_LSB+:REL_W] = profile.rel.unc_cap;
      end
      PREG_DEADLINE: value[DEADLINE_W-1:0] = profile.deadline;
      PREG_GUARD: value[GUARD_W-1:0] = profile.expire_guard;
      PREG_BUDGET: value[BUDGET_W-1:0] = profile.soft_budget;
      PREG_FLAGS: begin
        value[FLAG_ENABLE] = profile.enable;
        value[FLAG_SOFT_EN] = profile.soft_en;
        value[FLAG_RETAIN] = profile.retain;
        value[FLAG_OUT_PARITY] = profile.out_parity;
      end
      PREG_REL: begin
        for (int c = 0; c < REL_CLASSES; c++) begin
          value[c*REL_W+:REL_W] = profile.rel.keep[c];
          value[REL_FIX_LSB+c*REL_W+:REL_W] = profile.rel.fix[c];
        end
      end
      PREG_ADAPT: begin
        value[ADAPT_EN_BIT] = profile.adapt.adapt_en;
        value[ADAPT_WIN_LSB+:WIN_W] = profile.adapt.win;
        value[ADAPT_PROBE_LSB+:PROBE_W] = profile.adapt.probe;
        value[ADAPT_TAU_MIN_LSB+:LLR_MAG_W] = profile.adapt.tau_min;
        value[ADAPT_TAU_MAX_LSB+:LLR_MAG_W] = profile.adapt.tau_max;
        value[ADAPT_HYST_LSB+:HYST_W] = profile.adapt.hyst;
      end
      default: value = '0;
    endcase
    return value;
  endfunction

  // Write one profile register
  function automatic brc_profile_t profile_write(input brc_profile_t profile,
                                                 input logic [PROF_REG_W-1:0] sel,
                                                 input logic [APB_DATA_W-1:0] data);
    brc_profile_t updated;
    updated = profile;
    case (sel)
      PREG_CODE: begin
        updated.n = data[N_W-1:0];
        updated.k = data[CODE_K_LSB+:N_W];
      end
      PREG_SOFT: begin
        updated.eta = data[ETA_W-1:0];
        updated.erase_thresh = data[SOFT_THRESH_LSB+:LLR_MAG_W];
        updated.rel.soft_keep = data[SOFT_KEEP_LSB+:REL_W];
        updated.rel.soft_fix = data[SOFT_FIX_LSB+:REL_W];
        updated.rel.unc_cap = data[SOFT_CAP_LSB+:REL_W];
      end
      PREG_DEADLINE: updated.deadline = data[DEADLINE_W-1:0];
      PREG_GUARD: updated.expire_guard = data[GUARD_W-1:0];
      PREG_BUDGET: updated.soft_budget = data[BUDGET_W-1:0];
      PREG_FLAGS: begin
        updated.enable = data[FLAG_ENABLE];
        updated.soft_en = data[FLAG_SOFT_EN];
        updated.retain = data[FLAG_RETAIN];
        updated.out_parity = data[FLAG_OUT_PARITY];
      end
      PREG_REL: begin
        for (int c = 0; c < REL_CLASSES; c++) begin
          updated.rel.keep[c] = data[c*REL_W+:REL_W];
          updated.rel.fix[c]  = data[REL_FIX_LSB+c*REL_W+:REL_W];
        end
      end
      PREG_ADAPT: begin
        updated.adapt.adapt_en = data[ADAPT_EN_BIT];
        updated.adapt.win = data[ADAPT_WIN_LSB+:WIN_W];
        updated.adapt.probe = data[ADAPT_PROBE_LSB+:PROBE_W];
        updated.adapt.tau_min = data[ADAPT_TAU_MIN_LSB+:LLR_MAG_W];
        updated.adapt.tau_max = data[ADAPT_TAU_MAX_LSB+:LLR_MAG_W];
        updated.adapt.hyst = data[ADAPT_HYST_LSB+:HYST_W];
      end
      default: updated = profile;
    endcase
    return updated;
  endfunction

  // APB phases
  logic                             ready_q;
  logic                             sample;
  logic                             access;
  logic                             wr_en;
  logic         [  WORD_ADDR_W-1:0] word_addr;
  prof_addr_t                       prof_addr;
  logic                             addr_is_prof;
  logic                             addr_is_active;
  logic         [       PROF_W-1:0] addr_prof;
  logic         [   PROF_REG_W-1:0] addr_preg;
  logic                             addr_is_counter;
  logic         [COUNTER_IDX_W-1:0] addr_counter;
  adapt_addr_t                      adapt_addr;
  logic                             addr_is_adapt;
  logic         [   APB_DATA_W-1:0] adapt_rdata;
  slot_addr_t                       slot_addr;
  logic                             addr_is_slot;
  logic         [   APB_DATA_W-1:0] slot_rdata;
  logic                             mapped;
  logic         [   APB_DATA_W-1:0] rdata;
  logic         [   APB_DATA_W-1:0] prdata_q;
  logic                             pslverr_q;

  // Profiles
  brc_profile_t [     PROFILES-1:0] shadow_q;
  brc_profile_t [     PROFILES-1:0] shadow_d;
  brc_profile_t [     PROFILES-1:0] active_q;
  brc_profile_t [     PROFILES-1:0] active_d;
  brc_profile_t [     PROFILES-1:0] active;
  brc_profile_t [     PROFILES-1:0] candidate;
  logic         [     PROFILES-1:0] refused;
  logic         [     PROFILES-1:0] mark_q;
  logic         [     PROFILES-1:0] mark_d;
  logic         [     PROFILES-1:0] mark_set;
  logic         [     PROFILES-1:0] restart;
  logic                             apply_pending_q;
  logic                             apply_fire;
  logic                             apply_write;
  logic                             refused_q;

  // Interrupts and time
  logic         [        IRQ_W-1:0] irq_status_q;
  logic         [        IRQ_W-1:0] irq_status_d;
  logic         [        IRQ_W-1:0] irq_set;
  logic         [        IRQ_W-1:0] irq_view;
  logic         [        IRQ_W-1:0] irq_enable_q;
  logic                             irq_q;
  logic         [       TIME_W-1:0] time_q;

  // Records
  logic                             rec_push;
  logic                             rec_pop;
  logic                             rec_full;
  logic                             rec_empty;
  logic                             rec_drop;
  brc_record_t                      rec_head;
  logic         [    REC_PAD_W-1:0] rec_words;
  logic         [  REC_COUNT_W-1:0] rec_count;
  logic         [       DROP_W-1:0] drop_count_q;

  // Counters
  logic         [     COUNTERS-1:0] count_inc;
  logic         [     COUNTERS-1:0] count_clear;
  logic         [      COUNT_W-1:0] count_q         [        COUNTERS];
  logic         [      COUNT_W-1:0] count_view      [2**COUNTER_IDX_W];

  // Decode the address
  assign access = psel_i && penable_i && ready_q;
  assign word_addr = paddr_i[APB_ADDR_W-1:BYTE_SEL_W];
  assign prof_addr = prof_addr_t'(paddr_i);
  assign addr_is_prof = prof_addr.block == PROF_BLOCK;
  assign addr_is_active = prof_addr.active;
  assign addr_prof = prof_addr.profile;
  assign addr_preg = prof_addr.index;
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

  // Pad counters to a power of two
  always_comb begin
    for (int i = 0; i < 2 ** COUNTER_IDX_W; i++) begin
      count_view[i] = (i < COUNTERS) ? count_q[i] : '0;
    end
  end

  // Select read data
  always_comb begin
    rdata = '0;
    if (addr_is_prof) begin
      rdata = addr_is_active ? profile_read(active[addr_prof], addr_preg) :
          profile_read(shadow_q[addr_prof], addr_preg);
    end else if (addr_is_adapt) begin
      rdata = adapt_rdata;
    end else if (addr_is_counter) begin
      rdata = count_view[addr_counter];
    end else if (addr_is_slot) begin
      rdata = slot_rdata;
    end else begin
      case (word_addr)
        ADDR_ID: rdata = ID_VALUE;
        ADDR_BUILD: rdata = BUILD_VALUE;
        ADDR_CTRL: rdata[CTRL_APPLY] = apply_pending_q;
        ADDR_STATUS: begin
          rdata[STATUS_PENDING] = apply_pending_q;
          rdata[STATUS_REFUSED] = refused_q;
          rdata[STATUS_BUSY_LSB+:SOFT_ENGINES_MAX] = engine_busy_i & ENGINE_MASK;
        end
        ADDR_IRQ_STATUS: rdata[IRQ_W-1:0] = irq_view;
        ADDR_IRQ_ENABLE: rdata[IRQ_W-1:0] = irq_enable_q;
        ADDR_TIME: rdata[TIME_W-1:0] = time_q;
        ADDR_REC_STATUS: begin
          rdata[REC_COUNT_W-1:0] = rec_count;
          rdata[REC_DROP_LSB+:DROP_W] = drop_count_q;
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

  assign prdata_o = prdata_q;
  assign pready_o = ready_q;
  assign pslverr_o = pslverr_q;

  // Apply shadows at a word boundary of both inputs
  assign apply_write = wr_en && (word_addr == ADDR_CTRL) && pwdata_i[CTRL_APPLY];
  assign apply_fire = apply_pending_q && dec_boundary_i && enc_boundary_i;

  // Take the shadow threshold of a marked profile and the controller's of the others
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      candidate[p] = shadow_q[p];
      if (!mark_q[p]) candidate[p].erase_thresh = adapt_tau_i[p];
    end
  end

  always_comb begin
    shadow_d = shadow_q;
    active_d = active_q;
    refused  = '0;
    restart  = '0;

    // Keep the old fields of an illegal profile and clear ENABLE to hold n and k legal
    if (apply_fire) begin
      for (int p = 0; p < PROFILES; p++) begin
        if (profile_legal(candidate[p])) begin
          active_d[p] = active_store(candidate[p]);
          restart[p]  = mark_q[p];
        end else begin
          active_d[p].enable = 1'b0;
          refused[p] = 1'b1;
        end
      end
    end
    if (wr_en && addr_is_prof && !addr_is_active) begin
      shadow_d[addr_prof] = profile_write(shadow_q[addr_prof], addr_preg, pwdata_i);
    end
  end

  // Mark a profile whose threshold or adaptation fields are written. An APPLY clears the marks of
  // the profiles it accepts, and a write in the APPLY cycle marks for the next APPLY.
  always_comb begin
    mark_set = '0;
    if (wr_en && addr_is_prof && !addr_is_active
        && ((addr_preg == PREG_SOFT) || (addr_preg == PREG_ADAPT))) begin
      mark_set[addr_prof] = 1'b1;
    end
  end

  assign mark_d = (apply_fire ? (mark_q & refused) : mark_q) | mark_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PROFILES; p++) begin
        shadow_q[p] <= (p == 0) ? PROFILE_RESET0 : PROFILE_RESET_OFF;
        active_q[p] <= active_store((p == 0) ? PROFILE_RESET0 : PROFILE_RESET_OFF);
      end
      mark_q          <= '0;
      apply_pending_q <= 1'b0;
      refused_q       <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      active_q <= active_d;
      mark_q <= mark_d;
      apply_pending_q <= (apply_pending_q && !apply_fire) || apply_write;
      if (apply_fire) begin
        refused_q <= |refused;
      end
    end
  end

  // Active profiles with the controllers' thresholds
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      active[p] = active_q[p];
      active[p].erase_thresh = adapt_tau_i[p];
    end
  end

  assign profiles_o = active;

  // Restart the controllers of marked, accepted profiles
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      adapt_restart_o[p] = restart[p];
      adapt_restart_tau_o[p] = shadow_q[p].erase_thresh;
      adapt_cfg_o[p] = active_q[p].adapt;
    end
  end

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
  assign rec_drop = record_valid_i && rec_full;
  assign rec_push = record_valid_i && !rec_full;
  assign rec_pop  = wr_en && (word_addr == ADDR_REC_POP) && !rec_empty;

  brc_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rec_push),
      .data_i (record_i),
      .full_o (rec_full),
      .pop_i  (rec_pop),
      .data_o (rec_head),
      .empty_o(rec_empty),
      .count_o(rec_count)
  );

  assign rec_words = rec_empty ? '0 : REC_PAD_W'(rec_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else if (rec_drop && (drop_count_q != '1)) begin
      drop_count_q <= drop_count_q + 1'b1;
    end
  end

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

  // Count final outcomes
  always_comb begin
    count_inc = '0;
    if (final_evt_i.valid) begin
      case (final_evt_i.outcome)
        OUTCOME_CLEAN: count_inc[CNT_HARD_CLEAN] = 1'b1;
        OUTCOME_CORRECTED: begin
          if (final_evt_i.path.soft_dec) count_inc[CNT_SOFT_CORRECTED] = 1'b1;
          else count_inc[CNT_HARD_CORRECTED] = 1'b1;
        end
        OUTCOME_UNCORRECTABLE: begin
          if (final_evt_i.reason != REASON_NONE) begin
            count_inc[CNT_UNC_BASE+int'(final_evt_i.reason)] = 1'b1;
          end
        end
        default: ;
      endcase
      count_inc[CNT_COMBINED] = final_evt_i.path.combined;
    end
    count_inc[CNT_COMBINE_MISMATCH] = COMBINE_EN && combine_mismatch_i;
  end

  // Decode the counter to clear in the setup phase. This keeps the input delay of paddr_i off
  // the increment logic of the counters.
  logic [COUNTERS-1:0] clear_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_sel_q <= '0;
    end else if (sample) begin
      clear_sel_q <= '0;
      if (pwrite_i && mapped && (pstrb_i != '0) && addr_is_counter) begin
        clear_sel_q[addr_counter] <= 1'b1;
      end
    end
  end

  assign count_clear = access ? clear_sel_q : '0;

  // Restart at one when an event meets a clear
  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (count_clear[i]) begin
        count_q[i] <= COUNT_W'(count_inc[i]);
      end else if (count_inc[i] && (count_q[i] != '1)) begin
        count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  // Combine slots
  if (COMBINE_EN) begin : g_slots
    brc_slot_status_t status;

    assign status = slot_status_i[slot_addr.slot];

    // Read slot status
    always_comb begin
      slot_rdata = '0;
      case (slot_addr.index)
        SREG_STATE: begin
          slot_rdata[1:0] = status.state;
          slot_rdata[SLOT_PROFILE_LSB+:PROF_W] = status.profile_id;
          slot_rdata[SLOT_STREAM_LSB+:STREAM_W] = status.stream;
          slot_rdata[SLOT_REFUSED] = status.refused;
        end
        SREG_TAG: slot_rdata[TAG_W-1:0] = status.tag;
        default:  slot_rdata = '0;
      endcase
    end

    // Pass ARM and FREE writes on in the access phase
    always_comb begin
      slot_cmd_o.valid  = wr_en && addr_is_slot
          && ((slot_addr.index == SREG_ARM) || (slot_addr.index == SREG_FREE));
      slot_cmd_o.op = (slot_addr.index == SREG_FREE) ? SLOT_CMD_FREE : SLOT_CMD_ARM;
      slot_cmd_o.slot = slot_addr.slot;
      slot_cmd_o.stream = pwdata_i[ARM_STREAM_LSB+:STREAM_W];
      slot_cmd_o.tag = pwdata_i[TAG_W-1:0];
    end
  end else begin : g_no_slots
    logic unused_slots;

    assign slot_rdata   = '0;
    assign slot_cmd_o   = '0;
    assign unused_slots = ^{slot_status_i, combine_mismatch_i, slot_addr.slot, slot_addr.index};
  end

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{pprot_i, prof_addr.byte_sel, slot_addr.byte_sel, adapt_addr.byte_sel};

  // The controllers hold the active thresholds
  logic unused_active_thresh;
  assign unused_active_thresh = ^{active_q[0].erase_thresh, active_q[1].erase_thresh,
                                  active_q[2].erase_thresh, active_q[3].erase_thresh};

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
  `BRC_ASSERT(a_apply_needs_pending, apply_fire |-> apply_pending_q, clk_i, rst_ni)
  `BRC_ASSERT(a_rec_no_push_full, rec_full |-> !rec_push, clk_i, rst_ni)
  `BRC_ASSERT(a_rec_count_range, rec_count <= REC_COUNT_W'(REC_DEPTH), clk_i, rst_ni)
  `BRC_ASSERT(
      a_unc_has_reason,
      final_evt_i.valid && (final_evt_i.outcome == OUTCOME_UNCORRECTABLE) |-> final_evt_i.reason != REASON_NONE,
      clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_final_valid_known, final_evt_i.valid, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_record_valid_known, record_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_busy_known, engine_busy_i, clk_i, rst_ni)

  // A record names an engine only for a soft job, and only one that the build has
  `BRC_ASSERT(
      a_rec_engine,
      record_valid_i && record_i.soft_engine |-> record_i.path.soft_dec && (int'(record_i.soft_engine) < ENGINES_PRESENT),
      clk_i, rst_ni)

  for (genvar p = 0; p < PROFILES; p++) begin : g_profile_check
    `BRC_ASSERT(a_active_legal, profile_legal(active[p]), clk_i, rst_ni)

    // Reliability tables move only with APPLY, and only from a legal shadow
    `BRC_ASSERT(a_rel_applied,
                apply_fire && !refused[p] |=> active_q[p].rel == $past(shadow_q[p].rel), clk_i,
                rst_ni)
    `BRC_ASSERT(a_rel_held, !apply_fire || refused[p] |=> $stable(active_q[p].rel), clk_i, rst_ni)
    `BRC_ASSERT_KNOWN(a_rel_known, profiles_o[p].rel, clk_i, rst_ni)
    `BRC_COVER(c_rel_applied, apply_fire && !refused[p] && shadow_q[p].rel != active_q[p].rel,
               clk_i, rst_ni)

    // Controllers restart only for marked and accepted profiles, and take the shadow threshold
    `BRC_ASSERT(a_restart_marked, adapt_restart_o[p] |-> apply_fire && mark_q[p] && !refused[p],
                clk_i, rst_ni)
    `BRC_ASSERT(a_restart_tau,
                adapt_restart_o[p] |=> adapt_tau_i[p] == $past(shadow_q[p].erase_thresh), clk_i,
                rst_ni)
    `BRC_ASSERT(a_status_tau, adapt_status_i[p].tau == adapt_tau_i[p], clk_i, rst_ni)
    `BRC_ASSERT(a_marks_cleared, apply_fire && !refused[p] && !mark_set[p] |=> !mark_q[p], clk_i,
                rst_ni)
    `BRC_ASSERT(a_refused_marked, apply_fire && refused[p] && mark_q[p] |=> mark_q[p], clk_i,
                rst_ni)
    `BRC_COVER(c_apply_unmarked, apply_fire && !mark_q[p] && !refused[p], clk_i, rst_ni)
    `BRC_COVER(c_apply_restart, adapt_restart_o[p], clk_i, rst_ni)
    `BRC_COVER(c_mark_in_apply, apply_fire && mark_set[p], clk_i, rst_ni)
  end
  `BRC_COVER(c_bound_irq, irq_set[IRQ_ADAPT_BOUND], clk_i, rst_ni)

  if (SOFT_ENGINES < 1 || SOFT_ENGINES > SOFT_ENGINES_MAX) begin : g_bad_engines
    $error("SOFT_ENGINES must be 1 or 2");
  end

  // Record words
  if (RECORD_W > REC_PAD_W) begin : g_bad_record
    $error("The completion record does not fit in REC_DATA0 to REC_DATA2");
  end
  `BRC_COVER(c_rec_margin, rec_push && record_i.margin != '0, clk_i, rst_ni)

  `BRC_ASSERT(a_slot_cmd_write, slot_cmd_o.valid |-> wr_en && COMBINE_EN, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_mismatch_known, combine_mismatch_i, clk_i, rst_ni)

  `BRC_COVER(c_apply_fire, apply_fire, clk_i, rst_ni)
  `BRC_COVER(c_apply_refused, apply_fire && (refused != '0), clk_i, rst_ni)
  `BRC_COVER(c_rec_drop, rec_drop, clk_i, rst_ni)
  `BRC_COVER(c_rec_push_pop, rec_push && rec_pop, clk_i, rst_ni)
  `BRC_COVER(c_irq_set_clear, wr_en && (word_addr == ADDR_IRQ_STATUS) && (irq_set != '0), clk_i,
             rst_ni)

endmodule : brc_csr
