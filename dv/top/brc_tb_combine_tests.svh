// Combining scenarios

// Slot of a record: not retained, or either way for a soft result, whose slot is freed
localparam int COMB_NOT_RETAINED = -1;
localparam int COMB_RETAINED_ANY = -2;

// Slot accesses placed at an edge
localparam int COMB_ACT_READ = 0;
localparam int COMB_ACT_ARM = 1;
localparam int COMB_ACT_FREE = 2;
localparam int COMB_ACT_POLL = 3;

// Profiles of the race scenarios
localparam int COMB_RACE_HARD_PROFILE = 0;
localparam int COMB_RACE_SOFT_PROFILE = 2;

typedef struct {
  int state;
  int profile;
  int stream;
  int tag;
  bit refused;
} comb_slot_view_t;

// Slots as the testbench expects them
brc_word comb_slot_word[SLOT_COUNT];
bit comb_slot_armed[SLOT_COUNT];
int comb_slot_arm_stream[SLOT_COUNT];
int comb_slot_arm_tag[SLOT_COUNT];
bit comb_slot_refused[SLOT_COUNT];
bit comb_keep_records = 0;

// Match edge of the race scenario, and the slot its re-read is retained in
int comb_race_match_edge = 0;
int comb_race_match_slot = COMB_NOT_RETAINED;

// ------------------------------------------------------------------------
// Slot registers and model

function automatic string comb_state_name(int state);
  case (state)
    SLOT_STATE_FREE: return "FREE";
    SLOT_STATE_BUSY: return "BUSY";
    SLOT_STATE_PENDING: return "PENDING";
    default: return "ARMED";
  endcase
endfunction

function automatic comb_slot_view_t comb_slot_view_of(int state, int tag);
  comb_slot_view_t view;
  view.state = state & 'h3;
  view.profile = (state >> 2) & 'h3;
  view.stream = (state >> 4) & 'h1F;
  view.refused = state[31];
  view.tag = tag & 'hFFFF;
  return view;
endfunction

function automatic string comb_slot_text(comb_slot_view_t view);
  return $sformatf(
      "%s profile %0d stream %0d tag 0x%04h refused %0d",
      comb_state_name(
          view.state
      ),
      view.profile,
      view.stream,
      view.tag,
      view.refused
  );
endfunction

task automatic comb_read_slot(int slot, output comb_slot_view_t view);
  int state;
  int tag;
  apb.read(slot_reg_addr(slot, SLOT_REG_STATE), state);
  apb.read(slot_reg_addr(slot, SLOT_REG_TAG), tag);
  if ((state & 32'h7FFF_FE00) != 0)
    sb.fail($sformatf("SLOT_STATE %0d unused bits read 0x%08h", slot, state));
  if ((tag & 32'hFFFF_0000) != 0)
    sb.fail($sformatf("SLOT_TAG %0d unused bits read 0x%08h", slot, tag));
  view = comb_slot_view_of(state, tag);
endtask

function automatic void comb_slots_clear();
  for (int s = 0; s < SLOT_COUNT; s++) begin
    comb_slot_word[s] = null;
    comb_slot_armed[s] = 0;
    comb_slot_arm_stream[s] = 0;
    comb_slot_arm_tag[s] = 0;
    comb_slot_refused[s] = 0;
  end
endfunction

function automatic comb_slot_view_t comb_slot_expected(int slot);
  comb_slot_view_t view;
  view.state = SLOT_STATE_FREE;
  view.profile = 0;
  view.stream = 0;
  view.tag = 0;
  view.refused = comb_slot_refused[slot];
  if (comb_slot_word[slot] != null) begin
    view.state = comb_slot_armed[slot] ? SLOT_STATE_ARMED : SLOT_STATE_BUSY;
    view.profile = comb_slot_word[slot].profile;
    view.stream = comb_slot_armed[slot] ? comb_slot_arm_stream[slot] : comb_slot_word[slot].stream;
    view.tag = comb_slot_armed[slot] ? comb_slot_arm_tag[slot] : comb_slot_word[slot].tag;
  end
  return view;
endfunction

// Every slot against the model
task automatic comb_check_slots(string where);
  comb_slot_view_t view;
  comb_slot_view_t expected;
  string line;
  line = "";
  for (int s = 0; s < SLOT_COUNT; s++) begin
    comb_read_slot(s, view);
    expected = comb_slot_expected(s);
    if (view.state != expected.state || view.profile != expected.profile ||
        view.stream != expected.stream || view.tag != expected.tag ||
        view.refused != expected.refused)
      sb.fail($sformatf(
              "%s: slot %0d reads %s, expected %s",
              where,
              s,
              comb_slot_text(
                  view
              ),
              comb_slot_text(
                  expected
              )
              ));
    line = {line, $sformatf(" %0d:%s", s, comb_state_name(view.state))};
  end
  $display("[%0d] %s: slots%s", tb_cycle, where, line);
endtask

function automatic int comb_lowest_free();
  for (int s = 0; s < SLOT_COUNT; s++) if (comb_slot_word[s] == null) return s;
  return COMB_NOT_RETAINED;
endfunction

// A word that fails the hard verdict with a retaining profile, for any reason but length and
// profile
function automatic bit comb_retains(brc_word w);
  return w.prof.retain && w.exp_outcome == OUTCOME_UNCORRECTABLE &&
      w.exp_reason != REASON_LENGTH && w.exp_reason != REASON_PROFILE;
endfunction

function automatic int comb_armed_for(brc_word w);
  for (int s = 0; s < SLOT_COUNT; s++)
  if (comb_slot_word[s] != null && comb_slot_armed[s] && comb_slot_arm_stream[s] == w.stream &&
      comb_slot_arm_tag[s] == w.tag)
    return s;
  return COMB_NOT_RETAINED;
endfunction

// The lowest armed slot that names a word combines with it, or goes back to BUSY when the
// lengths differ
function automatic int comb_meet_armed(brc_word w);
  int s;
  s = comb_armed_for(w);
  if (s < 0) return s;
  comb_slot_armed[s] = 0;
  if (comb_slot_word[s].n == w.n) begin
    stim.combine(w, comb_slot_word[s].llr);
    comb_slot_word[s] = null;
  end else begin
    sb.tally[CNT_COMBINE_MISMATCH]++;
  end
  return s;
endfunction

function automatic int comb_arm_value(int stream, int tag);
  return (tag & 'hFFFF) | ((stream & 'h1F) << 16);
endfunction

// Commands on a slot whose state is settled; ARM on a FREE slot is refused
task automatic comb_fw_arm(int slot, int stream, int tag);
  apb.write(slot_reg_addr(slot, SLOT_REG_ARM), comb_arm_value(stream, tag));
  if (comb_slot_word[slot] == null) begin
    comb_slot_refused[slot] = 1;
  end else begin
    comb_slot_armed[slot] = 1;
    comb_slot_arm_stream[slot] = stream;
    comb_slot_arm_tag[slot] = tag;
    comb_slot_refused[slot] = 0;
  end
endtask

task automatic comb_fw_free(int slot);
  apb.write(slot_reg_addr(slot, SLOT_REG_FREE), 32'hFFFF_FFFF);
  comb_slot_word[slot] = null;
  comb_slot_armed[slot] = 0;
  comb_slot_refused[slot] = 0;
endtask

task automatic comb_free_all_slots();
  for (int s = 0; s < SLOT_COUNT; s++) comb_fw_free(s);
endtask

task automatic comb_expect_counter(int index, string name);
  int value;
  wait_cycles(8);
  apb.read(REG_COUNTER + 4 * index, value);
  if (value != sb.tally[index])
    sb.fail($sformatf("%s counter reads %0d, expected %0d", name, value, sb.tally[index]));
endtask

// ------------------------------------------------------------------------
// Records

function automatic void comb_check_combine_record(brc_record_t record, brc_word w, int slot);
  string seen;
  seen = $sformatf(
      "stream %0d tag 0x%04h outcome %0d reason %0d path %b err %0d erasures %0d tv %0d retained %0d slot %0d latency %0d",
      record.stream,
      record.tag,
      record.outcome,
      record.reason,
      record.path,
      record.err_count,
      record.erasures,
      record.tv_index,
      record.retained,
      record.retain_slot,
      record.latency
  );
  if (int'(record.stream) != w.stream || int'(record.tag) != w.tag) begin
    sb.fail($sformatf("record: head is %s, expected %s", seen, w.describe()));
    return;
  end
  if (record.outcome != w.exp_outcome || record.reason != w.exp_reason ||
      record.path != {w.combined, w.exp_soft} || int'(record.err_count) != w.exp_err_count ||
      int'(record.tv_index) != w.exp_tv)
    sb.fail($sformatf(
            "%s: record %s, expected outcome %0d reason %0d path %b err %0d tv %0d",
            w.describe(),
            seen,
            w.exp_outcome,
            w.exp_reason,
            {
              w.combined, w.exp_soft
            },
            w.exp_err_count,
            w.exp_tv
            ));
  if (int'(record.erasures) != w.exp_rho)
    sb.fail($sformatf(
            "%s: record erasures %0d, expected %0d", w.describe(), record.erasures, w.exp_rho));
  check_record_margin(record, w);
  check_record_engine(record, w);
  if (slot == COMB_NOT_RETAINED && record.retained)
    sb.fail($sformatf("%s: record %s, expected not retained", w.describe(), seen));
  if (slot == COMB_RETAINED_ANY)
    $display(
        "[%0d] record of a soft result whose slot was freed: retained %0d slot %0d",
        tb_cycle,
        record.retained,
        record.retain_slot
    );
  if (slot >= 0 && (!record.retained || int'(record.retain_slot) != slot))
    sb.fail($sformatf("%s: record %s, expected retained in slot %0d", w.describe(), seen, slot));
  if (w.latency >= 0 && int'(record.latency) < w.latency + 1)
    sb.fail($sformatf(
            "%s: record latency %0d below the output latency %0d plus one",
            w.describe(),
            record.latency,
            w.latency
            ));
endfunction

// Wait for the word's record, compare and pop it; a word sent alone finds no other record
task automatic comb_take_record(brc_word w, int slot, bit alone = 1);
  brc_record_t record;
  int status;
  int polls;
  polls = 0;
  do begin
    apb.read(REG_REC_STATUS, status);
    polls++;
  end while ((status & 'hFF) == 0 && polls < 200);
  if ((status & 'hFF) == 0 || (alone && (status & 'hFF) != 1)) begin
    sb.fail($sformatf("%s: %0d records held, expected its own only", w.describe(), status & 'hFF));
    if ((status & 'hFF) == 0) return;
  end
  read_record(record);
  apb.write(REG_REC_POP, 1);
  comb_check_combine_record(record, w, slot);
endtask

task automatic comb_expect_no_record(brc_word w);
  int status;
  apb.read(REG_REC_STATUS, status);
  if ((status & 'hFF) != 0)
    sb.fail($sformatf("%s: %0d records held after a word without one", w.describe(), status & 'hFF
            ));
endtask

// After a word has left: its retained slot, the automatic free of a soft result, its record
task automatic comb_settle_word(brc_word w, int slot, bit alone = 1);
  int record_slot;
  record_slot = slot;
  if (slot >= 0 && w.exp_soft && w.exp_outcome == OUTCOME_CORRECTED) begin
    comb_slot_word[slot] = null;
    comb_slot_armed[slot] = 0;
    record_slot = COMB_RETAINED_ANY;
  end
  $display("[%0d] %s: %s %s path %b err %0d, retained %0d", tb_cycle, w.describe(),
           w.exp_outcome.name(), w.exp_reason.name(), {w.combined, w.exp_soft}, w.exp_err_count,
           slot);
  if (comb_keep_records) return;
  if (makes_record(w)) comb_take_record(w, record_slot, alone);
  else if (alone) comb_expect_no_record(w);
endtask

// Send one word to an idle block and follow it through the model
task automatic comb_send_modeled(brc_word w, output int slot);
  void'(comb_meet_armed(w));
  slot = comb_retains(w) ? comb_lowest_free() : COMB_NOT_RETAINED;
  if (slot >= 0) comb_slot_word[slot] = w;
  send_all('{w});
  wait_idle();
  comb_settle_word(w, slot);
endtask

task automatic comb_send_checked(brc_word w, string where);
  int slot;
  comb_send_modeled(w, slot);
  comb_check_slots(where);
endtask

// ------------------------------------------------------------------------
// Words

task automatic comb_profile(int profile, int n, int k, bit soft_en, bit retain = 1, int thresh = 2,
                            int eta = 10);
  brc_tb_profile_t prof;
  if (eta > n - k) eta = n - k;
  prof = tb_profile_of(PROFILE_RESET0);
  prof.n = n;
  prof.k = k;
  prof.eta = eta;
  prof.thresh = thresh;
  prof.deadline = 60000;
  prof.guard = soft_guard_min(n);
  prof.budget = soft_budget_min(n, k, eta);
  prof.enable = 1;
  prof.soft_en = soft_en;
  prof.retain = retain;
  prof.out_parity = 0;
  program_profile(profile, prof);
endtask

// Another read of a word's block, on a stream and profile of its own
function automatic brc_word comb_block_read(brc_word from, int stream, int profile);
  brc_word w;
  w = stim.new_word(stream, profile);
  w.cw = from.cw;
  w.cw_is_codeword = from.cw_is_codeword;
  stim.clean_llr(w);
  stim.predict(w);
  return w;
endfunction

function automatic brc_word comb_reread_of(brc_word from, int stream, int errors);
  brc_word w;
  w = comb_block_read(from, stream, from.profile);
  stim.inject(w, errors, 0);
  stim.predict(w);
  return w;
endfunction

// Same content under a new tag, so that a sweep repeats one timing
function automatic brc_word comb_same_word(brc_word from);
  brc_word w;
  w = stim.new_word(from.stream, from.profile);
  w.cw = from.cw;
  w.cw_is_codeword = from.cw_is_codeword;
  w.llr = from.llr;
  w.inj_errors = from.inj_errors;
  w.inj_erasures = from.inj_erasures;
  w.soft_need = from.soft_need;
  stim.predict(w);
  return w;
endfunction

// Fails the hard verdict, and the model's soft decoder finds nothing either
function automatic bit comb_fails_alone(brc_word w);
  if (w.exp_outcome != OUTCOME_UNCORRECTABLE) return 0;
  w.soft_model();
  return w.soft_rc != 1;
endfunction

function automatic bit comb_same_symbols(int word[512], brc_word w);
  for (int i = 0; i < w.n; i++) if (word[i] != w.cw[i]) return 0;
  return 1;
endfunction

// Sum of a retained word and a read, as the decoder sees it
function automatic brc_word comb_sum_probe(brc_word retained, brc_word reread);
  brc_word probe;
  probe = comb_block_read(reread, reread.stream, reread.profile);
  probe.llr = reread.llr;
  stim.combine(probe, retained.llr);
  return probe;
endfunction

function automatic bit comb_sum_decodes(brc_word probe, bit needs_soft);
  if (!needs_soft) return probe.within_capability;
  if (probe.exp_outcome != OUTCOME_UNCORRECTABLE || !probe.soft_possible) return 0;
  probe.soft_model();
  return probe.soft_rc == 1 && comb_same_symbols(probe.soft_word, probe);
endfunction

// Two reads of one block with independent channel noise: each fails alone, hard and soft,
// and their sum decodes to the block on the hard path, or only on the soft path
function automatic bit comb_reread_pair(int stream, int reread_stream, int profile, int snr,
                                        bit needs_soft, output brc_word first,
                                        output brc_word second);
  for (int attempt = 0; attempt < 300; attempt++) begin
    first = stim.new_word(stream, profile);
    stim.channel(first, MODEL_CHANNEL_AWGN, snr, 100);
    stim.predict(first);
    if (!comb_fails_alone(first)) continue;
    second = comb_block_read(first, reread_stream, profile);
    stim.channel(second, MODEL_CHANNEL_AWGN, snr, 100);
    stim.predict(second);
    if (!comb_fails_alone(second)) continue;
    if (comb_sum_decodes(comb_sum_probe(first, second), needs_soft)) return 1;
  end
  sb.fail($sformatf("testbench: no pair of reads found at %0d centi-dB", snr));
  return 0;
endfunction

// Three reads: the sum of the first two fails again, hard and soft, and the third read added
// to that sum decodes on the hard path
function automatic bit comb_reread_triple(int stream, int profile, int snr, output brc_word first,
                                          output brc_word second, output brc_word third);
  brc_word sum12;
  for (int attempt = 0; attempt < 300; attempt++) begin
    first = stim.new_word(stream, profile);
    stim.channel(first, MODEL_CHANNEL_AWGN, snr, 100);
    stim.predict(first);
    if (!comb_fails_alone(first)) continue;
    second = comb_block_read(first, stream + 1, profile);
    stim.channel(second, MODEL_CHANNEL_AWGN, snr, 100);
    stim.predict(second);
    if (!comb_fails_alone(second)) continue;
    sum12 = comb_sum_probe(first, second);
    if (!comb_fails_alone(sum12)) continue;
    third = comb_block_read(first, stream + 2, profile);
    stim.channel(third, MODEL_CHANNEL_AWGN, snr, 100);
    stim.predict(third);
    if (!comb_fails_alone(third)) continue;
    if (comb_sum_decodes(comb_sum_probe(sum12, third), 0)) return 1;
  end
  sb.fail($sformatf("testbench: no three reads found at %0d centi-dB", snr));
  return 0;
endfunction

// ------------------------------------------------------------------------
// Scenarios

// Retain a first read, arm its slot for the re-read, and let the re-read combine
task automatic comb_reads(brc_word first, brc_word second, string name);
  int slot;
  int reread_slot;
  comb_send_modeled(first, slot);
  if (slot < 0) begin
    sb.fail($sformatf("%s: first read not retained", name));
    return;
  end
  comb_check_slots($sformatf("%s, first read retained", name));
  comb_fw_arm(slot, second.stream, second.tag);
  comb_check_slots($sformatf("%s, slot %0d armed", name, slot));
  comb_send_modeled(second, reread_slot);
  if (!second.combined) sb.fail($sformatf("%s: the model did not combine the re-read", name));
  comb_check_slots($sformatf("%s, after the re-read", name));
  comb_expect_counter(CNT_COMBINED, "COMBINED");
endtask

task automatic test_combine_two_reads();
  brc_word first;
  brc_word second;
  brc_word third;
  int slot;

  max_cycles = 600000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 1);
  comb_profile(1, 200, 152, 1);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // Sums in the hard decoder's reach
  for (int round = 0; round < 3; round++) begin
    void'(comb_reread_pair(1 + round, 8 + round, round % 2, 480, 0, first, second));
    $display("[%0d] combine_two_reads: (%0d,%0d) block, reads with %0d and %0d symbol errors",
             tb_cycle, first.n, first.k, first.inj_errors, second.inj_errors);
    comb_reads(first, second, "combine_two_reads");
    if (second.exp_outcome == OUTCOME_UNCORRECTABLE || second.exp_soft)
      sb.fail("combine_two_reads: the sum did not decode on the hard path");
  end

  // A sum that only the soft path corrects
  if (SOFT_EN) begin
    void'(comb_reread_pair(4, 12, 0, 250, 1, first, second));
    $display("[%0d] combine_two_reads: reads with %0d and %0d symbol errors, sum for the soft path",
             tb_cycle, first.inj_errors, second.inj_errors);
    comb_reads(first, second, "combine_two_reads soft");
    if (!second.exp_soft || second.exp_outcome != OUTCOME_CORRECTED)
      sb.fail("combine_two_reads: the combined word was not soft corrected");
  end

  // Three reads: the first sum fails again and is retained with the sums
  void'(comb_reread_triple(16, 0, 170, first, second, third));
  $display("[%0d] combine_two_reads: three reads with %0d, %0d and %0d symbol errors", tb_cycle,
           first.inj_errors, second.inj_errors, third.inj_errors);
  comb_reads(first, second, "combine_two_reads three reads");
  slot = -1;
  for (int s = 0; s < SLOT_COUNT; s++) if (comb_slot_word[s] == second) slot = s;
  if (slot < 0) begin
    sb.fail("combine_two_reads: the failed sum was not retained");
  end else begin
    comb_fw_arm(slot, third.stream, third.tag);
    comb_check_slots("combine_two_reads, sum armed");
    comb_send_checked(third, "combine_two_reads, third read");
    if (!third.combined || third.exp_outcome == OUTCOME_UNCORRECTABLE)
      sb.fail("combine_two_reads: the third read did not decode from the sums");
  end
  comb_expect_counter(CNT_COMBINED, "COMBINED");
  $display("combine_two_reads: %0d words combined", sb.tally[CNT_COMBINED]);
endtask

// ------------------------------------------------------------------------
// Saturation

// Pairs of retained and re-read LLRs whose saturated sum favours bit 0, then bit 1. Most
// overflow, some by exactly one, so that a wrapping adder flips their sign.
localparam int COMB_SAT_PAIRS = 10;
localparam int COMB_SAT_ZERO[COMB_SAT_PAIRS][2] = '{
    '{15, 15},
    '{15, 1},
    '{1, 15},
    '{8, 8},
    '{9, 9},
    '{14, 1},
    '{7, 8},
    '{15, 0},
    '{12, -4},
    '{-3, 10}
};
localparam int COMB_SAT_ONE[COMB_SAT_PAIRS][2] = '{
    '{-16, -16},
    '{-16, -1},
    '{-1, -16},
    '{-8, -9},
    '{-10, -10},
    '{-8, -8},
    '{-15, -1},
    '{-12, 5},
    '{4, -11},
    '{-9, -9}
};

// Pairs where the retained read alone has the wrong sign, pairs whose sum is wrong, and pairs
// of opposite signs whose sum is weak
localparam int COMB_FIRST_WRONG_ZERO[3][2] = '{'{-3, 10}, '{-5, 15}, '{-1, 15}};
localparam int COMB_FIRST_WRONG_ONE[3][2] = '{'{4, -11}, '{6, -16}, '{10, -16}};
localparam int COMB_SUM_WRONG_ZERO[2][2] = '{'{-3, -4}, '{5, -12}};
localparam int COMB_SUM_WRONG_ONE[2][2] = '{'{3, 4}, '{-5, 12}};
localparam int COMB_WEAK_ZERO[2] = '{15, -14};
localparam int COMB_WEAK_ONE[2] = '{-16, 15};

function automatic int comb_saturate(int value);
  if (value > 15) return 15;
  if (value < -16) return -16;
  return value;
endfunction

function automatic int comb_wrap5(int value);
  int low;
  low = value & 'h1F;
  return (low >= 16) ? low - 32 : low;
endfunction

// Retained and re-read LLRs of one block from the pair tables. first_wrong symbols get one bit
// whose retained LLR has the wrong sign, sum_wrong symbols one bit whose sum is wrong, and
// sum_erased symbols two bits whose sum is weak.
function automatic void comb_saturation_reads(brc_word first, brc_word second, int first_wrong,
                                              int sum_wrong, int sum_erased,
                                              ref int used[2][COMB_SAT_PAIRS]);
  int positions[$];
  int kind[512];
  int bit_value;
  int pick;
  int special;
  int second_special;
  int r1;
  int r2;
  foreach (kind[i]) kind[i] = 0;
  stim.pick_positions(first.n, first_wrong + sum_wrong + sum_erased, positions);
  foreach (positions[j])
  kind[positions[j]] = (j < first_wrong) ? 1 : ((j < first_wrong + sum_wrong) ? 2 : 3);
  for (int i = 0; i < 512; i++) begin
    special = (i < first.n && kind[i] != 0) ? rng.range(0, 9) : -1;
    second_special = (special + rng.range(1, 9)) % 10;
    for (int b = 0; b < 10; b++) begin
      bit_value = (first.cw[i] >> b) & 1;
      if (i >= first.n) begin
        r1 = 0;
        r2 = 0;
      end else if (b == special && kind[i] == 1) begin
        pick = rng.range(0, 2);
        r1   = bit_value ? COMB_FIRST_WRONG_ONE[pick][0] : COMB_FIRST_WRONG_ZERO[pick][0];
        r2   = bit_value ? COMB_FIRST_WRONG_ONE[pick][1] : COMB_FIRST_WRONG_ZERO[pick][1];
      end else if (b == special && kind[i] == 2) begin
        pick = rng.range(0, 1);
        r1   = bit_value ? COMB_SUM_WRONG_ONE[pick][0] : COMB_SUM_WRONG_ZERO[pick][0];
        r2   = bit_value ? COMB_SUM_WRONG_ONE[pick][1] : COMB_SUM_WRONG_ZERO[pick][1];
      end else if ((b == special || b == second_special) && kind[i] == 3) begin
        r1 = bit_value ? COMB_WEAK_ONE[0] : COMB_WEAK_ZERO[0];
        r2 = bit_value ? COMB_WEAK_ONE[1] : COMB_WEAK_ZERO[1];
      end else begin
        pick = rng.range(0, COMB_SAT_PAIRS - 1);
        r1   = bit_value ? COMB_SAT_ONE[pick][0] : COMB_SAT_ZERO[pick][0];
        r2   = bit_value ? COMB_SAT_ONE[pick][1] : COMB_SAT_ZERO[pick][1];
        used[bit_value][pick]++;
      end
      first.llr[10*i+b]  = r1;
      second.llr[10*i+b] = r2;
    end
  end
  first.inj_errors = first_wrong;
  first.inj_erasures = 0;
  second.inj_errors = sum_wrong;
  second.inj_erasures = sum_erased;
endfunction

// Check the model's sums against an independent saturating add, and count the hard decisions
// that a wrapping adder would change
function automatic int comb_saturation_sums(brc_word first, brc_word second);
  int sum[5120];
  int flips;
  int wrapped;
  brc_model_combine(first.n, first.llr, second.llr, sum);
  flips = 0;
  for (int t = 0; t < 10 * first.n; t++) begin
    if (sum[t] != comb_saturate(first.llr[t] + second.llr[t]))
      sb.fail($sformatf(
              "model: sum of %0d and %0d is %0d, expected %0d",
              first.llr[t],
              second.llr[t],
              sum[t],
              comb_saturate(
                  first.llr[t] + second.llr[t]
              )
              ));
    wrapped = comb_wrap5(first.llr[t] + second.llr[t]);
    if ((wrapped < 0) != (sum[t] < 0)) flips++;
  end
  return flips;
endfunction

task automatic test_combine_saturate();
  brc_word first;
  brc_word second;
  int used[2][COMB_SAT_PAIRS];
  int flips;
  int slot;
  int sum_wrong[2] = '{40, 8};
  int sum_erased[2] = '{6, 4};
  string line;

  max_cycles = 300000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  foreach (used[v, p]) used[v][p] = 0;

  // First a sum that stays uncorrectable, so that the output shows the hard decision and the
  // erasure flag of every summed symbol; then a sum that decodes to the block
  for (int phase = 0; phase < 2; phase++) begin
    int attempt;
    attempt = 0;
    do begin
      first  = stim.new_word(1 + phase, 0);
      second = comb_block_read(first, 6 + phase, 0);
      comb_saturation_reads(first, second, 40, sum_wrong[phase], sum_erased[phase], used);
      stim.predict(first);
      stim.predict(second);
      attempt++;
    end while (first.exp_outcome != OUTCOME_UNCORRECTABLE && attempt < 20);
    flips = comb_saturation_sums(first, second);
    $display(
        "[%0d] combine_saturate: %0d symbols wrong and %0d erased in the sum, a wrapping adder would flip %0d bits",
        tb_cycle, sum_wrong[phase], sum_erased[phase], flips);
    if (flips < first.n) sb.fail("combine_saturate: too few overflowing pairs");
    comb_send_modeled(first, slot);
    if (slot < 0) sb.fail("combine_saturate: first read not retained");
    comb_fw_arm(slot, second.stream, second.tag);
    comb_send_checked(second, "combine_saturate");
    if (!second.combined) sb.fail("combine_saturate: the model did not combine the re-read");
    if (phase == 0 && second.exp_outcome != OUTCOME_UNCORRECTABLE)
      sb.fail("combine_saturate: the first sum decoded, so its hard decisions are not shown");
    if (second.exp_rho != sum_erased[phase])
      sb.fail(
          $sformatf(
          "combine_saturate: the sum has %0d erasures, not %0d", second.exp_rho, sum_erased[phase]
          ));
    if (phase == 1 && (second.exp_outcome != OUTCOME_CORRECTED || !second.within_capability))
      sb.fail("combine_saturate: the second sum does not decode to the block");
  end
  comb_free_all_slots();
  comb_check_slots("combine_saturate, freed");
  comb_expect_counter(CNT_COMBINED, "COMBINED");

  for (int v = 0; v < 2; v++) begin
    line = "";
    for (int p = 0; p < COMB_SAT_PAIRS; p++) begin
      if (v == 0)
        line = {
          line, $sformatf(" %0d+%0d:%0d", COMB_SAT_ZERO[p][0], COMB_SAT_ZERO[p][1], used[v][p])
        };
      else
        line = {
          line, $sformatf(" %0d+%0d:%0d", COMB_SAT_ONE[p][0], COMB_SAT_ONE[p][1], used[v][p])
        };
      if (used[v][p] == 0) sb.fail("combine_saturate: a pair of the table was never used");
    end
    $display("combine_saturate: bit %0d pairs%s", v, line);
  end
endtask

// ------------------------------------------------------------------------
// Length mismatch

task automatic comb_expect_combine_irq(bit status_set, bit level, string where);
  int status;
  apb.read(REG_IRQ_STATUS, status);
  if (status[IRQ_COMBINE] != status_set)
    sb.fail($sformatf(
            "%s: IRQ_STATUS COMBINE %0d, expected %0d", where, status[IRQ_COMBINE], status_set));
  wait_cycles(2);
  if (irq !== level) sb.fail($sformatf("%s: irq_o %b, expected %b", where, irq, level));
endtask

task automatic test_combine_mismatch();
  brc_word held;
  brc_word shorter;
  brc_word failing;
  brc_word reread;
  int slot;

  max_cycles = 300000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 0);
  comb_profile(2, 458, 410, 0, 1, 3);
  comb_profile(3, 200, 152, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 0);

  held = failing_word(1, 0);
  comb_send_checked(held, "combine_mismatch, retained");

  // A passing word of n = 200 meets the slot armed for its stream and tag
  shorter = make_word(7, 3, 3, 0);
  comb_fw_arm(0, shorter.stream, shorter.tag);
  comb_check_slots("combine_mismatch, armed");
  $display("[%0d] combine_mismatch: slot 0 holds n = 458 and is armed for a word of n = 200",
           tb_cycle);
  comb_send_checked(shorter, "combine_mismatch, after the shorter word");
  if (shorter.combined) sb.fail("combine_mismatch: the model combined the shorter word");
  comb_expect_counter(CNT_COMBINE_MISMATCH, "COMBINE_MISMATCH");
  comb_expect_combine_irq(1, 1'b0, "mismatch, masked");
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_COMBINE);
  comb_expect_combine_irq(1, 1'b1, "mismatch, enabled");
  cov.sample_irq(IRQ_COMBINE);
  apb.write(REG_IRQ_STATUS, 1 << IRQ_COMBINE);
  comb_expect_combine_irq(0, 1'b0, "mismatch, cleared");

  // A failing word of n = 200 does the same and is retained in the next slot
  failing = failing_word(8, 3);
  comb_fw_arm(0, failing.stream, failing.tag);
  comb_send_checked(failing, "combine_mismatch, after the failing shorter word");
  comb_expect_counter(CNT_COMBINE_MISMATCH, "COMBINE_MISMATCH");
  comb_expect_combine_irq(1, 1'b1, "second mismatch");
  apb.write(REG_IRQ_STATUS, 1 << IRQ_COMBINE);
  comb_expect_combine_irq(0, 1'b0, "second mismatch, cleared");

  // The slot still holds its LLRs: a re-read of n = 458 on another profile combines
  reread = comb_block_read(held, 9, 2);
  stim.inject(reread, 30, 0);
  stim.predict(reread);
  comb_fw_arm(0, reread.stream, reread.tag);
  comb_send_checked(reread, "combine_mismatch, after the re-read");
  if (!reread.combined) sb.fail("combine_mismatch: the model did not combine the re-read");
  comb_expect_combine_irq(0, 1'b0, "after the re-read");
  comb_expect_counter(CNT_COMBINED, "COMBINED");
  apb.write(REG_IRQ_ENABLE, 0);
  comb_free_all_slots();
  comb_check_slots("combine_mismatch, freed");
endtask

// ------------------------------------------------------------------------
// Two armed slots, re-arm and free of armed slots

task automatic test_combine_two_armed();
  brc_word held[$];
  brc_word lower;
  brc_word upper;
  brc_word renamed;
  brc_word old_name;
  brc_word dropped;
  int slot;

  max_cycles = 300000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  for (int i = 0; i < 3; i++) begin
    held.push_back(failing_word(1 + i, 0));
    comb_send_checked(held[i], $sformatf("combine_two_armed, word %0d retained", i));
  end

  // Slots 2 and 1 armed for one stream and tag, in that order; the lowest is used first
  lower = comb_reread_of(held[1], 9, 4);
  upper = comb_reread_of(held[2], 9, 4);
  upper.tag = lower.tag;
  comb_fw_arm(2, 9, lower.tag);
  comb_fw_arm(1, 9, lower.tag);
  comb_check_slots("combine_two_armed, two slots armed alike");
  comb_send_checked(lower, "combine_two_armed, first re-read");
  if (!lower.combined || comb_slot_word[2] == null || !comb_slot_armed[2])
    sb.fail("combine_two_armed: the model did not use the lowest slot");
  comb_send_checked(upper, "combine_two_armed, second re-read");
  if (!upper.combined) sb.fail("combine_two_armed: the second re-read did not combine");

  // Re-arm an armed slot: the old name no longer matches
  lower = failing_word(4, 0);
  comb_send_modeled(lower, slot);
  old_name = comb_reread_of(lower, 10, 4);
  renamed  = comb_reread_of(lower, 11, 4);
  comb_fw_arm(slot, old_name.stream, old_name.tag);
  comb_fw_arm(slot, renamed.stream, renamed.tag);
  comb_check_slots("combine_two_armed, re-armed");
  comb_send_checked(old_name, "combine_two_armed, old name");
  if (old_name.combined) sb.fail("combine_two_armed: the old name combined");
  comb_send_checked(renamed, "combine_two_armed, new name");
  if (!renamed.combined) sb.fail("combine_two_armed: the new name did not combine");

  // Free an armed slot: its name no longer matches
  slot = 0;
  while (slot < SLOT_COUNT && comb_slot_word[slot] == null) slot++;
  if (slot == SLOT_COUNT) begin
    sb.fail("combine_two_armed: no retained slot left to arm");
  end else begin
    dropped = comb_reread_of(comb_slot_word[slot], 12, 4);
    comb_fw_arm(slot, dropped.stream, dropped.tag);
    comb_fw_free(slot);
    comb_check_slots("combine_two_armed, armed slot freed");
    comb_send_checked(dropped, "combine_two_armed, name of a freed slot");
    if (dropped.combined) sb.fail("combine_two_armed: a freed slot combined");
  end

  // ARM on a FREE slot is refused, and FREE on a FREE slot clears REFUSED
  slot = comb_lowest_free();
  comb_fw_arm(slot, 13, 16'h1234);
  comb_check_slots("combine_two_armed, ARM of a free slot");
  comb_fw_free(slot);
  comb_check_slots("combine_two_armed, FREE of a free slot");
  comb_free_all_slots();
  comb_check_slots("combine_two_armed, freed");
  comb_expect_counter(CNT_COMBINED, "COMBINED");
endtask

// ------------------------------------------------------------------------
// All slots busy, and slots found with the record FIFO full

task automatic test_combine_all_busy();
  brc_word words[$];
  brc_word fill[$];
  brc_word w;
  brc_record_t record;
  comb_slot_view_t view;
  int status;
  int slot;
  int expected_slot[$];

  max_cycles = 300000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 0);
  comb_profile(1, 458, 410, 0, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // Four failures take the four slots
  for (int i = 0; i < SLOT_COUNT; i++)
    comb_send_checked(failing_word(1 + i, 0), $sformatf("combine_all_busy, failure %0d", i));

  // Further failures back to back on one stream are not retained, and every word leaves
  words.delete();
  for (int i = 0; i < 6; i++)
    words.push_back((i % 3 == 2) ? passing_word(5, 0) : failing_word(5, 0));
  $display("[%0d] combine_all_busy: %0d more words with every slot busy", tb_cycle, words.size());
  send_all(words);
  wait_idle();
  foreach (words[i]) comb_settle_word(words[i], COMB_NOT_RETAINED, 0);
  comb_expect_no_record(words[words.size()-1]);
  comb_check_slots("combine_all_busy, after the words that found no slot");

  // Free one slot and retention resumes there
  comb_fw_free(2);
  w = failing_word(6, 0);
  comb_send_modeled(w, slot);
  if (slot != 2) sb.fail($sformatf("combine_all_busy: model retained in slot %0d, not 2", slot));
  comb_check_slots("combine_all_busy, slot 2 taken again");

  // Record FIFO full, then four retained failures whose records are dropped
  comb_free_all_slots();
  comb_keep_records = 1;
  for (int i = 0; i < REC_DEPTH; i++) fill.push_back(failing_word(7, 1));
  send_all(fill);
  wait_idle();
  foreach (fill[i]) comb_settle_word(fill[i], COMB_NOT_RETAINED);
  words.delete();
  expected_slot.delete();
  for (int i = 0; i < SLOT_COUNT; i++) words.push_back(failing_word(8, 0));
  foreach (words[i]) begin
    slot = comb_lowest_free();
    comb_slot_word[slot] = words[i];
    expected_slot.push_back(slot);
  end
  send_all(words);
  wait_idle();
  wait_cycles(300);
  foreach (words[i]) comb_settle_word(words[i], expected_slot[i]);
  apb.read(REG_REC_STATUS, status);
  $display("[%0d] combine_all_busy: REC_STATUS 0x%08h with the FIFO full", tb_cycle, status);
  if ((status & 'hFF) != REC_DEPTH || ((status >> 16) & 'hFFFF) != SLOT_COUNT)
    sb.fail($sformatf(
            "combine_all_busy: REC_STATUS 0x%08h, expected %0d held and %0d dropped",
            status,
            REC_DEPTH,
            SLOT_COUNT
            ));

  // Firmware finds the slots without their records and frees them
  for (int s = 0; s < SLOT_COUNT; s++) begin
    comb_read_slot(s, view);
    if (view.state != SLOT_STATE_BUSY) begin
      sb.fail($sformatf(
              "combine_all_busy: slot %0d reads %s with its record dropped", s, comb_slot_text(view)
              ));
      continue;
    end
    w = null;
    foreach (words[i]) if (words[i].stream == view.stream && words[i].tag == view.tag) w = words[i];
    if (w == null || comb_slot_word[s] != w)
      sb.fail($sformatf(
              "combine_all_busy: slot %0d holds %s, not the word expected there",
              s,
              comb_slot_text(
                  view
              )
              ));
    $display("[%0d] combine_all_busy: slot %0d found over APB: %s", tb_cycle, s, comb_slot_text(
             view));
    comb_fw_free(s);
  end
  comb_check_slots("combine_all_busy, slots found and freed");

  // The held records are the fill words, in order
  foreach (fill[i]) begin
    read_record(record);
    apb.write(REG_REC_POP, 1);
    comb_check_combine_record(record, fill[i], COMB_NOT_RETAINED);
  end
  apb.read(REG_REC_STATUS, status);
  if (status != (SLOT_COUNT << 16))
    sb.fail($sformatf("combine_all_busy: REC_STATUS 0x%08h after popping", status));
  comb_keep_records = 0;

  // Retention resumes from slot 0
  w = failing_word(9, 0);
  comb_send_modeled(w, slot);
  if (slot != 0) sb.fail($sformatf("combine_all_busy: model retained in slot %0d, not 0", slot));
  comb_check_slots("combine_all_busy, retention after the scan");
  comb_free_all_slots();
  comb_check_slots("combine_all_busy, freed");
endtask

// ------------------------------------------------------------------------
// Reset

task automatic test_combine_reset();
  brc_word first;
  brc_word second;
  brc_word in_flight;
  brc_word named;
  int armed_tag;
  int value;
  int slot;

  max_cycles = 300000;
  comb_slots_clear();
  comb_profile(0, 458, 410, 0);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // BUSY, ARMED and a refused command, then a failing word on its way in
  first = failing_word(1, 0);
  comb_send_checked(first, "combine_reset, first");
  second = failing_word(2, 0);
  comb_send_checked(second, "combine_reset, second");
  armed_tag = stim.next_tag;
  stim.next_tag = (stim.next_tag + 1) & 16'hFFFF;
  comb_fw_arm(1, 5, armed_tag);
  comb_fw_arm(2, 6, 16'h4321);
  comb_check_slots("combine_reset, before reset");
  apb.read(slot_reg_addr(0, SLOT_REG_ARM), value);
  if (value != 0) sb.fail($sformatf("SLOT_ARM reads 0x%08h", value));
  apb.read(slot_reg_addr(0, SLOT_REG_FREE), value);
  if (value != 0) sb.fail($sformatf("SLOT_FREE reads 0x%08h", value));
  in_flight = failing_word(3, 0);
  send_all('{in_flight});
  wait_cycles(60);

  // Reset, with a read of the armed slot's state in the first cycle after it
  reset_with_access(0, slot_reg_addr(1, SLOT_REG_STATE), 0, value);
  comb_slots_clear();
  if (value != 0)
    sb.fail($sformatf("SLOT_STATE 1 reads 0x%08h in the first cycle after reset", value));
  comb_check_slots("combine_reset, after reset");
  check_reset_profiles();

  // The old name no longer combines, and retention starts again at slot 0
  named = comb_block_read(second, 5, 0);
  stim.inject(named, 3, 0);
  named.tag = armed_tag;
  stim.predict(named);
  comb_send_checked(named, "combine_reset, old armed name");
  if (named.combined) sb.fail("combine_reset: a word combined with a slot cleared by reset");
  comb_profile(0, 458, 410, 0);
  first = failing_word(1, 0);
  comb_send_modeled(first, slot);
  if (slot != 0) sb.fail($sformatf("combine_reset: model retained in slot %0d, not 0", slot));
  comb_check_slots("combine_reset, retention after reset");
  named = comb_reread_of(first, 5, 4);
  comb_fw_arm(slot, named.stream, named.tag);
  comb_send_checked(named, "combine_reset, re-read after reset");
  if (!named.combined) sb.fail("combine_reset: the re-read after reset did not combine");
  comb_free_all_slots();
  comb_check_slots("combine_reset, freed");
endtask

// ------------------------------------------------------------------------
// Commands timed against slot transitions

// One slot access at reference plus offset: a read set up there, a command ending there, or
// polling from there until the slot reads the given state (value is then the offset seen)
task automatic comb_slot_access_at(longint reference, int offset, int action, int slot, int stream,
                                   int tag, int state, output int value);
  int data;
  value = 0;
  case (action)
    COMB_ACT_READ: read_at(reference + offset, slot_reg_addr(slot, SLOT_REG_STATE), value);
    COMB_ACT_ARM:
    write_at(reference + offset, slot_reg_addr(slot, SLOT_REG_ARM), comb_arm_value(stream, tag));
    COMB_ACT_FREE: write_at(reference + offset, slot_reg_addr(slot, SLOT_REG_FREE), 1);
    default: begin
      wait_edge(reference + offset - 1);
      value = -1;
      do begin
        apb.read(slot_reg_addr(slot, SLOT_REG_STATE), data);
        if ((data & 'h3) == state) value = int'(apb.last_access - 1 - reference);
      end while (value < 0 && tb_cycle < reference + offset + 20000);
      if (value < 0)
        sb.fail($sformatf("race: slot %0d never read %s", slot, comb_state_name(state)));
    end
  endcase
endtask

// A retained word with one slot access placed against its last input beat
task automatic comb_race_word(brc_word w, int offset, int action, int slot, int state,
                              output int value);
  fork
    send_all('{w});
    begin
      while (w.t_last_in < 0) @(posedge clk);
      comb_slot_access_at(w.t_last_in, offset, action, slot, 20, 16'hA5A5, state, value);
    end
  join
  wait_idle();
endtask

// First offset at which a read sees the state: coarse polling, then reads at single edges
task automatic comb_race_calibrate(brc_word base, int from, int slot, int state,
                                   output int seen_at);
  brc_word w;
  int coarse;
  int value;
  w = comb_same_word(base);
  comb_slot_word[slot] = w;
  comb_race_word(w, from, COMB_ACT_POLL, slot, state, coarse);
  comb_settle_word(w, slot);
  comb_free_all_slots();
  seen_at = coarse;
  for (int offset = coarse - 2; offset < coarse; offset++) begin
    w = comb_same_word(base);
    comb_slot_word[slot] = w;
    comb_race_word(w, offset, COMB_ACT_READ, slot, state, value);
    comb_settle_word(w, slot);
    comb_free_all_slots();
    if ((value & 'h3) == state && seen_at == coarse) seen_at = offset;
  end
  $display("[%0d] race: slot %0d first reads %s %0d cycles after the last input beat", tb_cycle,
           slot, comb_state_name(state), seen_at);
endtask

// ARM and FREE around the cycle in which a not-admitted word's slot leaves PENDING, and FREE
// around the cycle in which retention takes a free slot
task automatic comb_race_hard_transitions();
  brc_word base;
  brc_word w;
  int take;
  int busy;
  int value;
  bit accepted;
  int refused_seen;
  int accepted_seen;

  base = failing_word(4, COMB_RACE_HARD_PROFILE);
  comb_race_calibrate(base, 3, 0, SLOT_STATE_PENDING, take);
  comb_race_calibrate(base, take, 0, SLOT_STATE_BUSY, busy);

  refused_seen  = 0;
  accepted_seen = 0;
  for (int action = COMB_ACT_ARM; action <= COMB_ACT_FREE; action++) begin
    for (int offset = busy - 3; offset <= busy + 1; offset++) begin
      w = comb_same_word(base);
      comb_slot_word[0] = w;
      comb_race_word(w, offset, action, 0, 0, value);
      accepted = offset >= busy;
      if (!accepted) begin
        comb_slot_refused[0] = 1;
        refused_seen++;
      end else begin
        accepted_seen++;
        comb_slot_refused[0] = 0;
        if (action == COMB_ACT_ARM) begin
          comb_slot_armed[0] = 1;
          comb_slot_arm_stream[0] = 20;
          comb_slot_arm_tag[0] = 16'hA5A5;
        end
      end
      comb_settle_word(w, 0);
      if (accepted && action == COMB_ACT_FREE) comb_slot_word[0] = null;
      comb_check_slots($sformatf(
                       "race: %s %0d cycles from leaving PENDING",
                       (action == COMB_ACT_ARM) ? "ARM" : "FREE",
                       offset - busy + 1
                       ));
      comb_free_all_slots();
      comb_check_slots("race: REFUSED cleared by FREE");
    end
  end

  // FREE of the slot that retention takes: retention wins, and a FREE seeing PENDING is
  // refused
  for (int offset = take - 3; offset <= take + 1; offset++) begin
    w = comb_same_word(base);
    comb_slot_word[0] = w;
    comb_race_word(w, offset, COMB_ACT_FREE, 0, 0, value);
    comb_slot_refused[0] = offset >= take;
    comb_settle_word(w, 0);
    comb_check_slots($sformatf("race: FREE %0d cycles from the take of slot 0", offset - take + 1));
    comb_free_all_slots();
  end
  $display("[%0d] race: commands around PENDING, %0d refused and %0d accepted", tb_cycle,
           refused_seen, accepted_seen);
endtask

// With every slot busy, FREE of slot 1 around the take of a new failure: a slot freed in the
// take cycle is not given out
task automatic comb_race_free_at_take();
  brc_word base;
  brc_word w;
  int take;
  int value;
  int slot;

  base = failing_word(4, COMB_RACE_HARD_PROFILE);
  comb_race_calibrate(base, 3, 0, SLOT_STATE_PENDING, take);
  for (int offset = take - 3; offset <= take + 1; offset++) begin
    for (int s = 0; s < SLOT_COUNT; s++)
    if (comb_slot_word[s] == null)
      comb_send_modeled(failing_word(24 + s, COMB_RACE_HARD_PROFILE), slot);
    w = comb_same_word(base);
    comb_race_word(w, offset, COMB_ACT_FREE, 1, 0, value);
    comb_slot_word[1] = null;
    comb_slot_armed[1] = 0;
    comb_slot_refused[1] = 0;
    slot = (offset < take - 1) ? 1 : COMB_NOT_RETAINED;
    if (slot >= 0) comb_slot_word[1] = w;
    comb_settle_word(w, slot);
    comb_check_slots($sformatf("race: slot 1 freed %0d cycles from a take", offset - take + 1));
  end
  comb_free_all_slots();
endtask

// FREE and ARM around the automatic free of a soft result
task automatic comb_race_autofree();
  brc_word base;
  brc_word w;
  int take;
  int freed;
  int value;

  base = soft_word_at(5, COMB_RACE_SOFT_PROFILE, 5);
  comb_race_calibrate(base, 3, 0, SLOT_STATE_PENDING, take);
  comb_race_calibrate(base, take + 1, 0, SLOT_STATE_FREE, freed);
  for (int action = COMB_ACT_ARM; action <= COMB_ACT_FREE; action++) begin
    for (int offset = freed - 2; offset <= freed + 1; offset++) begin
      if (action == COMB_ACT_ARM && offset > freed) continue;
      w = comb_same_word(base);
      comb_slot_word[0] = w;
      comb_race_word(w, offset, action, 0, 0, value);
      comb_slot_refused[0] = action == COMB_ACT_ARM || offset < freed;
      comb_settle_word(w, 0);
      if (!(w.exp_soft && w.exp_outcome == OUTCOME_CORRECTED))
        sb.fail("race: the soft word was not corrected");
      comb_check_slots($sformatf(
                       "race: %s %0d cycles from the automatic free",
                       (action == COMB_ACT_ARM) ? "ARM" : "FREE",
                       offset - freed + 1
                       ));
      comb_free_all_slots();
    end
  end
endtask

// FREE or a new ARM around the cycle in which a re-read's first beat meets its armed slot.
// The first beat is offered so that it is taken at start + 1, the reference of the offsets.
task automatic comb_race_match_word(int offset, int action, int poll_state, output int value,
                                    output brc_word reread);
  brc_word held;
  longint start;
  longint command_at;
  int effective;
  int slot;
  int data;

  held = failing_word(3, COMB_RACE_HARD_PROFILE);
  comb_send_modeled(held, slot);
  reread = comb_reread_of(held, 21, 4);
  reread.wire_llr = reread.llr;
  reread.wire_own = 1;
  comb_fw_arm(slot, reread.stream, reread.tag);
  wait_cycles(4);
  start = tb_cycle + 12;
  value = 0;
  fork
    send_at(reread, start);
    begin
      if (action == COMB_ACT_POLL || action == COMB_ACT_READ) begin
        comb_slot_access_at(start + 1, offset, action, slot, 0, 0, poll_state, value);
      end else begin
        comb_slot_access_at(start + 1, offset, action, slot, 22, 16'h5A5A, 0, data);
        command_at = apb.last_access;
        while (reread.t_first_in < 0) @(posedge clk);
        effective = int'(command_at - reread.t_first_in);
        value = effective;

        // A command before the match cycle is accepted, later ones are refused
        if (effective < comb_race_match_edge - 1) begin
          comb_slot_refused[slot] = 0;
          if (action == COMB_ACT_FREE) begin
            comb_slot_word[slot]  = null;
            comb_slot_armed[slot] = 0;
          end else begin
            comb_slot_arm_stream[slot] = 22;
            comb_slot_arm_tag[slot] = 16'h5A5A;
          end
        end else begin
          comb_slot_refused[slot] = 1;
        end
      end

      // Settle the re-read before it leaves
      while (reread.t_first_in < 0) @(posedge clk);
      void'(comb_meet_armed(reread));
      comb_race_match_slot = comb_retains(reread) ? comb_lowest_free() : COMB_NOT_RETAINED;
      if (comb_race_match_slot >= 0) comb_slot_word[comb_race_match_slot] = reread;
    end
  join
  wait_idle();
  if (reread.t_first_in != start + 1)
    sb.fail($sformatf(
            "testbench: re-read's first beat taken at %0d, not at %0d", reread.t_first_in, start + 1
            ));
endtask

task automatic comb_race_match();
  brc_word w;
  int coarse;
  int value;
  int seen_at;
  int slot;

  // Calibrate the ARMED to PENDING change against the first beat
  comb_race_match_word(-4, COMB_ACT_POLL, SLOT_STATE_PENDING, coarse, w);
  comb_settle_word(w, comb_race_match_slot);
  comb_free_all_slots();
  seen_at = coarse;
  for (int offset = coarse - 2; offset < coarse; offset++) begin
    comb_race_match_word(offset, COMB_ACT_READ, SLOT_STATE_PENDING, value, w);
    comb_settle_word(w, comb_race_match_slot);
    comb_free_all_slots();
    if ((value & 'h3) == SLOT_STATE_PENDING && seen_at == coarse) seen_at = offset;
  end
  comb_race_match_edge = seen_at;
  $display("[%0d] race: armed slot reads PENDING %0d cycles after the re-read's first beat",
           tb_cycle, seen_at);

  // A command before the match is accepted; one in the match cycle or later is refused
  for (int action = COMB_ACT_ARM; action <= COMB_ACT_FREE; action++) begin
    for (int offset = seen_at - 3; offset <= seen_at + 1; offset++) begin
      comb_race_match_word(offset, action, 0, value, w);
      comb_settle_word(w, comb_race_match_slot);
      comb_check_slots($sformatf(
                       "race: %s %0d cycles from the match, word %scombined",
                       (action == COMB_ACT_ARM) ? "ARM" : "FREE",
                       value - seen_at + 1,
                       w.combined ? "" : "not "
                       ));
      comb_free_all_slots();
    end
  end
endtask

task automatic test_combine_race();
  max_cycles = 800000;
  comb_slots_clear();
  comb_profile(COMB_RACE_HARD_PROFILE, 458, 410, 0);
  if (SOFT_EN) comb_profile(COMB_RACE_SOFT_PROFILE, 60, 44, 1, 1, 2, 4);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  $display("[%0d] race: commands against PENDING and the take of a slot", tb_cycle);
  comb_race_hard_transitions();
  $display("[%0d] race: FREE of a busy slot against a take", tb_cycle);
  comb_race_free_at_take();
  $display("[%0d] race: commands against the match of an armed slot", tb_cycle);
  comb_race_match();
  if (SOFT_EN) begin
    $display("[%0d] race: commands against the automatic free", tb_cycle);
    comb_race_autofree();
  end else begin
    sb.fail("race: the automatic free needs the soft path, which this build lacks");
  end
  comb_check_slots("race: end");
endtask

// ------------------------------------------------------------------------
// Automatic free on the soft path

task automatic test_combine_soft_autofree();
  brc_word held;
  brc_word result;
  brc_word failed;
  brc_word expiring;
  brc_word follower;
  brc_word passing[$];
  brc_word named;
  comb_slot_view_t view;
  int slot;
  int hard_slot;
  brc_tb_profile_t prof;

  max_cycles = 600000;
  comb_slots_clear();
  if (!SOFT_EN) begin
    sb.fail("combine_soft_autofree: this build has no soft path");
    comb_send_checked(make_word(0, 0, 0, 0), "combine_soft_autofree");
    return;
  end
  comb_profile(0, 458, 410, 0);
  comb_profile(2, 60, 44, 1, 1, 2, 4);
  comb_profile(3, 458, 410, 1);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // A soft result frees its slot; the slot reads PENDING while the job runs
  result = soft_word_at(1, 2, 5);
  fork
    comb_send_modeled(result, slot);
    begin
      while (result.t_last_in < 0) @(posedge clk);
      wait_cycles(200);
      comb_read_slot(0, view);
      if (view.state != SLOT_STATE_PENDING || view.stream != result.stream || view.tag != result.tag)
        sb.fail($sformatf(
                "combine_soft_autofree: slot 0 reads %s during the soft job", comb_slot_text(view)
                ));
    end
  join
  comb_check_slots("combine_soft_autofree, soft result");

  // A soft failure leaves its slot BUSY, and so does a job that expires when a word with a short
  // deadline joins its stream while it waits
  failed = failing_word(2, 2);
  comb_send_checked(failed, "combine_soft_autofree, soft failure");
  comb_profile(1, 458, 410, 0, 0);
  prof = stim.prof[1];
  prof.deadline = 3000;
  program_profile(1, prof);
  expiring = soft_word_at(3, 3, 1023);
  expiring.soft_need = SOFT_EXPIRE;
  follower = passing_word(3, 1);
  fork
    comb_send_checked(expiring, "combine_soft_autofree, expired job");
    begin
      while (expiring.t_last_in < 0) @(posedge clk);
      send_at(follower, expiring.t_last_in + 8);
    end
  join
  comb_free_all_slots();

  // A busy slot keeps its word while later soft jobs of the same store slot and job ID, but
  // another generation, complete: the next word after an idle block, and the 64th
  held = failing_word(4, 0);
  comb_send_modeled(held, hard_slot);
  result = soft_word_at(5, 2, 3);
  comb_send_checked(result, "combine_soft_autofree, next soft result");
  for (int i = 0; i < 62; i++) passing.push_back(passing_word(6 + i % 20, 0));
  send_all(passing);
  wait_idle();
  comb_expect_no_record(passing[passing.size()-1]);
  $display("[%0d] combine_soft_autofree: %0d passing words out", tb_cycle, passing.size());
  result = soft_word_at(5, 2, 9);
  comb_send_checked(result, "combine_soft_autofree, 64th word a soft result");
  if (comb_slot_word[hard_slot] != held) sb.fail("combine_soft_autofree: model lost the busy slot");

  // The freed slot taken again by a soft result, then by a word that stays; armed slots are
  // not freed by other results
  comb_fw_free(hard_slot);
  result = soft_word_at(7, 2, 6);
  comb_send_checked(result, "combine_soft_autofree, freed slot retaken by a soft result");
  held = failing_word(8, 0);
  comb_send_modeled(held, hard_slot);
  named = comb_reread_of(held, 9, 4);
  comb_fw_arm(hard_slot, named.stream, named.tag);
  result = soft_word_at(10, 2, 12);
  comb_send_checked(result, "combine_soft_autofree, soft result beside an armed slot");
  comb_send_checked(named, "combine_soft_autofree, re-read of the armed slot");
  if (!named.combined) sb.fail("combine_soft_autofree: the armed slot did not combine");
  comb_free_all_slots();
  comb_check_slots("combine_soft_autofree, freed");
endtask

// ------------------------------------------------------------------------
// Scenario start

`BRC_TB_TEST("combine_two_reads", test_combine_two_reads())
`BRC_TB_TEST("combine_saturate", test_combine_saturate())
`BRC_TB_TEST("combine_mismatch", test_combine_mismatch())
`BRC_TB_TEST("combine_race", test_combine_race())
`BRC_TB_TEST("combine_two_armed", test_combine_two_armed())
`BRC_TB_TEST("combine_all_busy", test_combine_all_busy())
`BRC_TB_TEST("combine_reset", test_combine_reset())
`BRC_TB_TEST("combine_soft_autofree", test_combine_soft_autofree())
