// Output reliability scenarios

localparam int REL_PROF_REL = 'h18;
localparam int REL_SOFT_MASK = 'h00FF_FF0F;
localparam int REL_SOFT_RESET = 'h0078_B20A;
localparam int REL_REL_RESET = 'hBA98_FEDC;
localparam int REL_ADAPT_RESET = 'h02F0_0260;
localparam int REL_RULES = 7;

typedef struct {
  int keep[REL_CLASSES];
  int fix[REL_CLASSES];
  int soft_keep;
  int soft_fix;
  int unc_cap;
} rel_table_t;

int rel_rule_hits[REL_RULES];
rel_table_t rel_tables[PROFILES];

// ------------------------------------------------------------------------
// Tables

function automatic rel_table_t rel_table_make(int keep0, int keep1, int keep2, int keep3, int fix0,
                                              int fix1, int fix2, int fix3, int soft_keep,
                                              int soft_fix, int unc_cap);
  rel_table_t levels;
  levels.keep = '{keep0, keep1, keep2, keep3};
  levels.fix = '{fix0, fix1, fix2, fix3};
  levels.soft_keep = soft_keep;
  levels.soft_fix = soft_fix;
  levels.unc_cap = unc_cap;
  return levels;
endfunction

// Every entry differs from the others and from the same entry of the reset table
function automatic rel_table_t rel_table_a();
  return rel_table_make(4, 6, 8, 10, 5, 7, 9, 14, 13, 12, 3);
endfunction

// Every entry also differs from the same entry of table A
function automatic rel_table_t rel_table_b();
  return rel_table_make(9, 11, 15, 13, 8, 10, 12, 1, 3, 2, 6);
endfunction

function automatic rel_table_t rel_table_reset();
  return rel_table_make(12, 13, 14, 15, 8, 9, 10, 11, 11, 8, 7);
endfunction

function automatic int rel_reg_of(rel_table_t levels);
  int value;
  value = 0;
  for (int c = 0; c < REL_CLASSES; c++)
    value |= ((levels.keep[c] & 'hF) << (4 * c)) | ((levels.fix[c] & 'hF) << (16 + 4 * c));
  return value;
endfunction

function automatic int rel_soft_reg_of(brc_tb_profile_t prof, rel_table_t levels);
  return (prof.eta & 'hF) | ((prof.thresh & 'hF) << 8) | ((levels.soft_keep & 'hF) << 12) |
      ((levels.soft_fix & 'hF) << 16) | ((levels.unc_cap & 'hF) << 20);
endfunction

function automatic rel_table_t rel_table_of_regs(int soft_value, int rel_value);
  rel_table_t levels;
  for (int c = 0; c < REL_CLASSES; c++) begin
    levels.keep[c] = (rel_value >> (4 * c)) & 'hF;
    levels.fix[c]  = (rel_value >> (16 + 4 * c)) & 'hF;
  end
  levels.soft_keep = (soft_value >> 12) & 'hF;
  levels.soft_fix = (soft_value >> 16) & 'hF;
  levels.unc_cap = (soft_value >> 20) & 'hF;
  return levels;
endfunction

function automatic brc_tb_profile_t rel_with_table(brc_tb_profile_t prof, rel_table_t levels);
  brc_tb_profile_t result;
  result = prof;
  for (int c = 0; c < REL_CLASSES; c++) begin
    result.rel_keep[c] = levels.keep[c];
    result.rel_fix[c]  = levels.fix[c];
  end
  result.rel_soft_keep = levels.soft_keep;
  result.rel_soft_fix = levels.soft_fix;
  result.unc_cap = levels.unc_cap;
  return result;
endfunction

function automatic string rel_table_text(rel_table_t levels);
  return $sformatf(
      "keep %0d %0d %0d %0d fix %0d %0d %0d %0d soft %0d %0d cap %0d",
      levels.keep[0],
      levels.keep[1],
      levels.keep[2],
      levels.keep[3],
      levels.fix[0],
      levels.fix[1],
      levels.fix[2],
      levels.fix[3],
      levels.soft_keep,
      levels.soft_fix,
      levels.unc_cap
  );
endfunction

// Program a profile with a table, then read the table back from the active copy
task automatic rel_program(int profile, brc_tb_profile_t prof, rel_table_t levels);
  int base;
  int value;
  prof = rel_with_table(prof, levels);
  program_profile(profile, prof);
  base = REG_ACTIVE + REG_PROFILE_STRIDE * profile;
  apb.read(base + PROF_SOFT, value);
  if ((value & REL_SOFT_MASK) != rel_soft_reg_of(prof, levels))
    sb.fail($sformatf(
            "profile %0d active PROF_SOFT 0x%08h, expected 0x%08h",
            profile,
            value,
            rel_soft_reg_of(
                prof, levels
            )
            ));
  apb.read(base + REL_PROF_REL, value);
  if (value != rel_reg_of(levels))
    sb.fail($sformatf(
            "profile %0d active PROF_REL 0x%08h, expected 0x%08h", profile, value, rel_reg_of(levels)
            ));
  rel_tables[profile] = levels;
  $display("[%0d] profile %0d table: %s", tb_cycle, profile, rel_table_text(levels));
endtask

// Hard-path profile with a table
task automatic rel_hard_profile(int profile, int n, int k, rel_table_t levels, bit parity = 0,
                                bit enable = 1);
  brc_tb_profile_t prof;
  prof = tb_profile_of(PROFILE_RESET0);
  prof.n = n;
  prof.k = k;
  prof.soft_en = 0;
  prof.out_parity = parity;
  prof.enable = enable;
  rel_program(profile, prof, levels);
endtask

// Soft profile with a table, limits as in the soft scenarios
task automatic rel_soft_profile(int profile, int n, int k, int eta, int deadline, rel_table_t levels,
                                bit retain = 0);
  brc_tb_profile_t prof;
  prof = tb_profile_of(PROFILE_RESET0);
  prof.n = n;
  prof.k = k;
  prof.eta = eta;
  prof.deadline = deadline;
  prof.guard = soft_guard_min(n);
  prof.budget = soft_budget_min(n, k, eta);
  prof.soft_en = 1;
  prof.retain = retain;
  rel_program(profile, prof, levels);
endtask

// ------------------------------------------------------------------------
// Direct checks against the table a test programmed

function automatic void rel_begin(string name);
  foreach (rel_rule_hits[r]) rel_rule_hits[r] = 0;
  for (int p = 0; p < PROFILES; p++) rel_tables[p] = rel_table_reset();
  $display("[%0d] %s: every word is also checked against the table the test programmed",
           tb_cycle, name);
endfunction

function automatic string rel_rule_name(int rule);
  case (rule)
    MODEL_RULE_UNCHECKED: return "unchecked";
    MODEL_RULE_SOFT: return "soft";
    MODEL_RULE_UNCORRECTABLE: return "uncorrectable";
    default: return $sformatf("class %0d", rule);
  endcase
endfunction

// Compare a word's lanes and margin, as the scoreboard collected them, with the model under the
// given table rather than the word's own snapshot; returns the rule
function automatic int rel_check_word(brc_word w, rel_table_t levels, string label);
  int erased_out[512];
  int rel_out[512];
  int table_in[MODEL_REL_TABLE_LEN];
  int margin;
  int kind;
  int rule;
  int mismatches;
  brc_out_word seen;
  string where;

  where = $sformatf("%s: %s", label, w.describe());
  seen = w.out;
  if (seen == null) begin
    sb.fail($sformatf("%s: the word did not leave", where));
    return -1;
  end

  // Build the model inputs
  foreach (erased_out[i]) erased_out[i] = (i < w.n) ? int'(w.erased_on_output(i)) : 0;
  rel_table_of(rel_with_table(w.prof, levels), table_in);
  if (w.exp_outcome == OUTCOME_UNCORRECTABLE) kind = MODEL_REL_UNCORRECTABLE;
  else if (w.exp_soft) kind = MODEL_REL_SOFT;
  else kind = MODEL_REL_HARD;
  rule = brc_model_reliability(w.n, w.k, kind, w.exp_rho, w.rx_hard, w.rx_rel, w.rx_erased,
                               erased_out, w.model_word, table_in, rel_out, margin);
  if (rule < 0 || rule >= REL_RULES) begin
    sb.fail($sformatf("%s: the model gives no reliability (kind %0d)", where, kind));
    return -1;
  end
  rel_rule_hits[rule]++;

  // Compare margin and lanes
  if (int'(seen.side.margin) != margin)
    sb.fail($sformatf("%s: margin %0d, expected %0d (%s)", where, seen.side.margin, margin,
                      rel_rule_name(rule)));
  if (seen.rel.size() != w.exp_sym.size())
    sb.fail($sformatf("%s: %0d lanes, expected %0d", where, seen.rel.size(), w.exp_sym.size()));
  mismatches = 0;
  for (int j = 0; j < seen.rel.size() && j < w.exp_sym.size(); j++) begin
    if (seen.rel[j] != rel_out[w.n-1-j]) begin
      mismatches++;
      if (mismatches <= 4)
        sb.fail($sformatf(
                "%s: position %0d reliability %0d, expected %0d (%s, channel %0d, erased %0d)",
                where,
                w.n - 1 - j,
                seen.rel[j],
                rel_out[w.n-1-j],
                rel_rule_name(rule),
                w.rx_rel[w.n-1-j],
                w.exp_era[j]
                ));
    end
  end
  if (mismatches > 4) sb.fail($sformatf("%s: %0d lanes differ", where, mismatches));
  return rule;
endfunction

function automatic void rel_check_list(brc_word words[$], rel_table_t levels, string label);
  foreach (words[i]) void'(rel_check_word(words[i], levels, label));
endfunction

// Each word against the table its profile was last given
function automatic void rel_check_all(brc_word words[$], string label);
  foreach (words[i]) void'(rel_check_word(words[i], rel_tables[words[i].profile], label));
endfunction

// Fail for every rule that no word reached
function automatic void rel_expect_rules(int rules[$], string label);
  string line;
  line = "";
  for (int r = 0; r < REL_RULES; r++)
    line = {line, $sformatf(" %s:%0d", rel_rule_name(r), rel_rule_hits[r])};
  $display("[%0d] %s: word rules%s", tb_cycle, label, line);
  foreach (rules[i])
    if (rel_rule_hits[rules[i]] == 0)
      sb.fail($sformatf("%s: no word took the %s rule", label, rel_rule_name(rules[i])));
endfunction

// ------------------------------------------------------------------------
// Words

// Erasure with two weak bits whose hard decision is right or, with wrong set, wrong
function automatic void rel_erase(brc_word w, int pos, bit wrong);
  int first;
  int second;
  int bit_value;
  first  = rng.range(0, 9);
  second = (first + rng.range(1, 9)) % 10;
  for (int b = 0; b < 10; b++) begin
    bit_value = (w.cw[pos] >> b) & 1;
    if (b == first || b == second) begin
      if (wrong && b == first) bit_value ^= 1;
      w.llr[10*pos+b] = stim.llr_for(bit_value, rng.range(1, w.prof.thresh - 1));
    end else begin
      w.llr[10*pos+b] = stim.llr_for(bit_value, stim.strong_magnitude(w.prof.thresh));
    end
  end
endfunction

// Strong errors, erasures with the right hard decision (kept) and with a wrong one (flipped)
function automatic brc_word rel_word(int stream, int profile, int errors, int kept, int flipped);
  brc_word w;
  int positions[$];
  w = stim.new_word(stream, profile);
  stim.pick_positions(w.n, errors + kept + flipped, positions);
  foreach (positions[j]) begin
    if (j < errors) stim.make_error(w, positions[j]);
    else rel_erase(w, positions[j], j >= errors + kept);
  end
  w.inj_errors   = errors;
  w.inj_erasures = kept + flipped;
  stim.predict(w);
  return w;
endfunction

// Words of a profile from rows of errors, kept and flipped erasures
function automatic void rel_words_of(ref brc_word words[$], input int profile, int first_stream,
                                     int mixes[$][3]);
  foreach (mixes[i])
    words.push_back(rel_word((first_stream + i) % STREAMS, profile, mixes[i][0], mixes[i][1],
                             mixes[i][2]));
endfunction

// Hard-path words of every class at n - k = 48, with unchecked and failing words
function automatic void rel_class_words48(ref brc_word words[$], input int profile,
                                          int first_stream);
  int mixes[$][3];
  mixes = '{
      '{24, 0, 0},
      '{23, 0, 1},
      '{0, 20, 27},
      '{1, 6, 40},
      '{23, 0, 0},
      '{22, 1, 0},
      '{1, 20, 24},
      '{22, 0, 0},
      '{20, 2, 1},
      '{0, 22, 21},
      '{0, 0, 0},
      '{1, 0, 0},
      '{21, 0, 0},
      '{20, 0, 1},
      '{5, 4, 6},
      '{0, 30, 0},
      '{0, 48, 0},
      '{0, 0, 48},
      '{0, 24, 24},
      '{25, 0, 0},
      '{2, 47, 0},
      '{0, 25, 24}
  };
  rel_words_of(words, profile, first_stream, mixes);
endfunction

// The same at n - k = 16
function automatic void rel_class_words16(ref brc_word words[$], input int profile,
                                          int first_stream);
  int mixes[$][3];
  mixes = '{
      '{8, 0, 0},
      '{0, 7, 8},
      '{7, 0, 0},
      '{6, 1, 1},
      '{6, 0, 0},
      '{0, 6, 5},
      '{0, 0, 0},
      '{3, 2, 2},
      '{0, 8, 8},
      '{0, 16, 0},
      '{9, 0, 0},
      '{0, 9, 8}
  };
  rel_words_of(words, profile, first_stream, mixes);
endfunction

// Failing word that the model's soft decoder cannot correct either
function automatic brc_word rel_soft_failure(int stream, int profile);
  brc_word w;
  for (int attempt = 0; attempt < 20; attempt++) begin
    w = rel_word(stream, profile, 30, 0, 0);
    if (!w.soft_possible) continue;
    w.soft_model();
    if (w.soft_rc != 1) break;
  end
  if (!w.soft_possible || w.soft_rc == 1) sb.fail("testbench: no word found that the soft path fails");
  w.soft_need = SOFT_ADMIT;
  return w;
endfunction

// Pop every record; the margin of a record is zero because no passing word makes one, and
// the engine bit is zero unless the word was admitted
task automatic rel_pop_records(string label);
  int status;
  int data[3];
  int popped;
  int engines;
  logic [95:0] bits;
  brc_record_t record;
  popped = 0;
  apb.read(REG_REC_STATUS, status);
  while ((status & 'hFF) != 0 && popped < REC_DEPTH) begin
    for (int j = 0; j < 3; j++) apb.read(REG_REC_DATA0 + 4 * j, data[j]);
    bits = {data[2], data[1], data[0]};
    record = bits[RECORD_W-1:0];
    engines = (SOFT_EN && record.path.soft_dec) ? SOFT_ENGINES : 1;
    if (record.margin != 0 || data[2][31:RECORD_W-64] != 0 || int'(record.soft_engine) >= engines)
      sb.fail($sformatf(
        "%s: record stream %0d tag 0x%04h path %b, REC_DATA2 0x%08h has margin, engine or unused bits set",
              label,
        record.stream,
        record.tag,
        record.path,
              data[2]
              ));
    apb.write(REG_REC_POP, 1);
    popped++;
    apb.read(REG_REC_STATUS, status);
  end
  $display("[%0d] %s: %0d records popped and their margins read", tb_cycle, label, popped);
endtask

// ------------------------------------------------------------------------
// Scenarios

// Hard-path words of every class, unchecked and failing words, on two profiles with their own
// tables
task automatic test_rel_hard_classes();
  brc_word words[$];

  rel_begin("rel_hard_classes");
  rel_hard_profile(0, 458, 410, rel_table_a());
  rel_hard_profile(1, 60, 44, rel_table_b());
  rel_class_words48(words, 0, 0);
  rel_class_words16(words, 1, 3);
  shuffle_words(words);
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] rel_hard_classes: %0d words back to back over two profiles", tb_cycle,
           words.size());
  send_all(words);
  drain(20000);
  rel_check_all(words, "rel_hard_classes");
  rel_expect_rules('{0, 1, 2, 3, MODEL_RULE_UNCHECKED, MODEL_RULE_UNCORRECTABLE},
                   "rel_hard_classes");
endtask

// Soft results among hard words of every class, then the soft outcomes that leave
// uncorrectable: soft failed, not admitted on a full queue or for rho, erasures and expiry
task automatic test_rel_soft_mix();
  brc_word words[$];
  brc_word hard_words[$];
  brc_word groups[3][$];
  brc_word queue_words[$];
  brc_word held;
  brc_word follower;
  int guard;
  int deadline;

  max_cycles = 600000;
  rel_begin("rel_soft_mix");
  guard = soft_guard_min(458);
  rel_soft_profile(0, 458, 410, 10, 100000, rel_table_a());

  // The follower's guarded urgency falls about 800 cycles after the job's last input beat
  deadline = 800 - ceil_div(458, 4) + 2 * ceil_div(410, 4) + guard;
  rel_soft_profile(1, 458, 410, 10, deadline, rel_table_b());
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // Send soft results among hard words, at most two jobs at a time
  rel_class_words48(hard_words, 0, 8);
  groups[0].push_back(soft_word_at(0, 0, 1000));
  for (int i = 0; i < hard_words.size(); i++) groups[(i < 11) ? 0 : 1].push_back(hard_words[i]);
  groups[1].push_front(soft_word_at(1, 0, 37, 6));
  groups[2].push_back(soft_word_at(2, 0, 5, 12));
  groups[2].push_back(rel_soft_failure(3, 0));
  groups[2].push_back(rel_word(4, 0, 2, 20, 27));
  groups[2].push_back(rel_word(5, 0, 1, 25, 25));
  foreach (groups[g]) begin
    $display("[%0d] rel_soft_mix: group of %0d words", tb_cycle, groups[g].size());
    send_all(groups[g]);
    drain(40000);
    foreach (groups[g][i]) words.push_back(groups[g][i]);
  end

  // Fill the queue with four jobs so that the fifth is not admitted
  for (int i = 0; i < 5; i++) queue_words.push_back(soft_word_at(10 + i, 0, 600 - 37 * i));
  queue_words[4].soft_need = SOFT_NOT_ADMITTED;
  $display("[%0d] rel_soft_mix: five failing words back to back", tb_cycle);
  send_all(queue_words);
  drain(100000);

  // Expire a job behind a short-deadline word on its stream
  held = soft_word_at(20, 0, 1023);
  held.soft_need = SOFT_EXPIRE;
  follower = rel_word(20, 1, 3, 0, 0);
  $display("[%0d] rel_soft_mix: job followed by a DEADLINE %0d word", tb_cycle, deadline);
  send_all('{held, follower});
  drain(60000);
  $display("rel_soft_mix: %s", sb.soft_summary());

  rel_check_all(words, "rel_soft_mix");
  rel_check_all(queue_words, "rel_soft_mix queue");
  rel_check_all('{held, follower}, "rel_soft_mix expiry");
  rel_expect_rules('{0, 1, 2, 3, MODEL_RULE_UNCHECKED, MODEL_RULE_SOFT, MODEL_RULE_UNCORRECTABLE},
                   "rel_soft_mix");
  if (sb.soft_failed == 0) sb.fail("rel_soft_mix: no soft failure");
  if (sb.soft_expired == 0) sb.fail("rel_soft_mix: no expiry");
  if (sb.soft_not_admitted == 0) sb.fail("rel_soft_mix: no word refused admission");
endtask

// Integrity, profile and length words, combined re-reads and parity output
task automatic test_rel_events();
  brc_word words[$];
  brc_word shaped[$];
  brc_word parity_words[$];
  brc_word first;
  brc_word second;
  brc_word w;

  max_cycles = 800000;
  rel_begin("rel_events");
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);

  // Combine re-reads first, while no other record is held
  if (COMBINE_EN) begin
    comb_slots_clear();
    rel_soft_profile(0, 458, 410, 10, 60000, rel_table_a(), 1);
    for (int round = 0; round < 2; round++) begin
      void'(comb_reread_pair(1 + round, 8 + round, 0, 480, 0, first, second));
      $display("[%0d] rel_events: re-read for the hard path, %0d and %0d symbol errors", tb_cycle,
               first.inj_errors, second.inj_errors);
      comb_reads(first, second, "rel_events");
      words.push_back(first);
      words.push_back(second);
    end
    if (SOFT_EN) begin
      void'(comb_reread_pair(4, 12, 0, 250, 1, first, second));
      $display("[%0d] rel_events: re-read for the soft path, %0d and %0d symbol errors", tb_cycle,
               first.inj_errors, second.inj_errors);
      comb_reads(first, second, "rel_events soft");
      if (!second.exp_soft) sb.fail("rel_events: the combined word did not take the soft path");
      words.push_back(first);
      words.push_back(second);
    end
    comb_free_all_slots();
    comb_slots_clear();
    rel_check_all(words, "rel_events combined");
  end else begin
    $display("[%0d] rel_events: the build has no combining", tb_cycle);
  end
  words.delete();

  // Force a read-back fault during a commit
  if (SOFT_EN) begin
    rel_soft_profile(0, 458, 410, 10, 30000, rel_table_a());
`ifdef BRC_TB_COMMIT_RDATA
    w = soft_word_at(3, 0, 517);
    w.soft_need = SOFT_INTEGRITY;
    w.integrity_any_data = 1;
    $display("[%0d] rel_events: forcing the store read data during the commit", tb_cycle);
    fork
      send_all('{w});
      begin
        while (w.t_last_in < 0) @(posedge clk);
        wait_cycles(soft_t_prep(458, 410, 10));
        force `BRC_TB_COMMIT_RDATA = '1;
        while (!(out_if.tvalid === 1'b1) && tb_cycle < w.t_last_in + 20000) @(posedge clk);
        release `BRC_TB_COMMIT_RDATA;
      end
    join
    drain(30000);
    if (w.exp_reason != REASON_INTEGRITY) sb.fail("rel_events: no integrity fault");
    words.push_back(w);
`else
    sb.fail("rel_events: the store read data path is not defined (BRC_TB_COMMIT_RDATA)");
`endif
  end

  // Send length and profile words, then parity output with 10% idle input
  rel_hard_profile(0, 458, 410, rel_table_a());
  rel_hard_profile(2, 458, 410, rel_table_b(), 0, 0);
  rel_hard_profile(3, 200, 152, rel_table_b(), 1);
  for (int i = 0; i < 3; i++) begin
    shaped.push_back(early_last_word(4 + i, 0, (i == 0) ? 1 : rng.range(2, 110)));
    shaped.push_back(missing_last_word(7 + i, 0, 1 + i));
    shaped.push_back(make_word(10 + i, 2, i, i));
  end
  $display("[%0d] rel_events: length and profile words", tb_cycle);
  send_all(shaped);
  drain(20000);
  rel_class_words48(parity_words, 3, 16);
  det.gap_percent = 10;
  $display("[%0d] rel_events: %0d words with parity output", tb_cycle, parity_words.size());
  send_all(parity_words);
  drain(20000);
  det.gap_percent = 0;
  foreach (shaped[i]) words.push_back(shaped[i]);
  foreach (parity_words[i]) words.push_back(parity_words[i]);
  rel_check_all(words, "rel_events");
  rel_expect_rules('{0, 1, 2, 3, MODEL_RULE_UNCHECKED, MODEL_RULE_UNCORRECTABLE}, "rel_events");
  rel_pop_records("rel_events");
endtask

// A table rewritten and applied while words of the old one, a soft job among them, wait in the
// block; the words on each side show their own table
task automatic test_rel_table_rewrite();
  brc_word old_words[$];
  brc_word new_words[$];
  int mixes[$][3];
  int in_flight;
  int value;

  max_cycles = 400000;
  rel_begin("rel_table_rewrite");
  rel_soft_profile(0, 458, 410, 10, 100000, rel_table_a());
  det.gap_percent = 0;
  mixes = '{'{0, 0, 0}, '{3, 0, 2}, '{22, 1, 0}, '{24, 0, 0}, '{0, 20, 28}, '{2, 47, 0}};

  // Hold old words in the store behind a stalled output
  old_words.push_back(soft_word_at(1, 0, 700));
  rel_words_of(old_words, 0, 2, mixes);
  out.set_mode(READY_RANDOM, 0);
  $display("[%0d] rel_table_rewrite: %0d words of table A with the output stalled", tb_cycle,
           old_words.size());
  send_all(old_words);
  wait_cycles(300);

  // Apply the new table while they wait
  rel_program(0, stim.prof[0], rel_table_b());
  in_flight = sb.outstanding();
  $display("[%0d] rel_table_rewrite: table B applied with %0d old words in flight", tb_cycle,
           in_flight);
  if (in_flight != old_words.size())
    sb.fail($sformatf("rel_table_rewrite: %0d of %0d old words in flight at APPLY", in_flight,
                      old_words.size()));

  // Send new words, then release the output
  new_words.push_back(soft_word_at(10, 0, 650));
  rel_words_of(new_words, 0, 11, mixes);
  send_all(new_words);
  wait_cycles(200);
  out.set_mode(READY_ALWAYS);
  drain(60000);
  rel_check_list(old_words, rel_table_a(), "rel_table_rewrite old");
  rel_check_list(new_words, rel_table_b(), "rel_table_rewrite new");
  rel_expect_rules('{0, 1, 3, MODEL_RULE_UNCHECKED, MODEL_RULE_SOFT, MODEL_RULE_UNCORRECTABLE},
                   "rel_table_rewrite");
  apb.read(REG_SHADOW + REL_PROF_REL, value);
  if (value != rel_reg_of(rel_table_b()))
    sb.fail($sformatf("rel_table_rewrite: shadow PROF_REL 0x%08h after the run", value));
endtask

// Reset values, masks, APPLY and refusal of the table registers, the ID and the record margin
task automatic test_rel_regs();
  int value;
  int soft_value[PROFILES];
  int rel_value[PROFILES];
  int base;
  brc_tb_profile_t prof;
  brc_word words[$];
  rel_table_t levels;

  rel_begin("rel_regs");

  // Check the reset values and the ID
  apb.read(REG_ID, value);
  if (value != TB_ID_VALUE)
    sb.fail($sformatf("ID reads 0x%08h, expected 0x%08h", value, TB_ID_VALUE));
  for (int p = 0; p < PROFILES; p++) begin
    for (int active = 0; active < 2; active++) begin
      base = (active ? REG_ACTIVE : REG_SHADOW) + REG_PROFILE_STRIDE * p;
      apb.read(base + PROF_SOFT, value);
      if (value != REL_SOFT_RESET)
        sb.fail($sformatf("profile %0d %s PROF_SOFT resets to 0x%08h", p,
                          active ? "active" : "shadow", value));
      apb.read(base + REL_PROF_REL, value);
      if (value != REL_REL_RESET)
        sb.fail($sformatf("profile %0d %s PROF_REL resets to 0x%08h", p,
                          active ? "active" : "shadow", value));
    end
  end
  $display("[%0d] rel_regs: reset values read", tb_cycle);

  // Check PROF_ADAPT after PROF_REL, and that the active copy ignores writes
  for (int p = 0; p < PROFILES; p++) begin
    for (int active = 0; active < 2; active++) begin
      base = (active ? REG_ACTIVE : REG_SHADOW) + REG_PROFILE_STRIDE * p;
      apb.read(base + PROF_ADAPT, value);
      if (value != REL_ADAPT_RESET)
        sb.fail($sformatf("profile %0d %s PROF_ADAPT reads 0x%08h", p,
                          active ? "active" : "shadow", value));
    end
    apb.write(REG_ACTIVE + REG_PROFILE_STRIDE * p + PROF_ADAPT, 32'hFFFF_FFFF);
    apb.write(REG_ACTIVE + REG_PROFILE_STRIDE * p + REL_PROF_REL, 32'h1234_5678);
    apb.write(REG_ACTIVE + REG_PROFILE_STRIDE * p + PROF_SOFT, 32'hFFFF_FFFF);
  end

  // Check the shadow masks, then write a table into each shadow
  for (int p = 0; p < PROFILES; p++) begin
    base = REG_SHADOW + REG_PROFILE_STRIDE * p;
    apb.write(base + PROF_SOFT, 32'hFFFF_FFFF);
    apb.read(base + PROF_SOFT, value);
    if (value != REL_SOFT_MASK) sb.fail($sformatf("profile %0d PROF_SOFT of all ones 0x%08h", p, value));
    apb.write(base + REL_PROF_REL, 32'hFFFF_FFFF);
    apb.read(base + REL_PROF_REL, value);
    if (value != 32'hFFFF_FFFF) sb.fail($sformatf("profile %0d PROF_REL of all ones 0x%08h", p, value));
    apb.write(base + REL_PROF_REL, 0);
    apb.read(base + REL_PROF_REL, value);
    if (value != 0) sb.fail($sformatf("profile %0d PROF_REL of zero 0x%08h", p, value));
    soft_value[p] = (stim.prof[p].eta & 'hF) | ((stim.prof[p].thresh & 'hF) << 8) |
        (int'(rng.next32()) & 'h00FF_F000);
    rel_value[p] = int'(rng.next32());
    apb.write(base + PROF_SOFT, soft_value[p]);
    apb.write(base + REL_PROF_REL, rel_value[p]);
    apb.read(base + PROF_SOFT, value);
    if (value != soft_value[p])
      sb.fail($sformatf("profile %0d shadow PROF_SOFT 0x%08h, wrote 0x%08h", p, value, soft_value[p]));
    apb.read(base + REL_PROF_REL, value);
    if (value != rel_value[p])
      sb.fail($sformatf("profile %0d shadow PROF_REL 0x%08h, wrote 0x%08h", p, value, rel_value[p]));
  end

  // Check the active copies before and after APPLY
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) begin
      apb.write(REG_CTRL, 1);
      wait_apply();
    end
    for (int p = 0; p < PROFILES; p++) begin
      base = REG_ACTIVE + REG_PROFILE_STRIDE * p;
      apb.read(base + PROF_SOFT, value);
      if (value != (pass ? soft_value[p] : REL_SOFT_RESET))
        sb.fail($sformatf("profile %0d active PROF_SOFT 0x%08h %s APPLY", p, value,
                          pass ? "after" : "before"));
      apb.read(base + REL_PROF_REL, value);
      if (value != (pass ? rel_value[p] : REL_REL_RESET))
        sb.fail($sformatf("profile %0d active PROF_REL 0x%08h %s APPLY", p, value,
                          pass ? "after" : "before"));
    end
  end
  for (int p = 0; p < PROFILES; p++) begin
    levels = rel_table_of_regs(soft_value[p], rel_value[p]);
    stim.prof[p] = rel_with_table(stim.prof[p], levels);
    rel_tables[p] = levels;
  end
  $display("[%0d] rel_regs: shadows written and applied", tb_cycle);

  // Check that a refused profile keeps its old table
  base = REG_SHADOW + REG_PROFILE_STRIDE * 3;
  apb.write(base + PROF_CODE, code_reg(stim.prof[3]) & ~'h3FF | 60);
  apb.write(base + REL_PROF_REL, ~rel_value[3]);
  apb.write(base + PROF_SOFT, soft_value[3] ^ 'h00FF_F000);
  apb.write(REG_CTRL, 1);
  wait_apply();
  apb.read(REG_STATUS, value);
  if (!value[1]) sb.fail("rel_regs: STATUS does not show the refused profile");
  apb.read(REG_ACTIVE + REG_PROFILE_STRIDE * 3 + REL_PROF_REL, value);
  if (value != rel_value[3])
    sb.fail($sformatf("refused profile 3 active PROF_REL 0x%08h, expected 0x%08h", value,
                      rel_value[3]));
  apb.read(REG_ACTIVE + REG_PROFILE_STRIDE * 3 + PROF_SOFT, value);
  if (value != soft_value[3])
    sb.fail($sformatf("refused profile 3 active PROF_SOFT 0x%08h, expected 0x%08h", value,
                      soft_value[3]));
  apb.write(base + PROF_CODE, code_reg(stim.prof[3]));
  apb.write(base + REL_PROF_REL, rel_value[3]);
  apb.write(base + PROF_SOFT, soft_value[3]);
  apb.write(REG_CTRL, 1);
  wait_apply();
  apb.read(REG_STATUS, value);
  if (value[1]) sb.fail("rel_regs: STATUS shows a refusal after a legal APPLY");

  // Send words under the written tables and pop their records
  prof = stim.prof[1];
  prof.enable = 1;
  prof.soft_en = 0;
  prof.n = 60;
  prof.k = 44;
  rel_program(1, prof, rel_tables[1]);
  prof = stim.prof[0];
  prof.soft_en = 0;
  rel_program(0, prof, rel_tables[0]);
  rel_class_words16(words, 1, 0);
  words.push_back(rel_word(20, 0, 0, 48, 0));
  words.push_back(rel_word(21, 0, 4, 3, 3));
  words.push_back(rel_word(22, 0, 26, 0, 0));
  det.gap_percent = 0;
  out.set_mode(READY_ALWAYS);
  $display("[%0d] rel_regs: %0d words under the written tables", tb_cycle, words.size());
  send_all(words);
  drain(20000);
  rel_check_all(words, "rel_regs");
  rel_expect_rules('{MODEL_RULE_UNCHECKED, MODEL_RULE_UNCORRECTABLE}, "rel_regs");
  rel_pop_records("rel_regs");
endtask
