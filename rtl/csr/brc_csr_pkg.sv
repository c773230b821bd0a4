// Register block definitions

package brc_csr_pkg;

  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_combine_pkg::*;

  localparam int BYTE_SEL_W = 2;
  localparam int WORD_ADDR_W = APB_ADDR_W - BYTE_SEL_W;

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

  // Slot block decode: 0x300 + 0x10 * s
  localparam int SLOT_BLOCK_W = 6;
  localparam logic [SLOT_BLOCK_W-1:0] SLOT_BLOCK = 6'b0011_00;
  localparam int SLOT_REG_W = 2;

  // Outcome counters, 0x200 + 4 * i
  localparam int COUNTERS = 12;
  localparam int COUNT_W = 32;
  localparam int COUNTER_IDX_W = $clog2(COUNTERS);

  // Profile register fields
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
  localparam int FLAG_ENABLE = 0;
  localparam int FLAG_SOFT_EN = 1;
  localparam int FLAG_RETAIN = 2;
  localparam int FLAG_OUT_PARITY = 3;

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

  // Profile terms of the shortest deadline and the backlog limit
  typedef struct packed {
    logic                  enable;
    logic [DEADLINE_W-1:0] deadline;
    logic [GUARD_W-1:0]    expire_guard;
    logic [ROWCNT_W-1:0]   out_beats;
  } dl_terms_t;

  typedef dl_terms_t [PROFILES-1:0] dl_set_t;

  // Figures of one set of profiles
  typedef struct packed {
    logic [DEADLINE_W-1:0] dl_min;
    logic [ROWCNT_W-1:0]   out_max;
    logic [GUARD_W-1:0]    guard_max;
  } dl_figures_t;

  // Cycles from a stable set to its figures at the outputs of brc_csr_deadline
  localparam int DL_STAGES = 3;

  // Output beats of a word: ceil(k/4), or ceil(n/4) with OUT_PARITY
  function automatic logic [ROWCNT_W-1:0] out_beats(
      input logic [N_W-1:0] n, input logic [N_W-1:0] k, input logic out_parity);
    logic [N_W+1:0] symbols;
    symbols = {2'b00, out_parity ? n : k} + (N_W + 2)'(LANES - 1);
    return ROWCNT_W'(symbols >> 2);
  endfunction

  function automatic logic [DEADLINE_W-1:0] deadline_min(input logic [DEADLINE_W-1:0] a,
                                                         input logic [DEADLINE_W-1:0] b);
    return (b < a) ? b : a;
  endfunction

  function automatic logic [DEADLINE_W-1:0] deadline_max(input logic [DEADLINE_W-1:0] a,
                                                         input logic [DEADLINE_W-1:0] b);
    return (b > a) ? b : a;
  endfunction

  // Terms of the reset profiles
  localparam dl_terms_t RESET0_TERMS = '{
      enable: PROFILE_RESET0.enable,
      deadline: PROFILE_RESET0.deadline,
      expire_guard: PROFILE_RESET0.expire_guard,
      out_beats: out_beats(PROFILE_RESET0.n, PROFILE_RESET0.k, PROFILE_RESET0.out_parity)
  };
  localparam dl_terms_t RESET_OFF_TERMS = '{
      enable: PROFILE_RESET_OFF.enable,
      deadline: PROFILE_RESET_OFF.deadline,
      expire_guard: PROFILE_RESET_OFF.expire_guard,
      out_beats: out_beats(PROFILE_RESET_OFF.n, PROFILE_RESET_OFF.k, PROFILE_RESET_OFF.out_parity)
  };

  function automatic dl_set_t dl_reset_set();
    dl_set_t set;
    for (int p = 0; p < PROFILES; p++) set[p] = (p == 0) ? RESET0_TERMS : RESET_OFF_TERMS;
    return set;
  endfunction

  // Shortest enabled DEADLINE, or the longest when none is enabled, largest out(w) of all four
  // and largest EXPIRE_GUARD of the enabled profiles. Each is a two-level tree.
  function automatic dl_figures_t dl_figures(input dl_set_t set);
    dl_figures_t                  figures;
    logic        [DEADLINE_W-1:0] masked      [PROFILES];
    logic        [DEADLINE_W-1:0] enabled_min;
    logic        [DEADLINE_W-1:0] any_max;
    logic        [  ROWCNT_W-1:0] beats_pair  [       2];
    logic        [   GUARD_W-1:0] guard       [PROFILES];
    logic        [   GUARD_W-1:0] guard_pair  [       2];
    logic                         any_enabled;
    any_enabled = 1'b0;
    for (int p = 0; p < PROFILES; p++) begin
      masked[p] = set[p].enable ? set[p].deadline : '1;
      guard[p] = set[p].enable ? set[p].expire_guard : '0;
      any_enabled = any_enabled || set[p].enable;
    end
    enabled_min =
        deadline_min(deadline_min(masked[0], masked[1]), deadline_min(masked[2], masked[3]));
    any_max = deadline_max(
        deadline_max(
            set[0].deadline, set[1].deadline
        ),
        deadline_max(
            set[2].deadline, set[3].deadline)
    );
    for (int i = 0; i < 2; i++) begin
      beats_pair[i] = (set[2*i+1].out_beats > set[2*i].out_beats) ? set[2*i+1].out_beats :
          set[2*i].out_beats;
      guard_pair[i] = (guard[2*i+1] > guard[2*i]) ? guard[2*i+1] : guard[2*i];
    end
    figures.dl_min = any_enabled ? enabled_min : any_max;
    figures.out_max = (beats_pair[1] > beats_pair[0]) ? beats_pair[1] : beats_pair[0];
    figures.guard_max = (guard_pair[1] > guard_pair[0]) ? guard_pair[1] : guard_pair[0];
    return figures;
  endfunction

  // DL_min less out_max, G_max and the margin, floored at zero and saturated to backlog_t
  function automatic backlog_t dl_limit(input dl_figures_t figures);
    localparam int DIFF_W = DEADLINE_W + 2;
    logic signed [DIFF_W-1:0] diff;
    diff = $signed(DIFF_W'(figures.dl_min)) - $signed(DIFF_W'(figures.out_max)) -
        $signed(DIFF_W'(figures.guard_max)) - $signed(DIFF_W'(BACKLOG_MARGIN));
    if (diff < 0) return '0;
    if (diff > $signed(DIFF_W'({BACKLOG_W{1'b1}}))) return '1;
    return BACKLOG_W'(diff);
  endfunction

  // Window of a word: DEADLINE, or at least DL_min for a profile that is not enabled
  function automatic logic [DEADLINE_W-1:0] dl_window(input logic enable,
                                                      input logic [DEADLINE_W-1:0] deadline,
                                                      input logic [DEADLINE_W-1:0] dl_min);
    return enable ? deadline : deadline_max(deadline, dl_min);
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

endpackage : brc_csr_pkg
