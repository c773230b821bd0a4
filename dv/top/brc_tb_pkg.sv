// Top-level testbench classes

package brc_tb_pkg;
  import brc_pkg::*;
  import brc_model_pkg::*;

  // Cycle count, advanced by the testbench top at every rising edge
  longint tb_cycle = 0;

  // ID register of this release
  localparam int TB_ID_VALUE = 'h4252_0103;

  // Register map
  localparam int REG_ID = 'h000;
  localparam int REG_BUILD = 'h004;
  localparam int REG_CTRL = 'h008;
  localparam int REG_STATUS = 'h00C;
  localparam int REG_IRQ_STATUS = 'h010;
  localparam int REG_IRQ_ENABLE = 'h014;
  localparam int REG_TIME = 'h018;
  localparam int REG_REC_STATUS = 'h020;
  localparam int REG_REC_DATA0 = 'h024;
  localparam int REG_REC_POP = 'h030;
  localparam int REG_ADAPT_STATUS = 'h040;
  localparam int REG_ADAPT_FAILS = 'h044;
  localparam int REG_ADAPT_STRIDE = 'h8;
  localparam int REG_SHADOW = 'h100;
  localparam int REG_ACTIVE = 'h180;
  localparam int REG_PROFILE_STRIDE = 'h20;
  localparam int REG_COUNTER = 'h200;

  localparam int PROF_CODE = 'h00;
  localparam int PROF_SOFT = 'h04;
  localparam int PROF_DEADLINE = 'h08;
  localparam int PROF_GUARD = 'h0C;
  localparam int PROF_BUDGET = 'h10;
  localparam int PROF_FLAGS = 'h14;
  localparam int PROF_REL = 'h18;
  localparam int PROF_ADAPT = 'h1C;

  // Outcome counters
  localparam int CNT_HARD_CLEAN = 0;
  localparam int CNT_HARD_CORRECTED = 1;
  localparam int CNT_SOFT_CORRECTED = 2;
  localparam int CNT_UNC_LENGTH = 3;
  localparam int CNT_UNC_PROFILE = 4;
  localparam int CNT_UNC_ERASURES = 5;
  localparam int CNT_UNC_NOT_ADMITTED = 6;
  localparam int CNT_UNC_SOFT_FAILED = 7;
  localparam int CNT_UNC_INTEGRITY = 8;
  localparam int CNT_UNC_EXPIRED = 9;
  localparam int CNT_COMBINED = 10;
  localparam int CNT_COMBINE_MISMATCH = 11;
  localparam int COUNTERS = 12;

  localparam int HARD_LATENCY_MAX = 256;

  // Threshold adaptation: a verdict comes L + ADAPT_VERDICT_OFFSET cycles after the last beat,
  // except for words of up to ADAPT_SHORT_WORD symbols. The controller takes it one cycle
  // later, and a step reaches first beats ADAPT_STEP_OFFSET cycles after the verdict.
  localparam int ADAPT_VERDICT_OFFSET = 3;
  localparam int ADAPT_STEP_OFFSET = 2;
  localparam int ADAPT_SHORT_WORD = 16;

  // The testbench follows profile p with model controller ADAPT_CTL_BASE + p, so that a test
  // can keep controllers 0 to 3 of its own
  localparam int ADAPT_CTL_BASE = 4;

  // Cycles after a verdict before the testbench compares the controller's registers, because
  // a step reaches the registers a cycle after the verdict and the read samples earlier
  localparam int ADAPT_SETTLE_CYCLES = 4;

  localparam int REC_DEPTH = 16;
  localparam int REC_PUSH_AFTER_FREE = 2;
  localparam int RESET_APB_DONE_EDGE = 4;

  // Sample kinds of the covergroup
  localparam int COV_WORD = 0;
  localparam int COV_RECORDS = 1;
  localparam int COV_IRQ = 2;
  localparam int COV_URGENCY = 3;
  localparam int COV_RACE = 4;
  localparam int COV_LANE_REL = 5;
  localparam int COV_WORD_REL = 6;
  localparam int COV_ADAPT = 7;

  // Window ends and threshold events of the controllers
  localparam int ADAPT_COV_KEEP = 0;
  localparam int ADAPT_COV_STEP_BACK = 1;
  localparam int ADAPT_COV_PROBE = 2;
  localparam int ADAPT_COV_HELD_NO_FAIL = 3;
  localparam int ADAPT_COV_REVERSE_MIN = 4;
  localparam int ADAPT_COV_REVERSE_MAX = 5;
  localparam int ADAPT_COV_AT_MIN = 6;
  localparam int ADAPT_COV_AT_MAX = 7;
  localparam int ADAPT_COV_IRQ = 8;
  localparam int ADAPT_COV_CASES = 9;

  // Rule behind an output lane's reliability, with REL_KEEP[c] and REL_FIX[c] at their base plus c
  localparam int REL_LANE_KEEP = 0;
  localparam int REL_LANE_FIX = 4;
  localparam int REL_LANE_SOFT_KEEP = 8;
  localparam int REL_LANE_SOFT_FIX = 9;
  localparam int REL_LANE_CAPPED_BELOW = 10;
  localparam int REL_LANE_CAPPED_AT = 11;
  localparam int REL_LANE_ERASED = 12;
  localparam int REL_LANE_INVALID = 13;
  localparam int REL_LANE_RULES = 14;
  localparam int REL_WORD_RULES = 7;

  // Stream urgency cases at a word's join
  localparam int URG_JOIN_EMPTY = 0;
  localparam int URG_SHORT_BEHIND_LONG = 1;
  localparam int URG_LONG_BEHIND_SHORT = 2;
  localparam int URG_EQUAL = 3;
  localparam int URG_JOIN_AT_LEAVE = 4;
  localparam int URG_JOIN_AT_FREE = 5;
  localparam int URG_CASES = 6;

  // Same-cycle cases
  localparam int RACE_POP_PUSH_EMPTY = 0;
  localparam int RACE_POP_PUSH = 1;
  localparam int RACE_POP_PUSH_FULL = 2;
  localparam int RACE_W1C_SET = 3;
  localparam int RACE_CLEAR_INCREMENT = 4;
  localparam int RACES = 5;

  typedef enum int {
    SHAPE_NORMAL,
    SHAPE_EARLY_LAST,
    SHAPE_MISSING_LAST
  } brc_shape_e;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS,
    READY_TOGGLE
  } brc_ready_e;

  // What a test requires of a word that fails the hard verdict
  typedef enum int {
    SOFT_ANY,
    SOFT_ADMIT,
    SOFT_RESULT,
    SOFT_EXPIRE,
    SOFT_NOT_ADMITTED,
    SOFT_INTEGRITY
  } brc_soft_need_e;

  // Profile as the testbench believes it is applied
  typedef struct {
    int n;
    int k;
    int eta;
    int thresh;
    int deadline;
    int guard;
    int budget;
    bit enable;
    bit soft_en;
    bit retain;
    bit out_parity;
    int rel_keep[REL_CLASSES];
    int rel_fix[REL_CLASSES];
    int rel_soft_keep;
    int rel_soft_fix;
    int unc_cap;
    bit adapt_en;
    int win;
    int probe;
    int hyst;
    int tau_min;
    int tau_max;
  } brc_tb_profile_t;

  function automatic brc_tb_profile_t tb_profile_of(brc_profile_t p);
    brc_tb_profile_t t;
    t.n = int'(p.n);
    t.k = int'(p.k);
    t.eta = int'(p.eta);
    t.thresh = int'(p.erase_thresh);
    t.deadline = int'(p.deadline);
    t.guard = int'(p.expire_guard);
    t.budget = int'(p.soft_budget);
    t.enable = p.enable;
    t.soft_en = p.soft_en;
    t.retain = p.retain;
    t.out_parity = p.out_parity;
    for (int c = 0; c < REL_CLASSES; c++) begin
      t.rel_keep[c] = int'(p.rel.keep[c]);
      t.rel_fix[c]  = int'(p.rel.fix[c]);
    end
    t.rel_soft_keep = int'(p.rel.soft_keep);
    t.rel_soft_fix = int'(p.rel.soft_fix);
    t.unc_cap = int'(p.rel.unc_cap);
    t.adapt_en = p.adapt.adapt_en;
    t.win = int'(p.adapt.win);
    t.probe = int'(p.adapt.probe);
    t.hyst = int'(p.adapt.hyst);
    t.tau_min = int'(p.adapt.tau_min);
    t.tau_max = int'(p.adapt.tau_max);
    return t;
  endfunction

  // Reliability table in the model's order
  function automatic void rel_table_of(brc_tb_profile_t p,
                                       output int rel_table[MODEL_REL_TABLE_LEN]);
    for (int c = 0; c < REL_CLASSES; c++) begin
      rel_table[MODEL_REL_KEEP+c] = p.rel_keep[c];
      rel_table[MODEL_REL_FIX+c]  = p.rel_fix[c];
    end
    rel_table[MODEL_REL_SOFT_KEEP] = p.rel_soft_keep;
    rel_table[MODEL_REL_SOFT_FIX] = p.rel_soft_fix;
    rel_table[MODEL_REL_UNC_CAP] = p.unc_cap;
  endfunction

  // Check profile limits
  function automatic bit tb_profile_legal(brc_tb_profile_t p);
    int parity;
    parity = p.n - p.k;
    return p.n <= N_MAX && p.k < p.n && parity >= 2 && parity <= PAR_MAX && p.k >= parity &&
        p.eta >= 1 && p.eta <= ETA_MAX && p.eta <= parity && p.win <= WIN_MAX &&
        p.tau_min <= p.tau_max &&
        (!p.adapt_en || (p.thresh >= p.tau_min && p.thresh <= p.tau_max));
  endfunction

  // Cycles from a word's last beat to its hard verdict
  function automatic int verdict_delay(int n, int k);
    return (n - k) + (((n + 3) / 4) + 1) / 2 + 6 + ADAPT_VERDICT_OFFSET;
  endfunction

  function automatic int ceil4(int value);
    return (value + 3) / 4;
  endfunction

  // Seeded generator (splitmix64), the same sequence in every simulator
  class brc_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h5DEECE66D2B7E151;
    endfunction

    function int unsigned next32();
      longint unsigned z;
      state = state + 64'h9E3779B97F4A7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
      z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
      z = z ^ (z >> 31);
      return z[63:32];
    endfunction

    // Uniform in [lo, hi]
    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next32() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return int'(next32() % 100) < percent;
    endfunction
  endclass

  typedef class brc_out_word;

  // One codeword on its way through the block
  class brc_word;
    int id;
    int stream;
    int profile;
    int tag;
    brc_tb_profile_t prof;
    int n;
    int k;
    brc_shape_e shape;
    int shape_beats;
    int cw[512];
    int llr[5120];
    int inj_errors;
    int inj_erasures;
    bit within_capability;
    bit cw_is_codeword;
    int rx_hard[512];
    int rx_erased[512];
    int rx_rel[512];

    // Soft path: possible outcomes, the model's soft decode and what the test requires
    bit soft_possible;
    brc_soft_need_e soft_need;
    bit soft_known;
    int soft_rc;
    int soft_word[512];
    int soft_tv;
    int soft_err_count;
    int soft_eta_job;
    bit integrity_any_data;

    // Combining: the wire carries wire_llr and llr holds the sums that the decoder sees
    bit combined;
    bit wire_own;
    int wire_llr[5120];

    // Expected result
    brc_outcome_e exp_outcome;
    brc_reason_e exp_reason;
    int exp_err_count;
    int exp_rho;
    int model_rc;
    int model_word[512];
    int exp_sym[$];
    bit exp_era[$];
    bit exp_soft;
    int exp_tv;
    int exp_rel[$];
    int exp_margin;
    int exp_rel_rule;
    brc_out_word out;

    // Soft engine from the completion record, -1 until a record is read
    int rec_engine;

    // Timing, and the cycles from the last input beat to the deadline that was checked
    longint t_first_in;
    longint t_last_in;
    longint t_last_out;
    int latency;
    int window;
    int stall_cycles;
    int first_stall_beat;

    function new();
      id = 0;
      stream = 0;
      profile = 0;
      tag = 0;
      n = 0;
      k = 0;
      shape = SHAPE_NORMAL;
      shape_beats = 0;
      inj_errors = 0;
      inj_erasures = 0;
      within_capability = 0;
      cw_is_codeword = 0;
      exp_outcome = OUTCOME_CLEAN;
      exp_reason = REASON_NONE;
      exp_err_count = 0;
      exp_rho = 0;
      model_rc = 0;
      soft_possible = 0;
      soft_need = SOFT_ANY;
      soft_known = 0;
      soft_rc = 0;
      soft_tv = -1;
      soft_err_count = 0;
      soft_eta_job = 0;
      integrity_any_data = 0;
      combined = 0;
      wire_own = 0;
      exp_soft = 0;
      exp_tv = 0;
      exp_margin = 0;
      exp_rel_rule = -1;
      out = null;
      rec_engine = -1;
      t_first_in = -1;
      t_last_in = -1;
      t_last_out = -1;
      latency = -1;
      window = -1;
      stall_cycles = 0;
      first_stall_beat = -1;
      foreach (cw[i]) cw[i] = 0;
      foreach (llr[i]) llr[i] = 0;
      foreach (model_word[i]) model_word[i] = 0;
      foreach (rx_hard[i]) rx_hard[i] = 0;
      foreach (rx_erased[i]) rx_erased[i] = 0;
      foreach (rx_rel[i]) rx_rel[i] = 0;
      foreach (soft_word[i]) soft_word[i] = 0;
      foreach (wire_llr[i]) wire_llr[i] = 0;
    endfunction

    function string describe();
      return $sformatf(
          "word %0d stream %0d tag 0x%04h profile %0d (%0d,%0d) errors %0d erasures %0d shape %s%s",
          id,
          stream,
          tag,
          profile,
          n,
          k,
          inj_errors,
          inj_erasures,
          shape.name(),
          combined ? " combined" : ""
      );
    endfunction

    // Expected symbols in wire order, message first
    function void set_expected(int word[512], bit all_erased);
      int lowest;
      lowest = prof.out_parity ? 0 : (n - k);
      exp_sym.delete();
      exp_era.delete();
      for (int i = n - 1; i >= lowest; i--) begin
        exp_sym.push_back(word[i]);
        if (exp_outcome == OUTCOME_UNCORRECTABLE)
          exp_era.push_back(all_erased || rx_erased[i] != 0);
        else exp_era.push_back(1'b0);
      end
    endfunction

    // Erasure flag of a position on the output
    function bit erased_on_output(int pos);
      if (exp_outcome != OUTCOME_UNCORRECTABLE) return 0;
      return exp_reason inside {REASON_PROFILE, REASON_INTEGRITY} || rx_erased[pos] != 0;
    endfunction

    // Expected reliabilities in wire order and the margin, from the model and the word's own
    // profile snapshot, once the outcome is settled
    function void set_expected_rel();
      int erased_out[512];
      int rel_table[MODEL_REL_TABLE_LEN];
      int rel_out[512];
      int kind;
      int lowest;
      if (exp_outcome == OUTCOME_UNCORRECTABLE) kind = MODEL_REL_UNCORRECTABLE;
      else if (exp_soft) kind = MODEL_REL_SOFT;
      else kind = MODEL_REL_HARD;
      foreach (erased_out[i]) erased_out[i] = (i < n) ? int'(erased_on_output(i)) : 0;
      rel_table_of(prof, rel_table);
      exp_rel_rule = brc_model_reliability(n, k, kind, exp_rho, rx_hard, rx_rel, rx_erased,
                                           erased_out, model_word, rel_table, rel_out, exp_margin);
      lowest = prof.out_parity ? 0 : (n - k);
      exp_rel.delete();
      for (int i = n - 1; i >= lowest; i--) exp_rel.push_back(rel_out[i]);
    endfunction

    // Rule behind the expected reliability of a position, for the cover points
    function int lane_rule(int pos);
      bit changed;
      if (erased_on_output(pos)) return REL_LANE_ERASED;
      changed = model_word[pos] != rx_hard[pos];
      case (exp_rel_rule)
        MODEL_RULE_SOFT: return changed ? REL_LANE_SOFT_FIX : REL_LANE_SOFT_KEEP;
        MODEL_RULE_UNCHECKED, MODEL_RULE_UNCORRECTABLE:
        return (rx_rel[pos] < prof.unc_cap) ? REL_LANE_CAPPED_BELOW : REL_LANE_CAPPED_AT;
        default: return (changed ? REL_LANE_FIX : REL_LANE_KEEP) + exp_rel_rule;
      endcase
    endfunction

    // Run the model's soft decoder once, on first use
    function void soft_model();
      int tv;
      int err;
      int eta_job;
      if (soft_known) return;
      soft_rc =
          brc_model_soft_decode(n, k, prof.eta, prof.thresh, llr, soft_word, tv, err, eta_job);
      soft_tv = tv;
      soft_err_count = err;
      soft_eta_job = eta_job;
      soft_known = 1;
    endfunction

    // Test vector of an index: the ranked positions whose mask bit is set take their second
    // symbol
    function void test_vector(int index, output int vector[512]);
      int hard[512];
      int rel[512];
      int weak_bit[512];
      int erased[512];
      int pos[48];
      int rank[48];
      int mask;
      brc_model_metrics(n, prof.thresh, llr, hard, rel, weak_bit, erased);
      void'(brc_model_unreliable_set(n, k, prof.eta, prof.thresh, llr, pos, rank));
      mask   = index ^ (index >> 1);
      vector = hard;
      for (int j = 0; j < n - k; j++) begin
        if (pos[j] >= 0 && rank[j] >= 0 && mask[rank[j]])
          vector[pos[j]] = hard[pos[j]] ^ (1 << weak_bit[pos[j]]);
      end
    endfunction
  endclass

  // One word as collected at the output
  class brc_out_word;
    int sym[$];
    bit era[$];
    int rel[$];
    int invalid_lanes;
    brc_out_side_t side;
    int beats;
    longint t_first;
    longint t_last;
    string format_error;

    function new();
      beats = 0;
      invalid_lanes = 0;
      side = '0;
      t_first = -1;
      t_last = -1;
      format_error = "";
    endfunction
  endclass

  // Outcome and reason as one value for the cover point
  localparam int REASON_CODES = 8;
  localparam int PAIR_CLEAN = int'(OUTCOME_CLEAN) * REASON_CODES;
  localparam int PAIR_CORRECTED = int'(OUTCOME_CORRECTED) * REASON_CODES;
  localparam int PAIR_UNCORRECTABLE = int'(OUTCOME_UNCORRECTABLE) * REASON_CODES;

  function automatic int pair_code(brc_outcome_e outcome, brc_reason_e reason);
    return int'(outcome) * REASON_CODES + int'(reason);
  endfunction

  // Cover points
  class brc_cov;
    int err_count;
    int erasures;
    int outcome;
    int reason;
    int outcome_reason;
    int profile;
    int fill;
    int backpressure;
    int shape;
    int kind;
    int dropped;
    int irq_source;
    int urgency;
    int race;
    int soft_path;
    int lane_rel;
    int word_rel;
    int adapt;

    // Plain tallies, printed at the end because not every simulator reports covergroups
    int hit_err[25];
    int hit_era_exact48;
    int hit_era_over;
    int hit_era_some;
    int hit_outcome_reason[3][8];
    int hit_profile[4];
    int hit_fill[4];
    int hit_backpressure;
    int hit_shape[3];
    int hit_dropped[2];
    int hit_irq[IRQ_W];
    int hit_urgency[URG_CASES];
    int hit_race[RACES];
    int hit_soft[8];
    int hit_lane_rel[REL_LANE_RULES];
    int hit_word_rel[REL_WORD_RULES];
    int hit_adapt[ADAPT_COV_CASES];

    covergroup cg;
      cp_err: coverpoint err_count iff (kind == COV_WORD) {bins count[] = {[0 : 24]};}
      cp_erasures: coverpoint erasures iff (kind == COV_WORD) {
        bins none = {0};
        bins some = {[1 : 46]};
        bins e47 = {47};
        bins e48 = {48};
        bins over = {[49 : 512]};
      }
      cp_outcome: coverpoint outcome iff (kind == COV_WORD) {
        bins clean = {0}; bins corrected = {1}; bins uncorrectable = {2};
      }
      cp_reason: coverpoint reason iff (kind == COV_WORD) {bins reason[] = {[0 : 7]};}

      // Cover outcome and reason as one value with a bin for each legal pair. The simulator
      // ignores ignore_bins in a cross.
      cp_outcome_reason: coverpoint outcome_reason iff (kind == COV_WORD) {
        bins clean = {PAIR_CLEAN + int'(REASON_NONE)};
        bins corrected = {PAIR_CORRECTED + int'(REASON_NONE)};
        bins length = {PAIR_UNCORRECTABLE + int'(REASON_LENGTH)};
        bins profile = {PAIR_UNCORRECTABLE + int'(REASON_PROFILE)};
        bins erasures = {PAIR_UNCORRECTABLE + int'(REASON_ERASURES)};
        bins not_admitted = {PAIR_UNCORRECTABLE + int'(REASON_NOT_ADMITTED)};
        bins soft_failed = {PAIR_UNCORRECTABLE + int'(REASON_SOFT_FAILED)};
        bins integrity = {PAIR_UNCORRECTABLE + int'(REASON_INTEGRITY)};
        bins expired = {PAIR_UNCORRECTABLE + int'(REASON_EXPIRED)};
      }
      cp_soft: coverpoint soft_path iff (kind == COV_WORD) {
        bins hard_only = {0}; bins admitted = {1};
      }
      cp_profile: coverpoint profile iff (kind == COV_WORD) {bins profile[] = {[0 : 3]};}
      cp_fill: coverpoint fill iff (kind == COV_WORD) {bins fill[] = {[0 : 3]};}
      cp_backpressure: coverpoint backpressure iff (kind == COV_WORD) {bins seen = {1};}
      cp_shape: coverpoint shape iff (kind == COV_WORD) {
        bins normal = {0}; bins early_last = {1}; bins missing_last = {2};
      }
      cp_dropped: coverpoint dropped iff (kind == COV_RECORDS) {
        bins held_only = {0}; bins dropped = {1};
      }
      cp_irq: coverpoint irq_source iff (kind == COV_IRQ) {
        bins rec_avail = {IRQ_REC_AVAIL};
        bins rec_drop = {IRQ_REC_DROP};
        bins length = {IRQ_LENGTH};
        bins uncorrectable = {IRQ_UNCORRECTABLE};
        bins applied = {IRQ_APPLIED};
      }
      cp_urgency: coverpoint urgency iff (kind == COV_URGENCY) {
        bins join_empty = {URG_JOIN_EMPTY};
        bins short_behind_long = {URG_SHORT_BEHIND_LONG};
        bins long_behind_short = {URG_LONG_BEHIND_SHORT};
        bins equal = {URG_EQUAL};
        bins join_at_leave = {URG_JOIN_AT_LEAVE};
        bins join_at_free = {URG_JOIN_AT_FREE};
      }
      cp_race: coverpoint race iff (kind == COV_RACE) {
        bins pop_push_empty = {RACE_POP_PUSH_EMPTY};
        bins pop_push = {RACE_POP_PUSH};
        bins pop_push_full = {RACE_POP_PUSH_FULL};
        bins w1c_set = {RACE_W1C_SET};
        bins clear_increment = {RACE_CLEAR_INCREMENT};
      }

      // Table entry behind an output lane's reliability
      cp_lane_rel: coverpoint lane_rel iff (kind == COV_LANE_REL) {
        bins rel_keep0 = {REL_LANE_KEEP};
        bins rel_keep1 = {REL_LANE_KEEP + 1};
        bins rel_keep2 = {REL_LANE_KEEP + 2};
        bins rel_keep3 = {REL_LANE_KEEP + 3};
        bins rel_fix0 = {REL_LANE_FIX};
        bins rel_fix1 = {REL_LANE_FIX + 1};
        bins rel_fix2 = {REL_LANE_FIX + 2};
        bins rel_fix3 = {REL_LANE_FIX + 3};
        bins rel_soft_keep = {REL_LANE_SOFT_KEEP};
        bins rel_soft_fix = {REL_LANE_SOFT_FIX};
        bins rel_capped_below = {REL_LANE_CAPPED_BELOW};
        bins rel_capped_at = {REL_LANE_CAPPED_AT};
        bins rel_erased = {REL_LANE_ERASED};
        bins rel_invalid = {REL_LANE_INVALID};
      }
      cp_word_rel: coverpoint word_rel iff (kind == COV_WORD_REL) {
        bins hard_class0 = {0};
        bins hard_class1 = {1};
        bins hard_class2 = {2};
        bins hard_class3 = {3};
        bins unchecked = {MODEL_RULE_UNCHECKED};
        bins soft_corrected = {MODEL_RULE_SOFT};
        bins uncorrectable = {MODEL_RULE_UNCORRECTABLE};
      }
      cp_adapt: coverpoint adapt iff (kind == COV_ADAPT) {
        bins keep = {ADAPT_COV_KEEP};
        bins step_back = {ADAPT_COV_STEP_BACK};
        bins probe = {ADAPT_COV_PROBE};
        bins held_no_failure = {ADAPT_COV_HELD_NO_FAIL};
        bins reverse_at_min = {ADAPT_COV_REVERSE_MIN};
        bins reverse_at_max = {ADAPT_COV_REVERSE_MAX};
        bins step_to_min = {ADAPT_COV_AT_MIN};
        bins step_to_max = {ADAPT_COV_AT_MAX};
        bins bound_irq = {ADAPT_COV_IRQ};
      }
    endgroup

    function new();
      cg = new();
      foreach (hit_err[i]) hit_err[i] = 0;
      foreach (hit_outcome_reason[i, j]) hit_outcome_reason[i][j] = 0;
      foreach (hit_profile[i]) hit_profile[i] = 0;
      foreach (hit_fill[i]) hit_fill[i] = 0;
      foreach (hit_shape[i]) hit_shape[i] = 0;
      foreach (hit_dropped[i]) hit_dropped[i] = 0;
      foreach (hit_irq[i]) hit_irq[i] = 0;
      foreach (hit_urgency[i]) hit_urgency[i] = 0;
      foreach (hit_race[i]) hit_race[i] = 0;
      foreach (hit_soft[i]) hit_soft[i] = 0;
      foreach (hit_lane_rel[i]) hit_lane_rel[i] = 0;
      foreach (hit_word_rel[i]) hit_word_rel[i] = 0;
      foreach (hit_adapt[i]) hit_adapt[i] = 0;
      kind = COV_WORD;
      hit_era_exact48 = 0;
      hit_era_over = 0;
      hit_era_some = 0;
      hit_backpressure = 0;
    endfunction

    function void sample_word(brc_word w, bit saw_backpressure);
      kind = COV_WORD;
      err_count = w.exp_err_count;
      erasures = w.exp_rho;
      outcome = int'(w.exp_outcome);
      reason = int'(w.exp_reason);
      outcome_reason = pair_code(w.exp_outcome, w.exp_reason);
      profile = w.profile;
      fill = (4 - (w.n % 4)) % 4;
      backpressure = saw_backpressure;
      shape = int'(w.shape);
      soft_path = w.exp_soft;
      cg.sample();
      if (w.exp_soft) hit_soft[reason]++;

      if (w.exp_outcome != OUTCOME_UNCORRECTABLE && err_count <= 24) hit_err[err_count]++;
      if (erasures == 48) hit_era_exact48++;
      else if (erasures > 48) hit_era_over++;
      else if (erasures > 0) hit_era_some++;
      hit_outcome_reason[outcome][reason]++;
      hit_profile[profile]++;
      hit_fill[fill]++;
      if (saw_backpressure) hit_backpressure++;
      hit_shape[shape]++;
    endfunction

    // Word rule once, and each lane rule once per word that shows it
    function void sample_rel(brc_word w, brc_out_word o);
      int lanes[REL_LANE_RULES];
      if (w.exp_rel_rule < 0) return;
      kind = COV_WORD_REL;
      word_rel = w.exp_rel_rule;
      cg.sample();
      hit_word_rel[word_rel]++;
      foreach (lanes[r]) lanes[r] = 0;
      for (int j = 0; j < w.exp_rel.size(); j++) lanes[w.lane_rule(w.n-1-j)]++;
      lanes[REL_LANE_INVALID] = o.invalid_lanes;
      kind = COV_LANE_REL;
      foreach (lanes[r]) begin
        if (lanes[r] == 0) continue;
        lane_rel = r;
        cg.sample();
        hit_lane_rel[r] += lanes[r];
      end
    endfunction

    function void sample_records(bit saw_drop);
      kind = COV_RECORDS;
      dropped = saw_drop;
      cg.sample();
      hit_dropped[saw_drop]++;
    endfunction

    function void sample_irq(int source);
      kind = COV_IRQ;
      irq_source = source;
      cg.sample();
      hit_irq[source]++;
    endfunction

    function void sample_urgency(int urgency_case);
      kind = COV_URGENCY;
      urgency = urgency_case;
      cg.sample();
      hit_urgency[urgency_case]++;
    endfunction

    function void sample_adapt(int adapt_case);
      kind = COV_ADAPT;
      adapt = adapt_case;
      cg.sample();
      hit_adapt[adapt_case]++;
    endfunction

    function void sample_race(int race_case);
      kind = COV_RACE;
      race = race_case;
      cg.sample();
      hit_race[race_case]++;
    endfunction

    function void report();
      string line;
      int covered;
      brc_outcome_e outcome_name;
      brc_reason_e reason_name;
      covered = 0;
      foreach (hit_err[i]) if (hit_err[i] > 0) covered++;
      $display("cover: corrected error counts 0..24 hit %0d of 25", covered);
      line = "";
      foreach (hit_err[i]) line = {line, $sformatf(" %0d:%0d", i, hit_err[i])};
      $display("cover:  %s", line);
      $display("cover: erasures 1..47 %0d, exactly 48 %0d, over 48 %0d", hit_era_some,
               hit_era_exact48, hit_era_over);
      for (int o = 0; o < 3; o++) begin
        for (int r = 0; r < 8; r++) begin
          if (hit_outcome_reason[o][r] > 0) begin
            outcome_name = brc_outcome_e'(o);
            reason_name  = brc_reason_e'(r);
            $display("cover: outcome %s reason %s: %0d", outcome_name.name(), reason_name.name(),
                     hit_outcome_reason[o][r]);
          end
        end
      end
      $display("cover: profiles %0d %0d %0d %0d, fill 0..3 %0d %0d %0d %0d", hit_profile[0],
               hit_profile[1], hit_profile[2], hit_profile[3], hit_fill[0], hit_fill[1],
               hit_fill[2], hit_fill[3]);
      $display(
          "cover: output backpressure seen %0d, shapes normal %0d early tlast %0d missing tlast %0d",
          hit_backpressure, hit_shape[0], hit_shape[1], hit_shape[2]);
      $display("cover: records held only %0d, dropped %0d", hit_dropped[0], hit_dropped[1]);
      $display("cover: soft path corrected %0d, soft failed %0d, integrity %0d, expired %0d",
               hit_soft[REASON_NONE], hit_soft[REASON_SOFT_FAILED], hit_soft[REASON_INTEGRITY],
               hit_soft[REASON_EXPIRED]);
      $display(
          "cover: irq sources rec_avail %0d rec_drop %0d length %0d uncorrectable %0d applied %0d",
          hit_irq[IRQ_REC_AVAIL], hit_irq[IRQ_REC_DROP], hit_irq[IRQ_LENGTH],
          hit_irq[IRQ_UNCORRECTABLE], hit_irq[IRQ_APPLIED]);
      $display(
          "cover: urgency join empty %0d, short behind long %0d, long behind short %0d, equal %0d, at leave %0d, at free %0d",
          hit_urgency[URG_JOIN_EMPTY], hit_urgency[URG_SHORT_BEHIND_LONG],
          hit_urgency[URG_LONG_BEHIND_SHORT], hit_urgency[URG_EQUAL],
          hit_urgency[URG_JOIN_AT_LEAVE], hit_urgency[URG_JOIN_AT_FREE]);
      $display(
          "cover: same cycle pop and push (empty %0d, partial %0d, full %0d), W1C and set %0d, clear and increment %0d",
          hit_race[RACE_POP_PUSH_EMPTY], hit_race[RACE_POP_PUSH], hit_race[RACE_POP_PUSH_FULL],
          hit_race[RACE_W1C_SET], hit_race[RACE_CLEAR_INCREMENT]);
      $display(
          "cover: reliability words class 0..3 %0d %0d %0d %0d, unchecked %0d, soft corrected %0d, uncorrectable %0d",
          hit_word_rel[0], hit_word_rel[1], hit_word_rel[2], hit_word_rel[3],
          hit_word_rel[MODEL_RULE_UNCHECKED], hit_word_rel[MODEL_RULE_SOFT],
          hit_word_rel[MODEL_RULE_UNCORRECTABLE]);
      $display(
          "cover: reliability lanes keep 0..3 %0d %0d %0d %0d, fix 0..3 %0d %0d %0d %0d, soft keep %0d, soft fix %0d",
          hit_lane_rel[REL_LANE_KEEP], hit_lane_rel[REL_LANE_KEEP+1],
          hit_lane_rel[REL_LANE_KEEP+2], hit_lane_rel[REL_LANE_KEEP+3],
          hit_lane_rel[REL_LANE_FIX], hit_lane_rel[REL_LANE_FIX+1], hit_lane_rel[REL_LANE_FIX+2],
          hit_lane_rel[REL_LANE_FIX+3], hit_lane_rel[REL_LANE_SOFT_KEEP],
          hit_lane_rel[REL_LANE_SOFT_FIX]);
      $display(
          "cover: reliability lanes capped below %0d, at the cap %0d, erased %0d, invalid %0d",
          hit_lane_rel[REL_LANE_CAPPED_BELOW], hit_lane_rel[REL_LANE_CAPPED_AT],
          hit_lane_rel[REL_LANE_ERASED], hit_lane_rel[REL_LANE_INVALID]);
      $display(
          "cover: adaptation keep %0d, step back %0d, probe %0d, held without failure %0d, reverse at min %0d, at max %0d",
          hit_adapt[ADAPT_COV_KEEP], hit_adapt[ADAPT_COV_STEP_BACK], hit_adapt[ADAPT_COV_PROBE],
          hit_adapt[ADAPT_COV_HELD_NO_FAIL], hit_adapt[ADAPT_COV_REVERSE_MIN],
          hit_adapt[ADAPT_COV_REVERSE_MAX]);
      $display("cover: adaptation step to min %0d, step to max %0d, bound interrupt %0d",
               hit_adapt[ADAPT_COV_AT_MIN], hit_adapt[ADAPT_COV_AT_MAX], hit_adapt[ADAPT_COV_IRQ]);
    endfunction
  endclass

  // Stimulus and expected values
  typedef class brc_adapt;

  class brc_stim;
    brc_rng rng;
    brc_adapt adapt;
    brc_tb_profile_t prof[PROFILES];
    int next_id;
    int next_tag;
    bit soft_build;

    function new(brc_rng rng);
      this.rng = rng;
      next_id = 0;
      next_tag = 0;
      soft_build = 0;
      adapt = null;
      reset_profiles();
    endfunction

    function void reset_profiles();
      prof[0] = tb_profile_of(PROFILE_RESET0);
      for (int p = 1; p < PROFILES; p++) prof[p] = tb_profile_of(PROFILE_RESET_OFF);
    endfunction

    // New word of a profile with a random message and clean LLRs
    function brc_word new_word(int stream, int profile);
      brc_word w;
      int msg[512];
      int rc;
      w = new();
      w.id = next_id++;
      w.tag = next_tag;
      next_tag = (next_tag + 1) & 16'hFFFF;
      w.stream = stream;
      w.profile = profile;
      w.prof = prof[profile];
      if (adapt != null && w.prof.adapt_en) w.prof.thresh = adapt.current_tau(profile);
      w.n = w.prof.n;
      w.k = w.prof.k;
      foreach (msg[i]) msg[i] = (i < w.k) ? rng.range(0, 1023) : 0;

      // A disabled illegal profile has no code; send random symbols
      if (tb_profile_legal(w.prof)) begin
        rc = brc_model_encode(w.n, w.k, msg, w.cw);
        if (rc != 0) $display("ERROR: model refused to encode (%0d,%0d)", w.n, w.k);
        w.cw_is_codeword = (rc == 0);
      end else begin
        foreach (w.cw[i]) w.cw[i] = (i < w.n) ? rng.range(0, 1023) : 0;
      end
      clean_llr(w);
      return w;
    endfunction

    // Word cut from a codeword of the same generator that is longer by extra symbols, so the
    // decoder sees errors at positions n and above (fill or never sent)
    function brc_word new_word_from_longer(int stream, int profile, int extra);
      brc_word w;
      int msg[512];
      int longer[512];
      int rc;
      w = new_word(stream, profile);
      foreach (msg[i]) msg[i] = (i < w.k + extra) ? rng.range(0, 1023) : 0;
      msg[w.k+rng.range(0, extra-1)] = rng.range(1, 1023);
      rc = brc_model_encode(w.n + extra, w.k + extra, msg, longer);
      if (rc != 0) $display("ERROR: model refused to encode (%0d,%0d)", w.n + extra, w.k + extra);
      foreach (w.cw[i]) w.cw[i] = (i < w.n) ? longer[i] : 0;
      w.cw_is_codeword = 0;
      clean_llr(w);
      return w;
    endfunction

    // Magnitude that is not weak against the threshold
    function int strong_magnitude(int thresh);
      int low;
      low = (thresh < 1) ? 1 : thresh;
      if (rng.chance(5)) return 16;
      return rng.range(low, 15);
    endfunction

    function int llr_for(int bit_value, int magnitude);
      if (bit_value != 0) return -magnitude;
      if (magnitude > 15) return 15;
      return magnitude;
    endfunction

    // Clean LLRs; some symbols carry one weak bit, which must not erase them
    function void clean_llr(brc_word w);
      int bit_value;
      int weak_bit;
      for (int i = 0; i < 512; i++) begin
        weak_bit = -1;
        if (i < w.n && w.prof.thresh > 0 && rng.chance(3)) weak_bit = rng.range(0, 9);
        for (int b = 0; b < 10; b++) begin
          bit_value = (w.cw[i] >> b) & 1;
          if (i >= w.n) w.llr[10*i+b] = 0;
          else if (b == weak_bit)
            w.llr[10*i+b] = llr_for(bit_value, rng.range(bit_value, w.prof.thresh - 1));
          else w.llr[10*i+b] = llr_for(bit_value, strong_magnitude(w.prof.thresh));
        end
      end
    endfunction

    // Pick distinct positions in [0, n)
    function void pick_positions(int n, int count, ref int positions[$]);
      int taken[512];
      int pos;
      foreach (taken[i]) taken[i] = 0;
      positions.delete();
      if (count > n) count = n;
      while (positions.size() < count) begin
        pos = rng.range(0, n - 1);
        if (!taken[pos]) begin
          taken[pos] = 1;
          positions.push_back(pos);
        end
      end
    endfunction

    // Wrong hard decision on a symbol, every bit strong
    function void make_error(brc_word w, int pos);
      int pattern;
      int bit_value;
      pattern = rng.range(1, 1023);
      for (int b = 0; b < 10; b++) begin
        bit_value = ((w.cw[pos] ^ pattern) >> b) & 1;
        w.llr[10*pos+b] = llr_for(bit_value, strong_magnitude(w.prof.thresh));
      end
    endfunction

    // Two or more weak bits; the hard decision may or may not be right
    function void make_erasure(brc_word w, int pos);
      int weak_count;
      int chosen[$];
      int bit_value;
      weak_count = rng.chance(50) ? 2 : rng.range(2, 10);
      for (int b = 0; b < 10; b++) begin
        bit_value = (w.cw[pos] >> b) & 1;
        w.llr[10*pos+b] = llr_for(bit_value, strong_magnitude(w.prof.thresh));
      end
      chosen.delete();
      while (chosen.size() < weak_count) begin
        int b;
        b = rng.range(0, 9);
        if (!(b inside {chosen})) chosen.push_back(b);
      end
      foreach (chosen[j]) begin
        int magnitude;
        magnitude = rng.range(0, w.prof.thresh - 1);
        w.llr[10*pos+chosen[j]] = rng.chance(50) ? magnitude : -magnitude;
      end
    endfunction

    // Directed injection of errors and erasures at random positions
    function void inject(brc_word w, int errors, int erasures);
      int positions[$];
      pick_positions(w.n, errors + erasures, positions);
      foreach (positions[j]) begin
        if (j < erasures) make_erasure(w, positions[j]);
        else make_error(w, positions[j]);
      end
      w.inj_errors   = errors;
      w.inj_erasures = erasures;
    endfunction

    // Reliability ties: every bit of a run of symbols has the same magnitude
    function void make_ties(brc_word w, int count, int magnitude);
      int positions[$];
      pick_positions(w.n, count, positions);
      foreach (positions[j]) begin
        for (int b = 0; b < 10; b++) begin
          w.llr[10*positions[j]+b] = llr_for((w.cw[positions[j]] >> b) & 1, magnitude);
        end
      end
    endfunction

    // LLRs from the model's channel
    function void channel(brc_word w, int kind, int snr_centi_db, int burst_param);
      int llr[5120];
      int symbol_errors;
      symbol_errors = brc_model_channel(rng.range(1, 32'h7FFFFFFF), kind, snr_centi_db, burst_param,
                                        w.n, w.k, w.cw, llr);
      w.llr = llr;
      w.inj_errors = symbol_errors;
      w.inj_erasures = -1;
    endfunction

    // LLRs from the model's adaptation channel; word seeds follow on so that the model can count
    // the failures of a fixed threshold over the same words
    function void adapt_channel(brc_word w, int setting, int seed);
      int llr[5120];
      int symbol_errors;
      symbol_errors = brc_model_adapt_channel(seed, setting, w.n, w.k, w.cw, llr);
      if (symbol_errors < 0) $display("ERROR: model refused adaptation channel %0d", setting);
      w.llr = llr;
      w.inj_errors = symbol_errors;
      w.inj_erasures = -1;
      predict(w);
    endfunction

    // Re-read of a retained word: the wire keeps the word's own LLRs and the decoder sees their
    // saturated sum with the retained ones
    function void combine(brc_word w, int retained[5120]);
      int sum[5120];
      if (!w.wire_own) w.wire_llr = w.llr;
      w.wire_own = 1;
      brc_model_combine(w.n, retained, w.wire_llr, sum);
      w.llr = sum;
      w.combined = 1;
      predict(w);
    endfunction

    // Expected output from the model
    function void predict(brc_word w);
      int hard[512];
      int rel[512];
      int weakest[512];
      int erased[512];
      int word_out[512];
      int err_count;
      int rho;
      int received;
      bit all_erased;

      brc_model_metrics(w.n, w.prof.thresh, w.llr, hard, rel, weakest, erased);
      rho = 0;
      for (int i = 0; i < w.n; i++) rho += erased[i];

      // Errors against the sent codeword decide whether it must come back
      err_count = 0;
      for (int i = 0; i < w.n; i++) if (!erased[i] && hard[i] != w.cw[i]) err_count++;
      w.within_capability = w.cw_is_codeword && w.prof.enable && w.shape == SHAPE_NORMAL &&
          (2 * err_count + rho <= w.n - w.k);

      // Symbols never received are zero and erased
      if (w.shape == SHAPE_EARLY_LAST) begin
        received = 4 * w.shape_beats;
        for (int i = 0; i < w.n - received; i++) begin
          hard[i]   = 0;
          erased[i] = 1;
        end
        rho = 0;
        for (int i = 0; i < w.n; i++) rho += erased[i];
      end

      w.exp_rho = rho;
      w.exp_err_count = 0;
      w.exp_soft = 0;
      w.exp_tv = 0;
      w.soft_possible = 0;
      w.soft_known = 0;
      all_erased = 0;
      word_out = hard;

      if (!w.prof.enable) begin
        w.model_rc = -2;
        w.exp_outcome = OUTCOME_UNCORRECTABLE;
        w.exp_reason = REASON_PROFILE;
        all_erased = 1;
      end else if (w.shape != SHAPE_NORMAL) begin
        w.model_rc = -3;
        w.exp_outcome = OUTCOME_UNCORRECTABLE;
        w.exp_reason = REASON_LENGTH;
      end else begin
        w.model_rc = brc_model_hard_decode(w.n, w.k, hard, erased, word_out, err_count, rho);
        w.exp_rho  = rho;
        case (w.model_rc)
          MODEL_CLEAN: begin
            w.exp_outcome = OUTCOME_CLEAN;
            w.exp_reason  = REASON_NONE;
          end
          MODEL_CORRECTED: begin
            w.exp_outcome   = OUTCOME_CORRECTED;
            w.exp_reason    = REASON_NONE;
            w.exp_err_count = err_count;
          end
          MODEL_TOO_MANY_ERASURES: begin
            w.exp_outcome = OUTCOME_UNCORRECTABLE;
            w.exp_reason = REASON_ERASURES;
            word_out = hard;
          end
          default: begin
            // Not admitted unless the soft path takes it; the scoreboard settles which
            w.exp_outcome = OUTCOME_UNCORRECTABLE;
            w.exp_reason = REASON_NOT_ADMITTED;
            word_out = hard;
            w.soft_possible = soft_build && w.prof.soft_en && (rho <= w.n - w.k - 2);
          end
        endcase
      end
      w.model_word = word_out;
      w.rx_hard = hard;
      w.rx_erased = erased;
      w.rx_rel = rel;
      w.set_expected(word_out, all_erased);
    endfunction
  endclass

  // Scoreboard: per-stream order, exactly once, model comparison, invariants
  class brc_scoreboard;
    brc_word pending[STREAMS][$];
    brc_word done[$];
    brc_cov cov;
    int errors;
    int compared;
    int tally[COUNTERS];
    bit check_deadline;
    bit saw_backpressure;
    int max_report;

    // Active profile sets as the register writes and the APPLYs leave them
    brc_adapt tracker;

    // Soft outcomes of words that failed the hard verdict with the soft path possible
    int soft_corrected;
    int soft_failed;
    int soft_expired;
    int soft_integrity;
    int soft_not_admitted;

    function new(brc_cov cov);
      this.cov = cov;
      errors = 0;
      compared = 0;
      check_deadline = 1;
      saw_backpressure = 0;
      max_report = 8;
      tracker = null;
      foreach (tally[i]) tally[i] = 0;
      clear_soft();
    endfunction

    // Cycles from a word's last input beat to its deadline, from the active set that its first
    // beat saw: DEADLINE for an enabled profile, max(DEADLINE, DL_min) for one that is not
    function int window_of(brc_word w);
      if (tracker == null) return w.prof.deadline;
      return tracker.window_of(w);
    endfunction

    function void clear_soft();
      soft_corrected = 0;
      soft_failed = 0;
      soft_expired = 0;
      soft_integrity = 0;
      soft_not_admitted = 0;
    endfunction

    function string soft_summary();
      return $sformatf(
          "soft corrected %0d, soft failed %0d, expired %0d, integrity %0d, not admitted %0d",
          soft_corrected,
          soft_failed,
          soft_expired,
          soft_integrity,
          soft_not_admitted
      );
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR: [cycle %0d] %s", tb_cycle, text);
    endfunction

    function void expect_word(brc_word w);
      pending[w.stream].push_back(w);
    endfunction

    function int outstanding();
      int count;
      count = 0;
      foreach (pending[s]) count += pending[s].size();
      return count;
    endfunction

    // Words lost by a reset are dropped from the expectations
    function int flush();
      int count;
      count = outstanding();
      foreach (pending[s]) pending[s].delete();
      foreach (tally[i]) tally[i] = 0;
      return count;
    endfunction

    function void count_outcome(brc_word w);
      if (w.exp_outcome == OUTCOME_CLEAN) tally[CNT_HARD_CLEAN]++;
      else if (w.exp_outcome == OUTCOME_CORRECTED && w.exp_soft) tally[CNT_SOFT_CORRECTED]++;
      else if (w.exp_outcome == OUTCOME_CORRECTED) tally[CNT_HARD_CORRECTED]++;
      else begin
        case (w.exp_reason)
          REASON_LENGTH: tally[CNT_UNC_LENGTH]++;
          REASON_PROFILE: tally[CNT_UNC_PROFILE]++;
          REASON_ERASURES: tally[CNT_UNC_ERASURES]++;
          REASON_NOT_ADMITTED: tally[CNT_UNC_NOT_ADMITTED]++;
          REASON_SOFT_FAILED: tally[CNT_UNC_SOFT_FAILED]++;
          REASON_INTEGRITY: tally[CNT_UNC_INTEGRITY]++;
          REASON_EXPIRED: tally[CNT_UNC_EXPIRED]++;
          default: ;
        endcase
      end
      if (w.combined) tally[CNT_COMBINED]++;
    endfunction

    // Settle what a word that failed the hard verdict must look like, from whether the port
    // shows it admitted. Admission, expiry and completion depend on timing, so any of them is
    // accepted unless the test requires one; the result itself must match the model.
    function void resolve_soft(brc_word w, brc_out_word o);
      string where;
      if (!w.soft_possible) return;
      where = w.describe();
      if (!o.side.path.soft_dec) begin
        soft_not_admitted++;
        if (w.soft_need inside {SOFT_ADMIT, SOFT_RESULT, SOFT_EXPIRE, SOFT_INTEGRITY})
          fail($sformatf(
               "%s: left with reason %s and no soft decode, the test requires admission",
               where,
               o.side.reason.name()
               ));
        return;
      end
      w.exp_soft = 1;
      if (w.soft_need == SOFT_NOT_ADMITTED)
        fail($sformatf("%s: admitted to the soft path, the test requires it not to be", where));
      w.soft_model();
      w.exp_outcome = OUTCOME_UNCORRECTABLE;
      w.exp_err_count = 0;
      w.exp_tv = 0;
      w.model_word = w.rx_hard;
      case (o.side.reason)
        REASON_EXPIRED: begin
          soft_expired++;
          w.exp_reason = REASON_EXPIRED;
          if (w.soft_need inside {SOFT_RESULT, SOFT_INTEGRITY})
            fail($sformatf("%s: expired, the test requires the soft result", where));
        end
        REASON_INTEGRITY: begin
          soft_integrity++;
          w.exp_reason = REASON_INTEGRITY;
          if (w.soft_need != SOFT_INTEGRITY)
            fail($sformatf("%s: reason INTEGRITY with no read-back fault forced", where));
        end
        default: begin
          if (w.soft_rc == 1) begin
            w.exp_outcome = OUTCOME_CORRECTED;
            w.exp_reason = REASON_NONE;
            w.exp_err_count = w.soft_err_count;
            w.exp_tv = w.soft_tv;
            w.model_word = w.soft_word;
          end else begin
            w.exp_reason = REASON_SOFT_FAILED;
          end
          if (o.side.reason == REASON_SOFT_FAILED) soft_failed++;
          else if (o.side.outcome == OUTCOME_CORRECTED) soft_corrected++;
          if (w.soft_need == SOFT_EXPIRE)
            fail($sformatf(
                 "%s: finished (reason %s), the test requires expiry", where, o.side.reason.name()
                 ));
          if (w.soft_need == SOFT_INTEGRITY)
            fail($sformatf(
                 "%s: finished (reason %s), the test requires an integrity fault",
                 where,
                 o.side.reason.name()
                 ));
        end
      endcase
      w.set_expected(w.model_word, w.exp_reason == REASON_INTEGRITY);
    endfunction

    // A soft result lies within (n - k - rho) / 2 non-erased positions of its chosen vector.
    // Symbols that the port does not show come from the model, which the port matched.
    function void check_soft_distance(brc_word w, brc_out_word o, string where);
      int vector[512];
      int result[512];
      int distance;
      int limit;
      if (w.exp_tv < 0 || w.exp_tv >= (1 << w.soft_eta_job)) begin
        fail($sformatf(
             "%s: chosen index %0d outside the %0d test vectors",
             where,
             w.exp_tv,
             1 << w.soft_eta_job
             ));
        return;
      end
      w.test_vector(w.exp_tv, vector);
      result = w.soft_word;
      for (int j = 0; j < o.sym.size() && j < w.n; j++) result[w.n-1-j] = o.sym[j];
      distance = 0;
      for (int i = 0; i < w.n; i++) if (!w.rx_erased[i] && result[i] != vector[i]) distance++;
      limit = (w.n - w.k - w.exp_rho) / 2;
      if (distance > limit)
        fail($sformatf(
             "%s: soft result %0d symbols from test vector %0d, limit %0d",
             where,
             distance,
             w.exp_tv,
             limit
             ));
    endfunction

    // Every lane's reliability and the sideband margin against the model
    function void check_reliability(brc_word w, brc_out_word o, string where);
      int mismatches;
      if (w.exp_rel_rule < 0) begin
        fail($sformatf("%s: model refused the reliability of the expected result", where));
        return;
      end
      if (int'(o.side.margin) != w.exp_margin)
        fail($sformatf("%s: margin %0d, expected %0d", where, o.side.margin, w.exp_margin));
      mismatches = 0;
      for (int j = 0; j < o.rel.size() && j < w.exp_rel.size(); j++) begin
        if (o.rel[j] != w.exp_rel[j]) begin
          mismatches++;
          if (mismatches <= max_report)
            fail($sformatf(
                 "%s: position %0d reliability %0d, expected %0d",
                 where,
                 w.n - 1 - j,
                 o.rel[j],
                 w.exp_rel[j]
                 ));
        end
      end
      if (mismatches > max_report)
        fail($sformatf("%s: %0d reliability mismatches", where, mismatches));
    endfunction

    function void check(brc_out_word o);
      brc_word w;
      int stream;
      int position;
      int mismatches;
      int syn[48];
      int full[512];
      bit skip_data;
      string where;

      stream = int'(o.side.stream);
      if (o.format_error != "")
        fail($sformatf("stream %0d tag 0x%04h: %s", stream, o.side.tag, o.format_error));

      // Exactly once and in stream order
      if (pending[stream].size() == 0) begin
        fail($sformatf(
             "unexpected word on stream %0d tag 0x%04h (%0d beats, outcome %0d)",
             stream,
             o.side.tag,
             o.beats,
             o.side.outcome
             ));
        return;
      end
      position = -1;
      for (int j = 0; j < pending[stream].size(); j++) begin
        if (pending[stream][j].tag == int'(o.side.tag) && position < 0) position = j;
      end
      if (position < 0) begin
        fail($sformatf(
             "stream %0d: tag 0x%04h unknown or duplicated, next expected 0x%04h",
             stream,
             o.side.tag,
             pending[stream][0].tag
             ));
        return;
      end
      if (position > 0) begin
        fail($sformatf(
             "stream %0d: tag 0x%04h left ahead of %0d older words (next 0x%04h)",
             stream,
             o.side.tag,
             position,
             pending[stream][0].tag
             ));
      end
      w = pending[stream][position];
      pending[stream].delete(position);
      w.t_last_out = o.t_last;
      w.latency = int'(o.t_last - w.t_last_in);
      where = w.describe();
      compared++;
      w.out = o;
      resolve_soft(w, o);

      // Sideband
      if (o.side.outcome != w.exp_outcome)
        fail($sformatf(
             "%s: outcome %s, expected %s", where, o.side.outcome.name(), w.exp_outcome.name()));
      if (o.side.reason != w.exp_reason)
        fail($sformatf(
             "%s: reason %s, expected %s", where, o.side.reason.name(), w.exp_reason.name()));
      if (o.side.path != {w.combined, w.exp_soft})
        fail($sformatf("%s: path %b, expected %b", where, o.side.path, {w.combined, w.exp_soft}));
      if (int'(o.side.err_count) != w.exp_err_count)
        fail($sformatf("%s: err_count %0d, expected %0d", where, o.side.err_count, w.exp_err_count
             ));

      // Symbols and erasure flags
      if (o.sym.size() != w.exp_sym.size()) begin
        fail($sformatf("%s: %0d symbols out, expected %0d", where, o.sym.size(), w.exp_sym.size()));
      end
      // A forced read-back fault may leave any data in the store
      skip_data  = w.exp_reason == REASON_INTEGRITY && w.integrity_any_data;
      mismatches = 0;
      for (int j = 0; j < o.sym.size() && j < w.exp_sym.size(); j++) begin
        if ((o.sym[j] != w.exp_sym[j] && !skip_data) || o.era[j] != w.exp_era[j]) begin
          mismatches++;
          if (mismatches <= max_report)
            fail($sformatf(
                 "%s: position %0d symbol 0x%03h erased %0d, expected 0x%03h erased %0d",
                 where,
                 w.n - 1 - j,
                 o.sym[j],
                 o.era[j],
                 w.exp_sym[j],
                 w.exp_era[j]
                 ));
        end
      end
      if (mismatches > max_report) fail($sformatf("%s: %0d symbol mismatches", where, mismatches));

      // Reliabilities follow the rule even where the data may be anything
      w.set_expected_rel();
      check_reliability(w, o, where);
      cov.sample_rel(w, o);

      // Corrected and clean words are codewords
      if (w.exp_outcome != OUTCOME_UNCORRECTABLE && o.side.outcome != OUTCOME_UNCORRECTABLE) begin
        if (w.prof.out_parity && o.sym.size() == w.n) begin
          foreach (full[i]) full[i] = 0;
          for (int j = 0; j < w.n; j++) full[w.n-1-j] = o.sym[j];
          if (brc_model_syndromes(w.n, w.k, full, syn) != 1)
            fail($sformatf("%s: output word has nonzero syndromes", where));
        end else if (brc_model_syndromes(w.n, w.k, w.model_word, syn) != 1) begin
          fail($sformatf("%s: model's corrected word has nonzero syndromes", where));
        end
      end

      // Within capability the sent codeword comes back
      if (w.within_capability && w.shape == SHAPE_NORMAL && w.prof.enable) begin
        if (o.side.outcome == OUTCOME_UNCORRECTABLE)
          fail($sformatf("%s: within capability but uncorrectable", where));
        else if (o.sym.size() == w.exp_sym.size())
          for (int j = 0; j < o.sym.size(); j++)
          if (o.sym[j] != w.cw[w.n-1-j]) begin
            fail($sformatf(
                 "%s: corrected data differs from the sent codeword at %0d", where, w.n - 1 - j));
            break;
          end
      end
      if (o.side.outcome == OUTCOME_CORRECTED && o.sym.size() == w.exp_sym.size()) begin
        for (int j = 0; j < o.sym.size(); j++) begin
          if (o.sym[j] != w.model_word[w.n-1-j]) begin
            fail($sformatf(
                 "%s: marked corrected with wrong data at position %0d", where, w.n - 1 - j));
            break;
          end
        end
      end

      if (w.exp_soft && o.side.outcome == OUTCOME_CORRECTED && w.exp_outcome == OUTCOME_CORRECTED)
        check_soft_distance(w, o, where);

      // Deadline, counted from the last input beat with tready high
      w.window = window_of(w);
      if (check_deadline && w.latency > w.window)
        fail($sformatf(
             "%s: latency %0d past deadline %0d, %0d cycles late (last input beat %0d)",
             where,
             w.latency,
             w.window,
             w.latency - w.window,
             w.t_last_in
             ));

      count_outcome(w);
      cov.sample_word(w, saw_backpressure);
      done.push_back(w);
    endfunction

    function void report_pending();
      foreach (pending[s]) begin
        for (int j = 0; j < pending[s].size(); j++) begin
          fail($sformatf(
               "never completed: %s (last beat at %0d)",
               pending[s][j].describe(),
               pending[s][j].t_last_in
               ));
        end
      end
    endfunction
  endclass

  // Track-detector model on s_dec
  class brc_det_bfm;
    virtual brc_dec_in_if vif;
    brc_rng rng;
    brc_scoreboard sb;
    int gap_percent;
    bit random_idle_lanes;
    bit abort;
    longint beats;
    longint stall_cycles;
    bit busy;
    bit random_tail_user;
    int drive_count;
    brc_adapt adapt;

    function new(virtual brc_dec_in_if vif, brc_rng rng, brc_scoreboard sb);
      this.vif = vif;
      this.rng = rng;
      this.sb = sb;
      gap_percent = 0;
      random_idle_lanes = 1;
      abort = 0;
      beats = 0;
      stall_cycles = 0;
      busy = 0;
      random_tail_user = 0;
      drive_count = 0;
      adapt = null;
    endfunction

    function void idle();
      vif.tvalid = 1'b0;
      vif.tdata  = '0;
      vif.tuser  = '0;
      vif.tlast  = 1'b0;
    endfunction

    // Beat of symbols first .. first+count-1 in wire order
    function logic [DEC_IN_W-1:0] pack(brc_word w, int first, int count);
      logic [DEC_IN_W-1:0] data;
      int pos;
      int value;
      data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int b = 0; b < SYM_W; b++) begin
          pos = w.n - 1 - (first + lane);
          if (lane < count && pos >= 0) value = w.wire_own ? w.wire_llr[10*pos+b] : w.llr[10*pos+b];
          else if (random_idle_lanes) value = rng.range(-16, 15);
          else value = 0;
          data[LLR_W*(SYM_W*lane+b)+:LLR_W] = value[LLR_W-1:0];
        end
      end
      return data;
    endfunction

    // Offer one beat from the next falling edge and wait until it is taken; taken_at stays
    // negative when a reset aborts it
    task automatic put(logic [DEC_IN_W-1:0] data, logic [DEC_TUSER_W-1:0] user, bit last, bit now,
                       output longint taken_at);
      taken_at = -1;
      if (!now) @(negedge vif.clk);
      if (abort || !vif.rst_n) begin
        idle();
        return;
      end
      while (gap_percent > 0 && rng.chance(
          gap_percent
      )) begin
        idle();
        @(negedge vif.clk);
        if (abort || !vif.rst_n) return;
      end
      vif.tvalid = 1'b1;
      vif.tdata  = data;
      vif.tuser  = user;
      vif.tlast  = last;
      drive_count++;
      forever begin
        @(posedge vif.clk);
        if (abort || !vif.rst_n) begin
          @(negedge vif.clk);
          idle();
          return;
        end
        if (vif.tready) break;
        stall_cycles++;
      end
      taken_at = tb_cycle;
      beats++;
    endtask

    // Drop tvalid at the next falling edge unless another beat is driven there
    task automatic release_bus();
      int count;
      count = drive_count;
      fork
        begin
          @(negedge vif.clk);
          if (drive_count == count) idle();
        end
      join_none
    endtask

    // Send one word; it is handed to the scoreboard at its first beat
    task automatic send(brc_word w, bit now = 0);
      int total;
      int count;
      int symbols;
      int sent;
      bit last;
      longint taken_at;
      longint stalls_before;
      logic [DEC_TUSER_W-1:0] user;
      brc_dec_tuser_t tuser;

      tuser.tag = w.tag[TAG_W-1:0];
      tuser.profile = w.profile[PROF_W-1:0];
      tuser.stream = w.stream[STREAM_W-1:0];
      user = tuser;
      symbols = (w.shape == SHAPE_EARLY_LAST) ? 4 * w.shape_beats : w.n;
      total = ceil4(symbols) + ((w.shape == SHAPE_MISSING_LAST) ? w.shape_beats : 0);
      sent = 0;
      busy = 1;
      for (int beat = 0; beat < total; beat++) begin
        count = symbols - sent;
        if (count > 4) count = 4;
        if (count < 0) count = 0;
        last = (beat == total - 1);
        if (beat > 0 && random_tail_user) user = DEC_TUSER_W'(rng.next32());
        stalls_before = stall_cycles;
        put(pack(w, sent, count), user, last, now && beat == 0, taken_at);
        if (stall_cycles != stalls_before) begin
          w.stall_cycles += int'(stall_cycles - stalls_before);
          if (w.first_stall_beat < 0) w.first_stall_beat = beat;
        end
        if (taken_at < 0) begin
          busy = 0;
          return;
        end
        if (beat == 0) begin
          w.t_first_in = taken_at;
          if (adapt != null) adapt.first_beat(w, taken_at);
          sb.expect_word(w);
        end
        sent += count;
        if (count > 0 && sent == symbols) w.t_last_in = taken_at;
        if (last && adapt != null) adapt.last_beat(w, taken_at);
      end
      release_bus();
      busy = 0;
    endtask
  endclass

  // Outer-stage model on m_dec
  class brc_out_bfm;
    virtual brc_dec_out_if vif;
    brc_rng rng;
    brc_scoreboard sb;
    brc_ready_e mode;
    int ready_percent;
    int stall_high;
    int stall_low;
    int phase;
    brc_out_word current;
    longint beats;
    longint words;
    longint stalled_cycles;

    function new(virtual brc_dec_out_if vif, brc_rng rng, brc_scoreboard sb);
      this.vif = vif;
      this.rng = rng;
      this.sb = sb;
      mode = READY_ALWAYS;
      ready_percent = 70;
      stall_high = 400;
      stall_low = 2000;
      phase = 0;
      current = null;
      beats = 0;
      words = 0;
      stalled_cycles = 0;
    endfunction

    function void set_mode(brc_ready_e mode, int a = 70, int b = 0);
      this.mode = mode;
      if (mode == READY_RANDOM) ready_percent = a;
      if (mode == READY_STALLS) begin
        stall_high = a;
        stall_low  = b;
      end
      phase = 0;
    endfunction

    function bit next_ready();
      case (mode)
        READY_ALWAYS: return 1'b1;
        READY_RANDOM: return rng.chance(ready_percent);
        READY_TOGGLE: begin
          phase++;
          return phase[0];
        end
        default: begin
          phase++;
          if (phase >= stall_high + stall_low) phase = 0;
          return phase < stall_high;
        end
      endcase
    endfunction

    task automatic drive_ready();
      forever begin
        @(negedge vif.clk);
        vif.tready = next_ready();
      end
    endtask

    // Take every accepted beat; a word ends at tlast
    task automatic collect();
      brc_dec_out_tuser_t user;
      brc_out_side_t side;
      int valid_lanes;
      bit prefix;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          current = null;
          continue;
        end
        if (vif.tvalid && !vif.tready) begin
          stalled_cycles++;
          sb.saw_backpressure = 1;
        end
        if (!(vif.tvalid && vif.tready)) continue;
        beats++;
        user = vif.tuser;
        side = user.side;
        if (current == null) begin
          current = new();
          current.side = side;
          current.t_first = tb_cycle;
        end else if (side != current.side && current.format_error == "") begin
          current.format_error = $sformatf("sideband changed at beat %0d", current.beats);
        end
        current.beats++;
        valid_lanes = 0;
        prefix = 1;
        for (int lane = 0; lane < LANES; lane++) begin
          if (user.lane_valid[lane]) begin
            if (!prefix && current.format_error == "")
              current.format_error = $sformatf(
                  "lane_valid %b has a hole at beat %0d", user.lane_valid, current.beats - 1
              );
            current.sym.push_back(int'(vif.tdata[SYM_W*lane+:SYM_W]));
            current.era.push_back(user.lane_erased[lane]);
            current.rel.push_back(int'(user.lane_rel[lane]));
            valid_lanes++;
          end else begin
            prefix = 0;
            current.invalid_lanes++;
            if (user.lane_rel[lane] != '0 && current.format_error == "")
              current.format_error = $sformatf(
                  "invalid lane %0d carries reliability %0d at beat %0d",
                  lane,
                  user.lane_rel[lane],
                  current.beats - 1
              );
            if ((vif.tdata[SYM_W*lane+:SYM_W] != '0 || user.lane_erased[lane]) &&
                current.format_error == "")
              current.format_error = $sformatf(
                  "invalid lane %0d carries data or an erasure flag at beat %0d",
                  lane,
                  current.beats - 1
              );
          end
        end
        if (valid_lanes == 0 && current.format_error == "")
          current.format_error = $sformatf("beat %0d has no valid lane", current.beats - 1);
        if (!vif.tlast && valid_lanes != LANES && current.format_error == "")
          current.format_error = $sformatf(
              "beat %0d is not the last but has lane_valid %b", current.beats - 1, user.lane_valid
          );
        if (vif.tlast) begin
          current.t_last = tb_cycle;
          words++;
          sb.check(current);
          current = null;
        end
      end
    endtask
  endclass

  // Active set that first beats from cycle from_cycle on see
  class brc_profile_set;
    longint from_cycle;
    brc_tb_profile_t prof[PROFILES];

    function new(longint from_cycle, brc_tb_profile_t prof[PROFILES]);
      this.from_cycle = from_cycle;
      this.prof = prof;
    endfunction

    // Smallest DEADLINE of the enabled profiles, or the largest of all four when none is
    function int dl_min();
      int lowest;
      int highest;
      lowest  = -1;
      highest = 0;
      foreach (prof[p]) begin
        if (prof[p].deadline > highest) highest = prof[p].deadline;
        if (prof[p].enable && (lowest < 0 || prof[p].deadline < lowest)) lowest = prof[p].deadline;
      end
      return (lowest < 0) ? highest : lowest;
    endfunction

    function int window(int profile);
      int shortest;
      if (prof[profile].enable) return prof[profile].deadline;
      shortest = dl_min();
      return (prof[profile].deadline > shortest) ? prof[profile].deadline : shortest;
    endfunction
  endclass

  // Threshold controllers of the profiles, followed from the ports and the register writes.
  // Profile p runs on model controller ADAPT_CTL_BASE + p. The same view keeps the history of
  // the active sets, from which the scoreboard takes each word's deadline.
  class brc_adapt;
    brc_stim stim;
    brc_cov cov;
    brc_scoreboard sb;

    // Register view: shadow fields, marks, a pending APPLY and whether each input is between words
    brc_tb_profile_t shadow[PROFILES];
    brc_tb_profile_t active[PROFILES];
    bit marked[PROFILES];
    bit apply_pending;
    bit dec_between;
    bit enc_between;

    // A first beat accepted in cycle from_cycle[p][i] or later takes threshold tau_at[p][i]
    longint from_cycle[PROFILES][$];
    int tau_at[PROFILES][$];

    // Verdicts to come, in cycle order, and the last one taken of each profile
    longint verdict_at[$];
    brc_word verdict_word[$];
    longint last_verdict[PROFILES];

    // Last APPLY: its cycle and the profiles it refused
    longint apply_cycle;
    bit refused[PROFILES];

    // An APPLY that lowers DL_min may wait for the output backlog, so its cycle is taken from
    // irq_o (IRQ_APPLIED alone enabled) or, later and less exactly, from a read of CTRL
    bit apply_waits;
    longint wait_since;
    longint shadow_written;
    longint last_wait_start;
    longint last_wait_end;
    bit last_wait_exact;
    int irq_enable;
    bit applied_flag;
    bit irq_level;
    bit in_reset_q;
    brc_profile_set sets[$];
    longint unsure_first[$];
    longint unsure_last[$];

    // IRQ_STATUS bit 8 as the controllers set it and W1C clears it
    bit bound_irq;
    int events;
    int counted;
    int steps;
    int bounds;

    // Verdicts and hard failures of each profile since the start
    int profile_verdicts[PROFILES];
    int profile_failures[PROFILES];

    // Per profile since the last reset: threshold and PROBING after each counted word, steps,
    // and the verdict cycles of bound interrupts
    int trace_tau[PROFILES][$];
    bit trace_probing[PROFILES][$];
    int profile_steps[PROFILES];
    longint bound_at[PROFILES][$];

    function new(brc_stim stim, brc_cov cov, brc_scoreboard sb);
      this.stim = stim;
      this.cov = cov;
      this.sb = sb;
      events = 0;
      counted = 0;
      steps = 0;
      bounds = 0;
      foreach (profile_verdicts[p]) profile_verdicts[p] = 0;
      foreach (profile_failures[p]) profile_failures[p] = 0;
      reset();
      note_set(-1);
      sb.tracker = this;
    endfunction

    // A reset restarts every controller with the reset profiles, ADAPT_EN clear
    function void reset();
      for (int p = 0; p < PROFILES; p++) begin
        shadow[p] = tb_profile_of(p == 0 ? PROFILE_RESET0 : PROFILE_RESET_OFF);
        marked[p] = 0;
        refused[p] = 0;
        last_verdict[p] = -1;
        from_cycle[p].delete();
        tau_at[p].delete();
        trace_tau[p].delete();
        trace_probing[p].delete();
        profile_steps[p] = 0;
        bound_at[p].delete();
        restart(p, shadow[p], -1);
      end
      apply_pending = 0;
      apply_cycle = -1;
      apply_waits = 0;
      wait_since = -1;
      shadow_written = -1;
      last_wait_start = -1;
      last_wait_end = -1;
      last_wait_exact = 1;
      irq_enable = 0;
      applied_flag = 0;
      irq_level = 0;
      in_reset_q = 0;
      dec_between = 1;
      enc_between = 1;
      verdict_at.delete();
      verdict_word.delete();
      bound_irq = 0;
    endfunction

    // Restart a controller in cycle t; first beats from t + 1 on take its threshold
    function void restart(int p, brc_tb_profile_t prof, longint t);
      brc_model_adapt_restart(ADAPT_CTL_BASE + p, prof.adapt_en, prof.thresh, prof.win,
                              prof.probe, prof.hyst, prof.tau_min, prof.tau_max);
      active[p] = prof;
      while (from_cycle[p].size() > 0 && from_cycle[p][$] > t) begin
        void'(from_cycle[p].pop_back());
        void'(tau_at[p].pop_back());
      end
      from_cycle[p].push_back(t + 1);
      tau_at[p].push_back(prof.thresh);
    endfunction

    function void state_of(int p, output int state[9]);
      brc_model_adapt_state(ADAPT_CTL_BASE + p, state[0], state[1], state[2], state[3], state[4],
                            state[5], state[6], state[7], state[8]);
    endfunction

    function int model_tau(int p);
      int state[9];
      state_of(p, state);
      return state[0];
    endfunction

    // ADAPT_STATUS and ADAPT_FAILS of a profile as the model controller has them
    function int status_word(int p);
      int state[9];
      bit at_bound;
      state_of(p, state);
      at_bound = state[0] == active[p].tau_min || state[0] == active[p].tau_max;
      return (state[0] & 'hF) | (state[1] << 4) | (int'(at_bound) << 5) | (state[7] << 6) |
          (state[8] << 7) | ((state[2] & 'h7FF) << 16);
    endfunction

    function int fails_word(int p);
      int state[9];
      state_of(p, state);
      return (state[3] & 'h7FF) | ((state[4] & 'h7FF) << 16);
    endfunction

    // Latest threshold of a profile, for building words ahead of their first beat
    function int current_tau(int p);
      return tau_at[p][$];
    endfunction

    // One clock cycle of the ports: an APPLY sees the state at the start of the cycle, then the
    // cycle's register write and beats land. Events of this cycle are taken after a W1C of
    // IRQ_STATUS, so that the bound interrupt wins over it.
    function void on_cycle(longint t, bit in_reset, bit write, int addr, int data, bit dec_beat,
                           bit dec_last, bit enc_beat, bit enc_last);
      if (in_reset) begin
        reset();
        if (!in_reset_q) note_set(t + 1);
        in_reset_q = 1;
        return;
      end
      in_reset_q = 0;
      advance(t);

      // A pending APPLY that lowers DL_min waits whether or not the inputs are between words.
      // A shadow write reaches the wait from the third cycle after it.
      if (apply_pending && !apply_waits && lowers_dl_min()) begin
        apply_waits = 1;
        wait_since  = t;
      end
      if (apply_pending && dec_between && enc_between &&
          !(apply_waits && (lowers_dl_min() || t < shadow_written + 3)))
        apply(t);
      if (write) write_reg(addr, data, t);
      if (dec_beat) dec_between = dec_last;
      if (enc_beat) enc_between = enc_last;
    endfunction

    function void write_reg(int addr, int data, longint t);
      int p;
      int offset;
      addr = addr & ~3;
      if (addr == REG_CTRL && data[0]) apply_pending = 1;
      if (addr == REG_IRQ_STATUS && data[IRQ_ADAPT_BOUND]) bound_irq = 0;
      if (addr == REG_IRQ_STATUS && data[IRQ_APPLIED] && apply_cycle != t) applied_flag = 0;
      if (addr == REG_IRQ_ENABLE) irq_enable = data & 'h1FF;
      if (addr < REG_SHADOW || addr >= REG_SHADOW + PROFILES * REG_PROFILE_STRIDE) return;
      p = (addr - REG_SHADOW) / REG_PROFILE_STRIDE;
      offset = (addr - REG_SHADOW) % REG_PROFILE_STRIDE;
      shadow_written = t;
      case (offset)
        PROF_CODE: begin
          shadow[p].n = data & 'h3FF;
          shadow[p].k = (data >> 16) & 'h3FF;
        end
        PROF_SOFT: begin
          shadow[p].eta = data & 'hF;
          shadow[p].thresh = (data >> 8) & 'hF;
          marked[p] = 1;
        end
        PROF_DEADLINE: shadow[p].deadline = data & 'hF_FFFF;
        PROF_GUARD: shadow[p].guard = data & 'hFFFF;
        PROF_BUDGET: shadow[p].budget = data & 'hFFFF;
        PROF_FLAGS: begin
          shadow[p].enable = data[0];
          shadow[p].soft_en = data[1];
          shadow[p].retain = data[2];
          shadow[p].out_parity = data[3];
        end
        PROF_ADAPT: begin
          shadow[p].adapt_en = data[0];
          shadow[p].win = (data >> 4) & 'hF;
          shadow[p].probe = (data >> 8) & 'h7;
          shadow[p].tau_min = (data >> 16) & 'hF;
          shadow[p].tau_max = (data >> 20) & 'hF;
          shadow[p].hyst = (data >> 24) & 'hFF;
          marked[p] = 1;
        end
        default: ;
      endcase
    endfunction

    // APPLY in cycle t. A marked, legal profile restarts with its shadow threshold and loses its
    // mark. An unmarked one keeps its controller's threshold. A refused one keeps everything,
    // its mark included.
    function void apply(longint t);
      brc_tb_profile_t next;
      bit restarts[PROFILES];
      advance(t);

      // Window ends in this cycle: the APPLY wins over a restarted profile's step
      for (int p = 0; p < PROFILES; p++) restarts[p] = marked[p] && tb_profile_legal(shadow[p]);
      while (verdict_at.size() > 0 && verdict_at[0] + 1 == t) begin
        if (restarts[verdict_word[0].profile]) begin
          $display("[%0d] adapt: profile %0d step of the verdict at %0d discarded by the APPLY",
                   t, verdict_word[0].profile, verdict_at[0]);
          discard(verdict_word.pop_front(), verdict_at.pop_front());
        end else begin
          verdict(verdict_word.pop_front(), verdict_at.pop_front());
        end
      end

      apply_cycle = t;
      for (int p = 0; p < PROFILES; p++) begin
        next = shadow[p];
        if (!marked[p]) next.thresh = model_tau(p);
        refused[p] = !tb_profile_legal(next);
        if (refused[p]) begin
          active[p].enable = 0;
        end else if (marked[p]) begin
          restart(p, next, t);
          marked[p] = 0;
        end else begin
          if (!same_adapt(next, active[p]))
            sb.fail($sformatf(
                    "profile %0d: adaptation fields change without a restart, which the testbench does not follow",
                    p));
          active[p] = next;
        end
      end
      apply_pending = 0;
      applied_flag = 1;
      if (apply_waits) begin
        last_wait_start = wait_since;
        last_wait_end = t;
        apply_waits = 0;
      end else begin
        last_wait_start = t;
        last_wait_end = t;
        last_wait_exact = 1;
      end
      note_set(t + 1);
    endfunction

    // Record the active set that first beats from cycle from on see
    function void note_set(longint from);
      brc_profile_set set;
      set = new(from, active);
      while (sets.size() > 0 && sets[$].from_cycle >= from) void'(sets.pop_back());
      sets.push_back(set);
    endfunction

    // Active set that the pending APPLY would give: a refused profile keeps its fields and
    // loses ENABLE
    function brc_profile_set pending_set();
      brc_profile_set set;
      brc_tb_profile_t next[PROFILES];
      foreach (next[p]) begin
        next[p] = shadow[p];
        if (!tb_profile_legal(next[p])) begin
          next[p] = active[p];
          next[p].enable = 0;
        end
      end
      set = new(-1, next);
      return set;
    endfunction

    function bit lowers_dl_min();
      brc_profile_set now;
      now = new(-1, active);
      return pending_set().dl_min() < now.dl_min();
    endfunction

    // irq_o sampled at the rising edge that ends cycle t - 1. With IRQ_APPLIED the only source
    // enabled, a rise while an APPLY waits dates its effect two cycles before the edge.
    function void on_irq(longint t, bit level);
      if (level && !irq_level && apply_waits && apply_pending && !applied_flag &&
          irq_enable == (1 << IRQ_APPLIED)) begin
        last_wait_exact = 1;
        apply(t - 2);
      end
      irq_level = level;
    endfunction

    // CTRL read as 0 in the access that ended in cycle t: a waiting APPLY took effect by then.
    // First beats since the wait began may have seen either set.
    function void apply_seen_by(longint t);
      if (!(apply_waits && apply_pending)) return;
      unsure_first.push_back(wait_since + 1);
      unsure_last.push_back(t);
      last_wait_exact = 0;
      apply(t);
    endfunction

    function brc_profile_set set_at(longint t);
      for (int i = sets.size() - 1; i > 0; i--) if (sets[i].from_cycle <= t) return sets[i];
      return sets[0];
    endfunction

    // Deadline window of a word from the set its first beat saw. A first beat inside a wait
    // that only a CTRL read ended could have seen either set, and the check cannot be made.
    function int window_of(brc_word w);
      brc_profile_set earlier;
      int span;
      span = set_at(w.t_first_in).window(w.profile);
      foreach (unsure_first[i]) begin
        if (w.t_first_in < unsure_first[i] || w.t_first_in > unsure_last[i]) continue;
        earlier = set_at(unsure_first[i] - 1);
        if (earlier.window(w.profile) != span)
          sb.fail($sformatf(
                  "%s: testbench: first beat at %0d while an APPLY waited, whose cycle only a CTRL read bounds",
                  w.describe(), w.t_first_in));
      end
      return span;
    endfunction

    function bit same_adapt(brc_tb_profile_t a, brc_tb_profile_t b);
      return a.adapt_en == b.adapt_en && a.win == b.win && a.probe == b.probe &&
          a.hyst == b.hyst && a.tau_min == b.tau_min && a.tau_max == b.tau_max;
    endfunction

    // Threshold of a word whose first beat is accepted in cycle t
    function int snapshot(int p, longint t);
      advance(t);
      while (from_cycle[p].size() > 1 && from_cycle[p][1] <= t) begin
        void'(from_cycle[p].pop_front());
        void'(tau_at[p].pop_front());
      end
      return tau_at[p][0];
    endfunction

    // First beat: the word takes its profile's threshold and is predicted again if it moved
    function void first_beat(brc_word w, longint t);
      int tau;
      tau = snapshot(w.profile, t);
      if (tau == w.prof.thresh) return;
      w.prof.thresh = tau;
      stim.predict(w);
    endfunction

    // Last beat: the verdict follows at a fixed delay set by the word's code
    function void last_beat(brc_word w, longint t);
      longint at;
      int index;
      at = t + verdict_delay(w.n, w.k);
      index = verdict_at.size();
      while (index > 0 && verdict_at[index-1] > at) index--;
      verdict_at.insert(index, at);
      verdict_word.insert(index, w);
    endfunction

    // No verdict of the profile is due, and the last one has had time to reach the registers
    function bit settled(int p, longint t);
      advance(t);
      foreach (verdict_word[i]) if (verdict_word[i].profile == p) return 0;
      return last_verdict[p] < t - ADAPT_SETTLE_CYCLES;
    endfunction

    // Cycle of the last verdict due, or now when none is
    function longint last_due(longint t);
      return verdict_at.size() > 0 && verdict_at[$] > t ? verdict_at[$] : t;
    endfunction

    // Feed the controllers every event taken before cycle t. The controller takes the verdict
    // of cycle v in cycle v + 1, so an APPLY in cycle v restarts it ahead of that event.
    function void advance(longint t);
      while (verdict_at.size() > 0 && verdict_at[0] + 1 < t) begin
        verdict(verdict_word.pop_front(), verdict_at.pop_front());
      end
    endfunction

    function bit failed(brc_word w);
      return w.model_rc == MODEL_FAILED || w.model_rc == MODEL_TOO_MANY_ERASURES;
    endfunction

    // Verdict whose event an APPLY overrides
    function void discard(brc_word w, longint t);
      last_verdict[w.profile] = t;
      events++;
      profile_verdicts[w.profile]++;
      if (failed(w)) profile_failures[w.profile]++;
    endfunction

    function void verdict(brc_word w, longint t);
      int prior[9];
      int state[9];
      int result;
      int p;
      bit fail;
      p = w.profile;
      last_verdict[p] = t;
      fail = failed(w);
      state_of(p, prior);
      result = brc_model_adapt_event(ADAPT_CTL_BASE + p, w.prof.thresh, int'(fail));
      state_of(p, state);
      events++;
      profile_verdicts[p]++;
      if (fail) profile_failures[p]++;
      if (result & MODEL_ADAPT_COUNTED) begin
        counted++;
        trace_tau[p].push_back(state[0]);
        trace_probing[p].push_back(state[7] != 0);
      end
      if (result & MODEL_ADAPT_CHANGED) begin
        steps++;
        profile_steps[p]++;
        if (w.n <= ADAPT_SHORT_WORD)
          sb.fail($sformatf(
                  "%s: threshold step on a word of %0d symbols, whose verdict cycle is not placed",
                  w.describe(), w.n));
        from_cycle[p].push_back(t + ADAPT_STEP_OFFSET);
        tau_at[p].push_back(state[0]);
        $display("[%0d] adapt: profile %0d threshold %0d -> %0d at the verdict of %0d, %s",
                 tb_cycle, p, prior[0], state[0], t, state[7] ? "probing" : "held");
      end
      if (result & MODEL_ADAPT_BOUND) begin
        bounds++;
        bound_irq = 1;
        bound_at[p].push_back(t);
        $display("[%0d] adapt: profile %0d bound interrupt at the verdict of %0d, threshold %0d",
                 tb_cycle, p, t, state[0]);
      end
      sample(p, result, prior, state);
    endfunction

    // Classify a window end for the cover points
    function void sample(int p, int result, int prior[9], int state[9]);
      int held_windows;
      if (!(result & MODEL_ADAPT_COUNTED) || state[2] != 0) return;
      held_windows = 1 << active[p].probe;
      if (prior[7]) begin
        cov.sample_adapt(state[0] == prior[0] ? ADAPT_COV_KEEP : ADAPT_COV_STEP_BACK);
      end else if (prior[6] == held_windows - 1) begin
        if (state[4] == 0) cov.sample_adapt(ADAPT_COV_HELD_NO_FAIL);
        else if (state[0] == prior[0])
          cov.sample_adapt(prior[1] ? ADAPT_COV_REVERSE_MAX : ADAPT_COV_REVERSE_MIN);
        else cov.sample_adapt(ADAPT_COV_PROBE);
      end
      if (state[0] != prior[0] && state[0] == active[p].tau_min) cov.sample_adapt(ADAPT_COV_AT_MIN);
      if (state[0] != prior[0] && state[0] == active[p].tau_max) cov.sample_adapt(ADAPT_COV_AT_MAX);
      if (result & MODEL_ADAPT_BOUND) cov.sample_adapt(ADAPT_COV_IRQ);
    endfunction
  endclass

  // APB4 requester
  class brc_apb_drv;
    virtual brc_apb_if vif;
    brc_scoreboard sb;
    int timeout;
    logic [APB_DATA_W/8-1:0] strobe;
    longint last_access;

    function new(virtual brc_apb_if vif, brc_scoreboard sb);
      this.vif = vif;
      this.sb = sb;
      timeout = 200;
      strobe = '1;
      last_access = -1;
    endfunction

    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Setup phase starts at the next falling edge
    task automatic transfer(bit write, int addr, int wdata, output int rdata, output bit error);
      int waited;
      @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = addr[APB_ADDR_W-1:0];
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'b000;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      waited = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.pready) break;
        waited++;
        if (waited > timeout) begin
          sb.fail($sformatf("apb: no pready for 0x%03h after %0d cycles", addr, timeout));
          break;
        end
      end
      rdata = int'(vif.prdata);
      error = vif.pslverr;
      last_access = tb_cycle;
      @(negedge vif.clk);
      idle();
    endtask

    task automatic write(int addr, int data, bit expect_error = 0);
      int rdata;
      bit error;
      transfer(1'b1, addr, data, rdata, error);
      if (error != expect_error)
        sb.fail($sformatf("apb: write 0x%03h pslverr %0d, expected %0d", addr, error, expect_error
                ));
    endtask

    task automatic read(int addr, output int data, input bit expect_error = 0);
      bit error;
      transfer(1'b0, addr, 0, data, error);
      if (error != expect_error)
        sb.fail($sformatf("apb: read 0x%03h pslverr %0d, expected %0d", addr, error, expect_error));
    endtask
  endclass

endpackage : brc_tb_pkg
