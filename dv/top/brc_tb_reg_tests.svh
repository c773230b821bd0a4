// Register scenarios

localparam int REG_PROFILE_REGS = 8;
localparam int REG_PROFILE_MASK[REG_PROFILE_REGS] = '{
    'h03FF_03FF,
    'h00FF_FF0F,
    'h000F_FFFF,
    'h0000_FFFF,
    'h0000_FFFF,
    'h0000_000F,
    'hFFFF_FFFF,
    'hFFFF_07F1
};
localparam int REG_SOFT_INDEX = 1;
localparam int REG_ADAPT_RESET = 'h02F0_0260;
localparam int REG_IRQ_MASK = 'h1FF;
localparam int REG_ID_VALUE = TB_ID_VALUE;
localparam int REG_REC_DATA_WORDS = 3;
localparam int REG_TIME_MASK = 'h00FF_FFFF;
localparam int REG_SLOT_REFUSED = 31;
localparam int REG_GENERATOR_BUILD_MAX = 1024;
localparam int REG_RESET_READY_EDGE = 3;

// Expected register contents, and the profiles that a write to PROF_SOFT or PROF_ADAPT marked
int reg_shadow[PROFILES][REG_PROFILE_REGS];
int reg_active[PROFILES][REG_PROFILE_REGS];
bit reg_marked[PROFILES];
int reg_status;
int reg_irq_enable;
int reg_irq_status;
int reg_slot_word[SLOT_COUNT];
int reg_slot_tag[SLOT_COUNT];
longint reg_time_origin;
bit reg_time_known = 1'b0;
int reg_wait_states = 0;

// Retained slot of each word that makes a record, by word id; -1 when not retained
int reg_retained[int];

// ------------------------------------------------------------------------
// Register model

function automatic int reg_profile_word(brc_tb_profile_t prof, int index);
  case (index)
    0: return code_reg(prof);
    1: return soft_reg(prof);
    2: return prof.deadline;
    3: return prof.guard;
    4: return prof.budget;
    5: return flags_reg(prof);
    6: return rel_reg(prof);
    default: return adapt_reg(prof);
  endcase
endfunction

function automatic brc_tb_profile_t reg_profile_of(int regs[REG_PROFILE_REGS]);
  brc_tb_profile_t prof;
  prof.n = regs[0] & 'h3FF;
  prof.k = (regs[0] >> 16) & 'h3FF;
  prof.eta = regs[1] & 'hF;
  prof.thresh = (regs[1] >> 8) & 'hF;
  prof.deadline = regs[2] & 'hF_FFFF;
  prof.guard = regs[3] & 'hFFFF;
  prof.budget = regs[4] & 'hFFFF;
  prof.enable = regs[5] & 1;
  prof.soft_en = (regs[5] >> 1) & 1;
  prof.retain = (regs[5] >> 2) & 1;
  prof.out_parity = (regs[5] >> 3) & 1;
  prof.rel_soft_keep = (regs[1] >> 12) & 'hF;
  prof.rel_soft_fix = (regs[1] >> 16) & 'hF;
  prof.unc_cap = (regs[1] >> 20) & 'hF;
  for (int c = 0; c < REL_CLASSES; c++) begin
    prof.rel_keep[c] = (regs[6] >> (4 * c)) & 'hF;
    prof.rel_fix[c]  = (regs[6] >> (16 + 4 * c)) & 'hF;
  end
  prof.adapt_en = regs[7] & 1;
  prof.win = (regs[7] >> 4) & 'hF;
  prof.probe = (regs[7] >> 8) & 'h7;
  prof.tau_min = (regs[7] >> 16) & 'hF;
  prof.tau_max = (regs[7] >> 20) & 'hF;
  prof.hyst = (regs[7] >> 24) & 'hFF;
  return prof;
endfunction

// FLAGS of an active copy: the build clears what it cannot do
function automatic int reg_active_flags(int flags);
  int value;
  value = flags & 'hF;
  if (!SOFT_EN) value = value & ~2;
  if (!COMBINE_EN) value = value & ~4;
  return value;
endfunction

function automatic void reg_model_reset();
  brc_tb_profile_t prof;
  for (int p = 0; p < PROFILES; p++) begin
    prof = tb_profile_of((p == 0) ? PROFILE_RESET0 : PROFILE_RESET_OFF);
    for (int i = 0; i < REG_PROFILE_REGS; i++) begin
      reg_shadow[p][i] = reg_profile_word(prof, i);
      reg_active[p][i] = reg_shadow[p][i];
    end
    reg_active[p][5] = reg_active_flags(reg_shadow[p][5]);
    reg_marked[p] = 0;
  end
  reg_status = 0;
  reg_irq_enable = 0;
  reg_irq_status = 0;
  foreach (reg_slot_word[s]) begin
    reg_slot_word[s] = 0;
    reg_slot_tag[s]  = 0;
  end
  reg_time_known = 1'b0;
endfunction

// Copy the shadows as an APPLY does and keep the stimulus profiles in step. An unmarked profile
// keeps its active threshold, which no controller moves here, and a refused one keeps its mark.
function automatic void reg_model_apply();
  bit refused;
  int soft_word;
  brc_tb_profile_t prof;
  refused = 1'b0;
  for (int p = 0; p < PROFILES; p++) begin
    soft_word = reg_shadow[p][REG_SOFT_INDEX];
    if (!reg_marked[p])
      soft_word = (soft_word & ~'h0F00) | (reg_active[p][REG_SOFT_INDEX] & 'h0F00);
    prof = reg_profile_of(reg_shadow[p]);
    prof.thresh = (soft_word >> 8) & 'hF;
    if (tb_profile_legal(prof)) begin
      for (int i = 0; i < REG_PROFILE_REGS; i++) reg_active[p][i] = reg_shadow[p][i];
      reg_active[p][REG_SOFT_INDEX] = soft_word;
      reg_active[p][5] = reg_active_flags(reg_shadow[p][5]);
      reg_marked[p] = 0;
    end else begin
      reg_active[p][5] = reg_active[p][5] & ~1;
      refused = 1'b1;
    end
    stim.prof[p] = reg_profile_of(reg_active[p]);
  end
  reg_status = refused ? 2 : 0;
  reg_irq_status = reg_irq_status | (1 << IRQ_APPLIED);
endfunction

function automatic int reg_profile_addr(bit active, int profile, int index);
  return (active ? REG_ACTIVE : REG_SHADOW) + REG_PROFILE_STRIDE * profile + 4 * index;
endfunction

// ------------------------------------------------------------------------
// APB accesses with every pin under control

task automatic reg_access(bit write, int addr, int wdata, output int rdata, output bit error,
                          input logic [3:0] strobe = 4'hF, input logic [2:0] prot = 3'b000);
  int waited;
  @(negedge clk);
  apb_if.psel = 1'b1;
  apb_if.penable = 1'b0;
  apb_if.pwrite = write;
  apb_if.paddr = APB_ADDR_W'(addr);
  apb_if.pwdata = write ? wdata : 32'h0;
  apb_if.pstrb = write ? strobe : 4'h0;
  apb_if.pprot = prot;
  @(negedge clk);
  apb_if.penable = 1'b1;
  waited = 0;
  forever begin
    @(posedge clk);
    if (apb_if.pready) break;
    waited++;
    if (waited > 200) break;
  end
  rdata = int'(apb_if.prdata);
  error = apb_if.pslverr;
  apb.last_access = tb_cycle;
  if (!apb_if.pready) sb.fail($sformatf("apb: no pready for 0x%03h", addr));
  else if (waited != reg_wait_states)
    sb.fail(
        $sformatf(
        "apb: access to 0x%03h took %0d wait states, expected %0d", addr, waited, reg_wait_states));
  @(negedge clk);
  apb.idle();
endtask

task automatic reg_read(int addr, int expected, string what, bit error_expected = 0,
                        logic [2:0] prot = 3'b000);
  int data;
  bit error;
  reg_access(1'b0, addr, 0, data, error, 4'h0, prot);
  if (error != error_expected || data != expected)
    sb.fail($sformatf(
            "%s: read 0x%03h gave 0x%08h pslverr %0d, expected 0x%08h pslverr %0d",
            what,
            addr,
            data,
            error,
            expected,
            error_expected
            ));
endtask

// Note the mark of a write to a shadow PROF_SOFT or PROF_ADAPT
function automatic void reg_mark(int addr);
  int offset;
  addr = addr & ~3;
  if (addr < REG_SHADOW || addr >= REG_SHADOW + PROFILES * REG_PROFILE_STRIDE) return;
  offset = (addr - REG_SHADOW) % REG_PROFILE_STRIDE;
  if (offset == PROF_SOFT || offset == PROF_ADAPT)
    reg_marked[(addr - REG_SHADOW) / REG_PROFILE_STRIDE] = 1;
endfunction

task automatic reg_write(int addr, int data, bit error_expected = 0, logic [3:0] strobe = 4'hF,
                         logic [2:0] prot = 3'b000);
  int rdata;
  bit error;
  reg_access(1'b1, addr, data, rdata, error, strobe, prot);
  if (!error && strobe != 0) reg_mark(addr);
  if (error != error_expected)
    sb.fail(
        $sformatf(
        "write 0x%03h strobes %b: pslverr %0d, expected %0d", addr, strobe, error, error_expected));
endtask

// TIME counts every cycle; a read returns it as it was in the setup cycle
task automatic reg_check_time(string where, output int value);
  bit error;
  int rdata;
  longint origin;
  reg_access(1'b0, REG_TIME, 0, rdata, error);
  value = rdata;
  if (error || (rdata & ~REG_TIME_MASK) != 0) begin
    sb.fail($sformatf("%s: TIME reads 0x%08h pslverr %0d", where, rdata, error));
    return;
  end
  origin = (apb.last_access - 1 - reg_wait_states) - longint'(rdata);
  if (!reg_time_known) begin
    reg_time_origin = origin;
    reg_time_known  = 1'b1;
  end else if (origin != reg_time_origin) begin
    sb.fail($sformatf(
            "%s: TIME reads %0d at edge %0d, counting from %0d instead of %0d",
            where,
            rdata,
            apb.last_access - 1,
            origin,
            reg_time_origin
            ));
  end
endtask

// Every mapped register against the model
task automatic reg_check_all(string where);
  int value;
  int held;
  int errors_before;
  errors_before = sb.errors;
  held = rec_model.size();
  reg_read(REG_ID, REG_ID_VALUE, {where, ", ID"});
  reg_read(REG_BUILD, build_value(), {where, ", BUILD"});
  reg_read(REG_CTRL, 0, {where, ", CTRL"});
  reg_read(REG_STATUS, reg_status, {where, ", STATUS"});
  reg_read(REG_IRQ_STATUS, reg_irq_status | ((held > 0) ? 1 : 0), {where, ", IRQ_STATUS"});
  reg_read(REG_IRQ_ENABLE, reg_irq_enable, {where, ", IRQ_ENABLE"});
  reg_check_time(where, value);
  reg_read(REG_REC_STATUS, held | (rec_model_dropped << 16), {where, ", REC_STATUS"});
  if (held == 0)
    for (int j = 0; j < REG_REC_DATA_WORDS; j++)
      reg_read(REG_REC_DATA0 + 4 * j, 0, $sformatf("%s, REC_DATA%0d", where, j));
  reg_read(REG_REC_POP, 0, {where, ", REC_POP"});

  // Controller state as the testbench follows it
  for (int p = 0; p < PROFILES; p++) begin
    reg_read(REG_ADAPT_STATUS + REG_ADAPT_STRIDE * p, adapt.status_word(p), $sformatf(
             "%s, ADAPT_STATUS %0d", where, p));
    reg_read(REG_ADAPT_FAILS + REG_ADAPT_STRIDE * p, adapt.fails_word(p), $sformatf(
             "%s, ADAPT_FAILS %0d", where, p));
  end
  for (int p = 0; p < PROFILES; p++) begin
    for (int i = 0; i < REG_PROFILE_REGS; i++) begin
      reg_read(reg_profile_addr(0, p, i), reg_shadow[p][i], $sformatf(
               "%s, profile %0d shadow word %0d", where, p, i));
      reg_read(reg_profile_addr(1, p, i), reg_active[p][i], $sformatf(
               "%s, profile %0d active word %0d", where, p, i));
    end
  end
  for (int i = 0; i < COUNTERS; i++)
    reg_read(REG_COUNTER + 4 * i, sb.tally[i], $sformatf("%s, counter %0d", where, i));
  for (int s = 0; s < SLOT_COUNT; s++) begin
    if (COMBINE_EN) begin
      reg_read(slot_reg_addr(s, SLOT_REG_STATE), reg_slot_word[s], $sformatf(
               "%s, SLOT_STATE %0d", where, s));
      reg_read(slot_reg_addr(s, SLOT_REG_TAG), reg_slot_tag[s], $sformatf(
               "%s, SLOT_TAG %0d", where, s));
      reg_read(slot_reg_addr(s, SLOT_REG_ARM), 0, $sformatf("%s, SLOT_ARM %0d", where, s));
      reg_read(slot_reg_addr(s, SLOT_REG_FREE), 0, $sformatf("%s, SLOT_FREE %0d", where, s));
    end else begin
      for (int r = 0; r < 4; r++)
      reg_read(slot_reg_addr(s, 4 * r), 0, $sformatf("%s, slot %0d without combining", where, s),
               1);
    end
  end
  check_irq_level(where);
  $display("[%0d] %s: register map checked, %0d mismatches", tb_cycle, where,
           sb.errors - errors_before);
endtask

// Unmapped offsets, with low address bits set on a few
function automatic void reg_unmapped(ref int addrs[$]);
  addrs = '{'h01C, 'h01D, 'h034, 'h038, 'h03C, 'h03F, 'h060, 'h062, 'h07C, 'h0FC, 'h230, 'h233,
           'h234, 'h2FC};
  if (COMBINE_EN) begin
    addrs.push_back('h340);
    addrs.push_back('h344);
    addrs.push_back('h3FC);
  end else begin
    for (int s = 0; s < SLOT_COUNT; s++)
    for (int r = 0; r < 4; r++) addrs.push_back(slot_reg_addr(s, 4 * r));
    addrs.push_back(slot_reg_addr(0, SLOT_REG_ARM) + 1);
  end
  addrs.push_back('h400);
  addrs.push_back('h800);
  addrs.push_back('hFFC);
endfunction

// Write a whole profile into its shadow registers
task automatic reg_write_profile(int profile, brc_tb_profile_t prof);
  for (int i = 0; i < REG_PROFILE_REGS; i++) begin
    reg_shadow[profile][i] = reg_profile_word(prof, i) & REG_PROFILE_MASK[i];
    reg_write(reg_profile_addr(0, profile, i), reg_profile_word(prof, i));
  end
endtask

// APPLY with idle inputs, then the model
task automatic reg_apply();
  apb.write(REG_CTRL, 1);
  wait_apply();
  reg_model_apply();
endtask

function automatic brc_tb_profile_t reg_make_profile(
    int n, int k, int eta, int thresh, int deadline, int guard, int budget, int flags,
    int adapt = REG_ADAPT_RESET);
  brc_tb_profile_t prof;
  prof = tb_profile_of(PROFILE_RESET_OFF);
  prof.adapt_en = adapt & 1;
  prof.win = (adapt >> 4) & 'hF;
  prof.probe = (adapt >> 8) & 'h7;
  prof.tau_min = (adapt >> 16) & 'hF;
  prof.tau_max = (adapt >> 20) & 'hF;
  prof.hyst = (adapt >> 24) & 'hFF;
  prof.n = n;
  prof.k = k;
  prof.eta = eta;
  prof.thresh = thresh;
  prof.deadline = deadline;
  prof.guard = guard;
  prof.budget = budget;
  prof.enable = flags & 1;
  prof.soft_en = (flags >> 1) & 1;
  prof.retain = (flags >> 2) & 1;
  prof.out_parity = (flags >> 3) & 1;
  return prof;
endfunction

// Hard-path profile of (458, 410) that retains failed words
task automatic reg_retain_profile(int profile, bit retain, bit enable = 1, int deadline = -1);
  brc_tb_profile_t prof;
  prof = tb_profile_of(PROFILE_RESET0);
  if (deadline > 0) prof.deadline = deadline;
  prof.soft_en = 0;
  prof.retain = retain;
  prof.enable = enable;

  // Parity output frees the store slot right after the last output beat, which the record
  // latency check relies on
  prof.out_parity = 1;
  program_profile(profile, prof);
endtask

// ------------------------------------------------------------------------
// Slots and records

task automatic reg_slot_expect(int slot, int state, int profile, int stream, int tag, bit refused,
                               string where);
  int word;
  int tag_read;
  int expected;
  expected = state | (profile << 2) | (stream << 4) | (int'(refused) << REG_SLOT_REFUSED);
  apb.read(slot_reg_addr(slot, SLOT_REG_STATE), word);
  apb.read(slot_reg_addr(slot, SLOT_REG_TAG), tag_read);
  if (word != expected || tag_read != tag)
    sb.fail($sformatf(
            "%s: slot %0d SLOT_STATE 0x%08h SLOT_TAG 0x%08h, expected 0x%08h and 0x%08h",
            where,
            slot,
            word,
            tag_read,
            expected,
            tag
            ));
endtask

task automatic reg_slot_expect_free(int slot, string where);
  reg_slot_expect(slot, SLOT_STATE_FREE, 0, 0, 0, 0, where);
endtask

task automatic reg_slot_expect_word(int slot, int state, brc_word w, string where);
  reg_slot_expect(slot, state, w.profile, w.stream, w.tag, 0, where);
endtask

task automatic reg_slot_arm(int slot, int stream, int tag);
  apb.write(slot_reg_addr(slot, SLOT_REG_ARM), (tag & 'hFFFF) | ((stream & 'h1F) << 16));
endtask

task automatic reg_slot_free(int slot);
  apb.write(slot_reg_addr(slot, SLOT_REG_FREE), int'(rng.next32()));
endtask

task automatic reg_slot_state(int slot, output int state, output bit refused);
  int word;
  apb.read(slot_reg_addr(slot, SLOT_REG_STATE), word);
  state   = word & 3;
  refused = (word >> REG_SLOT_REFUSED) & 1;
endtask

// Record of a retained word: slot number and the retained bit
function automatic void reg_check_retained_record(brc_record_t record, brc_word w, int slot);
  if (int'(record.stream) != w.stream || int'(record.tag) != w.tag) begin
    sb.fail($sformatf(
            "record order: head is stream %0d tag 0x%04h, expected %s",
            record.stream,
            record.tag,
            w.describe()
            ));
    return;
  end
  if (record.outcome != w.exp_outcome || record.reason != w.exp_reason ||
        record.path != {1'b0, w.exp_soft} || !record.retained ||
        int'(record.retain_slot) != slot || int'(record.erasures) != w.exp_rho)
    sb.fail($sformatf(
            "%s: record outcome %0d reason %0d path %b erasures %0d retained %0d slot %0d, expected retained in slot %0d",
            w.describe(),
            record.outcome,
            record.reason,
            record.path,
            record.erasures,
            record.retained,
            record.retain_slot,
            slot
            ));
  check_record_margin(record, w);
  check_record_engine(record, w);
endfunction

// Pop every record the model holds; retained words carry their slot
task automatic reg_pop_records(string where);
  int status;
  brc_record_t record;
  brc_word w;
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
    w = rec_model[0];
    read_record(record);
    if (reg_retained.exists(w.id) && reg_retained[w.id] >= 0)
      reg_check_retained_record(record, w, reg_retained[w.id]);
    else check_record(record, w);
    apb.write(REG_REC_POP, 1);
    model_pop();
  end
  apb.read(REG_REC_STATUS, status);
  if ((status & 'hFF) != 0)
    sb.fail($sformatf("%s: REC_STATUS 0x%08h after popping", where, status));
  rec_model_dropped = (status >> 16) & 'hFFFF;
endtask

// Send words one after the other and push their records in completion order
task automatic reg_run(brc_word words[$]);
  send_all(words);
  wait_idle(16);
  model_push_done(words);
endtask

// Failed word of a retaining profile; the word takes the given slot or none (-1)
function automatic brc_word reg_retained_word(int stream, int profile, int slot);
  brc_word w;
  w = failing_word(stream, profile);
  reg_retained[w.id] = slot;
  return w;
endfunction

// ------------------------------------------------------------------------
// Reset

// Edge k after the release of rst_ni is seen as tb_cycle reg_reset_base + k
longint reg_reset_base;

// Hold reset for a few cycles; the caller releases it
task automatic reg_reset_enter();
  rst_n = 1'b0;
  det.abort = 1;
  wait_cycles(6);
  void'(sb.flush());
  stim.reset_profiles();
  rec_model.delete();
  rec_model_dropped = 0;
  reg_retained.delete();
  reg_model_reset();
  while (det.busy) @(posedge clk);
endtask

// Release at a falling edge; the next rising edge is edge 1
task automatic reg_reset_release();
  @(negedge clk);
  reg_reset_base = tb_cycle - 1;
  rst_n = 1'b1;
  det.abort = 0;
endtask

// TIME after a reset: it starts from zero when the block leaves reset
task automatic reg_check_time_origin(string where);
  int value;
  reg_check_time(where, value);
  if (reg_time_origin - reg_reset_base < 2 || reg_time_origin - reg_reset_base > REG_RESET_READY_EDGE)
    sb.fail($sformatf(
            "%s: TIME counts from edge %0d after the release of reset",
            where,
            reg_time_origin - reg_reset_base
            ));
endtask

// ------------------------------------------------------------------------
// Scenarios

// Every register: reset values, masks, access kinds, unmapped offsets, strobes and APPLY
task automatic test_reg_map();
  int addrs[$];
  int read_only[$];
  int pattern;
  int value;
  brc_tb_profile_t prof;
  brc_word words[$];

  reg_model_reset();
  reg_check_all("reg_map reset");

  // Unmapped offsets: error, zero data, no effect
  reg_unmapped(addrs);
  $display("[%0d] reg_map: %0d unmapped offsets", tb_cycle, addrs.size());
  foreach (addrs[i]) begin
    reg_read(addrs[i], 0, "unmapped", 1);
    reg_write(addrs[i], 32'hFFFF_FFFF, 1);
  end
  reg_check_all("reg_map after unmapped writes");

  // Field masks of every shadow register
  for (int p = 0; p < PROFILES; p++) begin
    for (int i = 0; i < REG_PROFILE_REGS; i++) begin
      reg_write(reg_profile_addr(0, p, i), 32'hFFFF_FFFF);
      reg_read(reg_profile_addr(0, p, i), REG_PROFILE_MASK[i], "shadow of all ones");
      reg_write(reg_profile_addr(0, p, i), 0);
      reg_read(reg_profile_addr(0, p, i), 0, "shadow of zero");
      pattern = int'(rng.next32());
      reg_write(reg_profile_addr(0, p, i), pattern);
      reg_shadow[p][i] = pattern & REG_PROFILE_MASK[i];
    end
  end
  reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  reg_read(REG_IRQ_ENABLE, REG_IRQ_MASK, "IRQ_ENABLE of all ones");
  pattern = int'(rng.next32());
  reg_write(REG_IRQ_ENABLE, pattern);
  reg_irq_enable = pattern & REG_IRQ_MASK;

  // Zero to CTRL and other bits of CTRL do not APPLY
  reg_write(REG_CTRL, 32'hFFFF_FFFE);
  reg_write(REG_CTRL, 0);
  wait_cycles(4);
  reg_check_all("reg_map after random shadows");

  // Read-only registers ignore writes; write-only ones read zero
  read_only = '{REG_ID, REG_BUILD, REG_STATUS, REG_TIME, REG_REC_STATUS};
  for (int j = 0; j < REG_REC_DATA_WORDS; j++) read_only.push_back(REG_REC_DATA0 + 4 * j);
  for (int p = 0; p < PROFILES; p++) begin
    read_only.push_back(REG_ADAPT_STATUS + REG_ADAPT_STRIDE * p);
    read_only.push_back(REG_ADAPT_FAILS + REG_ADAPT_STRIDE * p);
  end
  for (int p = 0; p < PROFILES; p++)
    for (int i = 0; i < REG_PROFILE_REGS; i++) read_only.push_back(reg_profile_addr(1, p, i));
  if (COMBINE_EN)
    for (int s = 0; s < SLOT_COUNT; s++) begin
      read_only.push_back(slot_reg_addr(s, SLOT_REG_STATE));
      read_only.push_back(slot_reg_addr(s, SLOT_REG_TAG));
    end
  foreach (read_only[i]) reg_write(read_only[i], 32'hFFFF_FFFF);
  foreach (read_only[i]) reg_write(read_only[i], int'(rng.next32()));
  reg_check_all("reg_map after writes to read-only registers");

  // Writes with every strobe low change nothing, not even W1C, APPLY or a slot command
  apb.write(REG_CTRL, 1);
  wait_apply();
  reg_model_apply();
  for (int p = 0; p < PROFILES; p++)
    for (int i = 0; i < REG_PROFILE_REGS; i++)
      reg_write(reg_profile_addr(0, p, i), ~reg_shadow[p][i], 0, 4'b0000);
  reg_write(REG_IRQ_ENABLE, ~reg_irq_enable, 0, 4'b0000);
  reg_write(REG_IRQ_STATUS, REG_IRQ_MASK, 0, 4'b0000);
  reg_write(REG_CTRL, 1, 0, 4'b0000);
  reg_write(REG_REC_POP, 1, 0, 4'b0000);
  if (COMBINE_EN) begin
    reg_write(slot_reg_addr(1, SLOT_REG_ARM), 'h0003_1234, 0, 4'b0000);
    reg_write(slot_reg_addr(2, SLOT_REG_FREE), 1, 0, 4'b0000);
  end
  wait_cycles(4);
  reg_check_all("reg_map after writes without strobes");

  // Any single strobe writes the whole word
  for (int b = 0; b < 4; b++) begin
    pattern = int'(rng.next32());
    reg_write(reg_profile_addr(0, 2, 2), pattern, 0, 4'(1 << b));
    reg_shadow[2][2] = pattern & REG_PROFILE_MASK[2];
    reg_read(reg_profile_addr(0, 2, 2), reg_shadow[2][2], $sformatf(
             "DEADLINE written with strobe %0d alone", b));
  end

  // Address bits 1:0 are ignored
  for (int low = 1; low < 4; low++) begin
    reg_read(REG_ID + low, REG_ID_VALUE, "ID at an unaligned address");
    pattern = int'(rng.next32());
    reg_write(reg_profile_addr(0, 1, 3) + low, pattern);
    reg_shadow[1][3] = pattern & REG_PROFILE_MASK[3];
    reg_read(reg_profile_addr(0, 1, 3) + (low ^ 3), reg_shadow[1][3],
             "EXPIRE_GUARD at an unaligned address");
    reg_read('h01C + low, 0, "unmapped at an unaligned address", 1);
  end

  // Protection bits are ignored
  reg_read(REG_BUILD, build_value(), "BUILD with pprot 7", 0, 3'b111);
  pattern = int'(rng.next32());
  reg_write(reg_profile_addr(0, 3, 4), pattern, 0, 4'hF, 3'b111);
  reg_shadow[3][4] = pattern & REG_PROFILE_MASK[4];
  reg_read(reg_profile_addr(0, 3, 4), reg_shadow[3][4], "SOFT_BUDGET with pprot 5", 0, 3'b101);
  reg_check_all("reg_map after strobes, address bits and pprot");

  // APPLY: every flag set on profile 1, soft, retain and adaptation without enable on profile 2,
  // an illegal profile 3
  prof = tb_profile_of(PROFILE_RESET0);
  reg_write_profile(0, prof);
  reg_write_profile(1, reg_make_profile(200, 152, 6, 3, 9000, 300, 3000, 'hF));
  reg_write_profile(2, reg_make_profile(60, 44, 4, 1, 5000, 200, 2000, 'h6, 'h0150_0331));
  reg_write_profile(3, reg_make_profile(600, 552, 10, 2, 12000, 600, 7000, 'h1));
  reg_check_all("reg_map shadows written, active copies unchanged");
  reg_write(REG_IRQ_STATUS, REG_IRQ_MASK);
  reg_irq_status = 0;
  reg_apply();
  reg_check_all("reg_map after APPLY with profile 3 refused");

  // Writing 0 keeps APPLIED, writing 1 clears it
  reg_write(REG_IRQ_STATUS, 0);
  reg_read(REG_IRQ_STATUS, 1 << IRQ_APPLIED, "IRQ_STATUS after writing 0");
  reg_write(REG_IRQ_STATUS, ~(1 << IRQ_APPLIED));
  reg_read(REG_IRQ_STATUS, 1 << IRQ_APPLIED, "IRQ_STATUS after W1C of the other bits");
  reg_write(REG_IRQ_STATUS, 1 << IRQ_APPLIED);
  reg_irq_status = 0;
  reg_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after W1C of APPLIED");

  // Profile 3 legal; profile 1 refused for eta 0 and profile 2 for WIN 11 keep their fields
  reg_write_profile(3, reg_make_profile(458, 410, 10, 2, 12000, 600, 7000, 'h9));
  reg_write_profile(1, reg_make_profile(200, 152, 0, 3, 7000, 300, 3000, 'hF));
  reg_write_profile(2, reg_make_profile(60, 44, 4, 3, 5000, 200, 2000, 'h6, 'h0150_03B1));
  reg_apply();
  reg_check_all("reg_map after APPLY with profiles 1 and 2 refused");

  // Both corrected; profile 2 restarts at its new shadow threshold 2
  reg_write_profile(1, reg_make_profile(200, 152, 6, 3, 9000, 300, 3000, 'hF));
  reg_write_profile(2, reg_make_profile(60, 44, 4, 2, 5000, 200, 2000, 'h6, 'h0150_0331));
  reg_apply();
  reg_check_all("reg_map after APPLY of legal profiles");

  // Words through the applied profiles, one of them disabled
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;
  words.push_back(passing_word(1, 0));
  words.push_back(passing_word(2, 1));
  words.push_back(passing_word(3, 3));
  words.push_back(make_word(4, 2, 0, 0));
  words.push_back(passing_word(5, 1));
  $display("[%0d] reg_map: %0d words over the applied profiles", tb_cycle, words.size());
  reg_run(words);
  reg_irq_status = reg_irq_status | (1 << IRQ_UNCORRECTABLE);
  reg_check_all("reg_map after words");
  reg_pop_records("reg_map");
endtask

// Slot commands: refusals, FREE on FREE, PENDING, ARM and re-ARM, FREE of BUSY and ARMED
task automatic test_reg_slot_cmds();
  brc_word w;
  brc_word words[$];
  brc_word held[SLOT_COUNT];
  int state;
  bit refused;
  bit saw_pending;
  longint pending_from;
  longint pending_to;

  if (!COMBINE_EN) begin
    sb.fail("reg_slot_cmds: the build has no combine slots");
    return;
  end
  reg_retain_profile(1, 1);
  reg_retain_profile(2, 0);
  reg_retain_profile(3, 1, 0);
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;
  for (int s = 0; s < SLOT_COUNT; s++) reg_slot_expect_free(s, "reset");

  // ARM on FREE is refused, FREE on FREE accepted and clears REFUSED
  $display("[%0d] reg_slot_cmds: commands on FREE slots", tb_cycle);
  reg_slot_arm(0, 5, 'h1234);
  reg_slot_expect(0, SLOT_STATE_FREE, 0, 0, 0, 1, "ARM on a FREE slot");
  reg_slot_arm(2, 6, 'h2345);
  reg_slot_expect(2, SLOT_STATE_FREE, 0, 0, 0, 1, "ARM on a FREE slot");
  reg_slot_expect_free(1, "slot 1 after refusals on others");
  reg_slot_expect_free(3, "slot 3 after refusals on others");
  reg_slot_free(0);
  reg_slot_expect_free(0, "FREE on a refused FREE slot");
  reg_slot_expect(2, SLOT_STATE_FREE, 0, 0, 0, 1, "slot 2 after FREE on slot 0");
  reg_slot_free(2);
  reg_slot_expect_free(2, "FREE on a refused FREE slot");
  reg_slot_free(3);
  reg_slot_expect_free(3, "FREE on a FREE slot");

  // Passing, short and disabled-profile words take no slot
  words.push_back(passing_word(3, 1));
  words.push_back(early_last_word(4, 1, 30));
  words.push_back(make_word(5, 3, 0, 0));
  words.push_back(failing_word(6, 2));
  reg_run(words);
  for (int s = 0; s < SLOT_COUNT; s++) reg_slot_expect_free(s, "after words that are not retained");

  // A failed word: PENDING from its verdict, BUSY once it is final; commands meanwhile refused
  $display("[%0d] reg_slot_cmds: commands while the slot is PENDING", tb_cycle);
  w = reg_retained_word(7, 1, 0);
  saw_pending = 0;
  pending_from = -1;
  pending_to = -1;
  fork
    send_all('{w});
    begin
      while (w.t_first_in < 0) @(posedge clk);
      do begin
        reg_slot_state(0, state, refused);
      end while (state == SLOT_STATE_FREE && tb_cycle < w.t_first_in + 3000);
      if (state == SLOT_STATE_PENDING) begin
        saw_pending  = 1;
        pending_from = apb.last_access - 1;
        reg_slot_free(0);
        reg_slot_arm(0, 8, 'h7777);
        reg_slot_state(0, state, refused);
        if (!refused || state == SLOT_STATE_FREE || state == SLOT_STATE_ARMED)
          sb.fail(
              $sformatf(
              "commands on a PENDING slot: state %0d REFUSED %0d, expected refusals", state, refused
              ));
        while (state == SLOT_STATE_PENDING && tb_cycle < w.t_first_in + 5000)
        reg_slot_state(0, state, refused);
        pending_to = apb.last_access - 1;
      end else begin
        sb.fail($sformatf("failed retained word: slot 0 went from FREE to state %0d", state));
      end
    end
  join
  wait_idle(16);
  model_push_done('{w});
  $display("[%0d] reg_slot_cmds: slot 0 PENDING seen from %0d to %0d, input last beat %0d",
           tb_cycle, pending_from, pending_to, w.t_last_in);
  if (!saw_pending) sb.fail("slot 0 never read PENDING");
  reg_slot_expect(0, SLOT_STATE_BUSY, 1, 7, w.tag, 1, "retained word after refused commands");

  // ARM a BUSY slot, ARM it again, FREE it while ARMED
  reg_slot_arm(0, 9, 'hABCD);
  reg_slot_expect(0, SLOT_STATE_ARMED, 1, 9, 'hABCD, 0, "ARM on a BUSY slot");
  reg_slot_arm(0, 10, 'hBCDE);
  reg_slot_expect(0, SLOT_STATE_ARMED, 1, 10, 'hBCDE, 0, "ARM on an ARMED slot");
  reg_slot_free(0);
  reg_slot_expect_free(0, "FREE on an ARMED slot");
  reg_slot_arm(0, 9, 'hABCD);
  reg_slot_expect(0, SLOT_STATE_FREE, 0, 0, 0, 1, "ARM after the slot was freed");
  reg_slot_free(0);

  // Lowest free slot first; FREE on BUSY; the freed slot is taken again
  $display("[%0d] reg_slot_cmds: allocation order and FREE on BUSY", tb_cycle);
  held[0] = reg_retained_word(11, 1, 0);
  held[1] = reg_retained_word(12, 1, 1);
  reg_run('{held[0], held[1]});
  reg_slot_expect_word(0, SLOT_STATE_BUSY, held[0], "first of two failed words");
  reg_slot_expect_word(1, SLOT_STATE_BUSY, held[1], "second of two failed words");
  reg_slot_free(0);
  reg_slot_expect_free(0, "FREE on a BUSY slot");
  reg_slot_expect_word(1, SLOT_STATE_BUSY, held[1], "slot 1 after FREE of slot 0");
  held[0] = reg_retained_word(13, 1, 0);
  reg_run('{held[0]});
  reg_slot_expect_word(0, SLOT_STATE_BUSY, held[0], "failed word after FREE of slot 0");
  reg_slot_arm(2, 14, 'h0F0F);
  reg_slot_expect(2, SLOT_STATE_FREE, 0, 0, 0, 1, "ARM on a FREE slot among BUSY ones");
  reg_slot_expect_word(0, SLOT_STATE_BUSY, held[0], "slot 0 after a refusal on slot 2");
  reg_slot_expect_word(1, SLOT_STATE_BUSY, held[1], "slot 1 after a refusal on slot 2");
  reg_slot_free(2);
  reg_slot_expect_free(2, "FREE after a refusal");

  // All four taken: a fifth failure is not retained
  held[2] = reg_retained_word(15, 1, 2);
  held[3] = reg_retained_word(16, 1, 3);
  w = reg_retained_word(17, 1, -1);
  reg_run('{held[2], held[3], w});
  for (int s = 0; s < SLOT_COUNT; s++)
    reg_slot_expect_word(s, SLOT_STATE_BUSY, held[s], "every slot taken");

  // Too many erasures is retained as well
  reg_slot_free(3);
  held[3] = make_word(18, 1, 0, 60);
  reg_retained[held[3].id] = 3;
  reg_run('{held[3]});
  reg_slot_expect_word(3, SLOT_STATE_BUSY, held[3], "word with too many erasures");
  reg_pop_records("reg_slot_cmds");

  for (int s = 0; s < SLOT_COUNT; s++) reg_slot_free(s);
  for (int s = 0; s < SLOT_COUNT; s++) reg_slot_expect_free(s, "end");
endtask

// Failed word that the soft path admits and cannot correct
function automatic brc_word reg_soft_failing_word(int stream, int profile);
  brc_word w;
  for (int attempt = 0; attempt < 20; attempt++) begin
    w = make_word(stream, profile, rng.range(30, 40), 0);
    if (!w.soft_possible) continue;
    w.soft_model();
    if (w.soft_rc != 1) break;
  end
  if (!w.soft_possible || w.soft_rc == 1)
    sb.fail("testbench: no word found that the soft path fails to correct");
  w.soft_need = SOFT_RESULT;
  return w;
endfunction

// Same LLRs again, as a new word
function automatic brc_word reg_copy_word(brc_word w);
  brc_word copy;
  copy = stim.new_word(w.stream, w.profile);
  copy.cw = w.cw;
  copy.llr = w.llr;
  copy.cw_is_codeword = w.cw_is_codeword;
  copy.inj_errors = w.inj_errors;
  copy.inj_erasures = w.inj_erasures;
  stim.predict(copy);
  copy.soft_need = w.soft_need;
  return copy;
endfunction

// Counters of the soft path and combining against the scoreboard; COMBINE_MISMATCH is given
task automatic reg_expect_counters(string where, int mismatches);
  int value;
  wait_cycles(8);
  for (int i = 0; i < COUNTERS; i++) begin
    apb.read(REG_COUNTER + 4 * i, value);
    if (value != ((i == CNT_COMBINE_MISMATCH) ? mismatches : sb.tally[i]))
      sb.fail($sformatf(
              "%s: counter %0d reads %0d, expected %0d",
              where,
              i,
              value,
              (i == CNT_COMBINE_MISMATCH) ? mismatches : sb.tally[i]
              ));
  end
endtask

// irq_o follows an enable write and a W1C one cycle later
task automatic reg_irq_edges(int source, string where);
  longint target;
  irq_rose_at = -1;
  apb.write(REG_IRQ_ENABLE, 1 << source);
  target = apb.last_access;
  wait_cycles(3);
  if (irq_rose_at != target + 1)
    sb.fail($sformatf(
            "%s: IRQ_ENABLE of source %0d written at %0d, irq_o rose at %0d",
            where,
            source,
            target,
            irq_rose_at
            ));
  irq_fell_at = -1;
  apb.write(REG_IRQ_STATUS, 1 << source);
  target = apb.last_access;
  wait_cycles(3);
  if (irq_fell_at != target + 1)
    sb.fail($sformatf(
            "%s: source %0d cleared at %0d, irq_o fell at %0d", where, source, target, irq_fell_at
            ));
  apb.write(REG_IRQ_ENABLE, 0);
  cov.sample_irq(source);
endtask

// Mismatched word for an armed slot, sent from a chosen edge with one APB write placed around
// it. The word's first beat is offered right after the edge start.
task automatic reg_mismatch_run(brc_word w, longint start, int write_offset, int addr, int data,
                                bit place_write);
  fork
    begin
      wait_edge(start);
      det.send(w);
    end
    if (place_write) write_at(start + write_offset, addr, data);
  join
  wait_idle(16);
endtask

// Word sent into the stream of a job a given number of cycles after the job's last input beat
task automatic reg_send_behind(brc_word job, brc_word follower, int join_at);
  while (job.t_last_in < 0) @(posedge clk);
  send_at(follower, job.t_last_in + join_at);
endtask

// Every enabled profile shares one DEADLINE until the short-DEADLINE expiry, so that no word is
// long and the total backlog test stays off. That expiry comes after an APPLY that lowers the
// DEADLINE of profile 1 and takes the long EXPIRE_GUARD off profile 2, which leaves the backlog
// limit far above the few words in flight.
localparam int REG_IRQ_DEADLINE = 13000;
localparam int REG_IRQ_SHORT_DEADLINE = 3000;
localparam int REG_IRQ_LONG_GUARD = 9000;
localparam int REG_IRQ_APPLY_DEADLINE = 14000;

// Lower DL_min with the block empty: the APPLY waits for the backlog test and sets APPLIED
task automatic reg_irq_lower(int guard);
  brc_tb_profile_t short_prof;
  brc_tb_profile_t guard_prof;
  longint write_edge;
  longint effect;
  int status;
  short_prof = stim.prof[1];
  short_prof.deadline = REG_IRQ_SHORT_DEADLINE;
  guard_prof = stim.prof[2];
  guard_prof.guard = guard;
  write_shadow(1, short_prof);
  write_shadow(2, guard_prof);
  apply_dated_write(write_edge);
  apb.read(REG_STATUS, status);
  apply_dated_end("reg_irq_soft: DEADLINE of profile 1 lowered", 1, write_edge, status, effect);
  stim.prof[1] = active_of(short_prof);
  stim.prof[2] = active_of(guard_prof);
  expect_status(1 << IRQ_APPLIED, "after the APPLY that lowers DL_min");
  apb.write(REG_IRQ_STATUS, 32'h1FF);
endtask

// Soft path and combining: outcomes, their counters and interrupts
task automatic test_reg_irq_soft();
  brc_word w;
  brc_word retained;
  brc_word template;
  brc_word follower;
  int guard;
  int join_at;
  int status;
  int value;
  int set_delay;
  int count_delay;
  int mismatches;
  int mismatch_profile;
  longint set_edge;
  longint start;
  longint clear_edge;
  bit same_set;
  bit same_count;

  max_cycles = 400000;
  guard = soft_guard_min(458);
  join_at = soft_t_prep(458, 410, 10) + brc_model_out_latency(458, 410, 0) + 200;
  soft_profile(0, 458, 410, 10, REG_IRQ_DEADLINE, guard, soft_budget_min(458, 410, 10));
  soft_profile(1, 458, 410, 10, REG_IRQ_DEADLINE, guard, soft_budget_min(458, 410, 10));
  soft_profile(2, 458, 410, 10, REG_IRQ_DEADLINE, REG_IRQ_LONG_GUARD, soft_budget_min(458, 410, 10));
  hard_profile(3, 458, 410, REG_IRQ_DEADLINE, 600, 0);
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_IRQ_ENABLE, 0);
  for (int i = 0; i < COUNTERS; i++) apb.write(REG_COUNTER + 4 * i, 0);
  mismatches = 0;

  // Soft corrected: a record, no UNCORRECTABLE
  w = soft_word_at(1, 0, 600);
  $display("[%0d] reg_irq_soft: a soft-corrected word", tb_cycle);
  reg_run('{w});
  expect_status(1 << IRQ_REC_AVAIL, "after a soft-corrected word");
  reg_expect_counters("after a soft-corrected word", mismatches);
  reg_pop_records("soft corrected");

  // Soft failed
  w = reg_soft_failing_word(2, 0);
  $display("[%0d] reg_irq_soft: a word the soft path cannot correct", tb_cycle);
  reg_run('{w});
  expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE), "after a soft-failed word");
  reg_expect_counters("after a soft-failed word", mismatches);
  reg_irq_edges(IRQ_UNCORRECTABLE, "soft failed");
  reg_pop_records("soft failed");

  // Not admitted: too many erasures for the soft path, and a profile without it
  do begin
    w = make_word(3, 0, 1, 47);
  end while (w.exp_outcome != OUTCOME_UNCORRECTABLE);
  w.soft_need = SOFT_NOT_ADMITTED;
  template = failing_word(4, 3);
  $display("[%0d] reg_irq_soft: two words that are not admitted", tb_cycle);
  reg_run('{w, template});
  expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE), "after words not admitted");
  reg_expect_counters("after words not admitted", mismatches);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  reg_pop_records("not admitted");

  // Expiry by the long EXPIRE_GUARD, then by the short DEADLINE, of a word that joins the
  // job's stream once the job is in the interpolators
  for (int p = 2; p >= 1; p--) begin
    if (p == 1) reg_irq_lower(guard);
    w = soft_word_at(5 + p, 0, 1023);
    w.soft_need = SOFT_EXPIRE;
    follower = passing_word(5 + p, p);
    $display("[%0d] reg_irq_soft: a job that expires by the %s of a later word", tb_cycle,
             (p == 1) ? "DEADLINE" : "EXPIRE_GUARD");
    fork
      reg_run('{w});
      reg_send_behind(w, follower, join_at);
    join
    $display("reg_irq_soft: %s", soft_line(w));
    expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE) | (1 << IRQ_EXPIRED),
                  "after an expired job");
    reg_expect_counters("after an expired job", mismatches);
    reg_irq_edges(IRQ_EXPIRED, "expired");
    expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_UNCORRECTABLE), "after W1C of EXPIRED");
    apb.write(REG_IRQ_STATUS, 32'hFF);
    reg_pop_records("expired");
  end

  // W1C of EXPIRED around its set; the same LLRs give the same expiry cycle
  template = soft_word_at(8, 0, 1023);
  template.soft_need = SOFT_EXPIRE;
  w = reg_copy_word(template);
  fork
    w1c_race(IRQ_EXPIRED, w, 3000, 0, set_edge);
    reg_send_behind(w, passing_word(8, 1), join_at);
  join
  model_push(w);
  set_delay = int'(set_edge - w.t_last_in);
  same_set  = 0;
  for (int offset = -1; offset <= 1; offset++) begin
    w = reg_copy_word(template);
    fork
      w1c_race(IRQ_EXPIRED, w, set_delay, offset, set_edge);
      reg_send_behind(w, passing_word(8, 1), join_at);
    join
    model_push(w);
    if (set_edge - w.t_last_in == set_delay && offset == 0) same_set = 1;
  end
  $display("[%0d] reg_irq_soft: EXPIRED set %0d cycles after the last input beat", tb_cycle,
           set_delay);
  if (!same_set) sb.fail("reg_irq_soft: no W1C of EXPIRED met its set in one cycle");
  apb.write(REG_IRQ_STATUS, 32'hFF);
  reg_pop_records("W1C of EXPIRED");
  reg_expect_counters("after the expiry races", mismatches);

  // Armed slot meets a word of another n: no combine, slot back to BUSY, counter and interrupt
  if (COMBINE_EN) begin
    reg_retain_profile(1, 1, 1, REG_IRQ_DEADLINE);
    mismatch_profile = 2;
    hard_profile(mismatch_profile, 200, 152, REG_IRQ_DEADLINE, 300, 0);
    retained = reg_retained_word(21, 1, 0);
    reg_run('{retained});
    reg_slot_expect_word(0, SLOT_STATE_BUSY, retained, "retained before the mismatch");
    reg_pop_records("retained word");
    apb.write(REG_IRQ_STATUS, 32'hFF);
    apb.write(REG_IRQ_ENABLE, 1 << IRQ_COMBINE);
    reg_slot_arm(0, 20, 'h5A5A);
    w = passing_word(20, mismatch_profile);
    w.tag = 'h5A5A;
    irq_rose_at = -1;
    $display("[%0d] reg_irq_soft: a (200,152) word meets a slot armed with a (458,410) word",
             tb_cycle);
    reg_mismatch_run(w, tb_cycle + 10, 0, 0, 0, 0);
    mismatches++;
    reg_slot_expect_word(0, SLOT_STATE_BUSY, retained, "slot after the mismatch");
    expect_status(1 << IRQ_COMBINE, "after a length mismatch");
    reg_expect_counters("after a length mismatch", mismatches);
    if (irq_rose_at < 0) sb.fail("irq_o never rose for COMBINE");
    set_delay = int'(irq_rose_at - 1 - w.t_first_in);
    apb.write(REG_IRQ_ENABLE, 0);
    reg_irq_edges(IRQ_COMBINE, "combine mismatch");

    // Find the count edge: a read set up at edge e sees counts made up to edge e - 1
    count_delay = -1;
    for (int r = 1; r <= set_delay + 2 && count_delay < 0; r++) begin
      apb.write(REG_COUNTER + 4 * CNT_COMBINE_MISMATCH, 0);
      reg_slot_arm(0, 20, 'h5A5A);
      w = passing_word(20, mismatch_profile);
      w.tag = 'h5A5A;
      start = tb_cycle + 10;
      fork
        reg_mismatch_run(w, start, 0, 0, 0, 0);
        read_at(start + 1 + r, REG_COUNTER + 4 * CNT_COMBINE_MISMATCH, value);
      join
      if (w.t_first_in != start + 1)
        sb.fail($sformatf("mismatch word: first beat taken at %0d, not %0d", w.t_first_in, start + 1
                ));
      if (value != 0) count_delay = r - 1;
      if (value != 0 && r == 1)
        sb.fail("COMBINE_MISMATCH counted before the first beat could be matched");
    end
    mismatches = 1;
    $display(
        "[%0d] reg_irq_soft: COMBINE set %0d and COMBINE_MISMATCH counted %0d cycles after the first beat",
        tb_cycle, set_delay, count_delay);
    if (count_delay < 0) sb.fail("COMBINE_MISMATCH increment edge not found");

    // W1C of COMBINE and a clear of COMBINE_MISMATCH around their set and count
    same_set   = 0;
    same_count = 0;
    for (int offset = -2; offset <= 2; offset++) begin
      apb.write(REG_IRQ_STATUS, 32'hFF);
      apb.write(REG_IRQ_ENABLE, 1 << IRQ_COMBINE);
      reg_slot_arm(0, 20, 'h5A5A);
      w = passing_word(20, mismatch_profile);
      w.tag = 'h5A5A;
      irq_rose_at = -1;
      start = tb_cycle + 10;
      reg_mismatch_run(w, start, 1 + set_delay + offset, REG_IRQ_STATUS, 1 << IRQ_COMBINE, 1);
      clear_edge = apb.last_access;
      set_edge   = irq_rose_at - 1;
      apb.read(REG_IRQ_STATUS, status);
      if (irq_rose_at < 0 || set_edge != w.t_first_in + set_delay)
        sb.fail($sformatf("COMBINE set at %0d, expected %0d", set_edge, w.t_first_in + set_delay));
      else if (status[IRQ_COMBINE] != (clear_edge <= set_edge))
        sb.fail($sformatf(
                "COMBINE set at %0d, W1C at %0d: bit reads %0d",
                set_edge,
                clear_edge,
                status[IRQ_COMBINE]
                ));
      if (clear_edge == set_edge) begin
        same_set = 1;
        cov.sample_race(RACE_W1C_SET);
      end
      $display("[%0d] reg_irq_soft: COMBINE set at %0d, W1C at %0d, bit %0d", tb_cycle, set_edge,
               clear_edge, status[IRQ_COMBINE]);
      if (count_delay < 0) continue;

      apb.write(REG_COUNTER + 4 * CNT_COMBINE_MISMATCH, 0);
      reg_slot_arm(0, 20, 'h5A5A);
      w = passing_word(20, mismatch_profile);
      w.tag = 'h5A5A;
      start = tb_cycle + 10;
      reg_mismatch_run(w, start, 1 + count_delay + offset, REG_COUNTER + 4 * CNT_COMBINE_MISMATCH,
                       0, 1);
      clear_edge = apb.last_access;
      apb.read(REG_COUNTER + 4 * CNT_COMBINE_MISMATCH, value);
      if (value != ((clear_edge <= w.t_first_in + count_delay) ? 1 : 0))
        sb.fail($sformatf(
                "COMBINE_MISMATCH counted at %0d, cleared at %0d: reads %0d",
                w.t_first_in + count_delay,
                clear_edge,
                value
                ));
      if (clear_edge == w.t_first_in + count_delay) begin
        same_count = 1;
        cov.sample_race(RACE_CLEAR_INCREMENT);
      end
      $display("[%0d] reg_irq_soft: COMBINE_MISMATCH counted at %0d, cleared at %0d, reads %0d",
               tb_cycle, w.t_first_in + count_delay, clear_edge, value);
    end
    if (!same_set) sb.fail("reg_irq_soft: no W1C of COMBINE met its set in one cycle");
    if (!same_count)
      sb.fail("reg_irq_soft: no clear of COMBINE_MISMATCH met its increment in one cycle");
    reg_slot_expect_word(0, SLOT_STATE_BUSY, retained, "slot after the mismatch races");
    apb.write(REG_COUNTER + 4 * CNT_COMBINE_MISMATCH, 0);
    mismatches = 0;

    // A re-read of the same length is combined, counted in COMBINED, and frees the slot
    reg_slot_arm(0, 22, 'h6B6B);
    w = stim.new_word(22, 1);
    w.cw = retained.cw;
    w.cw_is_codeword = 1;
    for (int i = 0; i < w.n; i++)
    for (int b = 0; b < 10; b++) w.llr[10*i+b] = ((w.cw[i] >> b) & 1) ? -16 : 15;
    stim.combine(w, retained.llr);
    w.tag = 'h6B6B;
    if (w.exp_outcome == OUTCOME_UNCORRECTABLE)
      sb.fail("testbench: the combined re-read does not decode, so it would be retained again");
    $display("[%0d] reg_irq_soft: a re-read combined with the retained word", tb_cycle);
    reg_run('{w});
    reg_slot_expect_free(0, "after the combine");
    reg_expect_counters("after a combine", mismatches);
    reg_pop_records("combined");
    apb.write(REG_IRQ_STATUS, 32'hFF);
    apb.write(REG_IRQ_ENABLE, 0);
  end

  // APPLY written during an open word waits for its last beat. The DEADLINE goes up, so that
  // DL_min stays and the APPLY does not wait for the backlog test as well.
  apb.write(REG_IRQ_STATUS, 32'hFF);
  apb.write(REG_SHADOW + REG_PROFILE_STRIDE * 3 + PROF_DEADLINE, REG_IRQ_APPLY_DEADLINE);
  apb.write(REG_IRQ_ENABLE, 1 << IRQ_APPLIED);
  w = passing_word(9, 0);
  irq_rose_at = -1;
  fork
    send_all('{w});
    begin
      while (w.t_first_in < 0) @(posedge clk);
      apb.write(REG_CTRL, 1);
      apb.read(REG_CTRL, value);
      apb.read(REG_STATUS, status);
      if (w.t_last_in < 0 && (value != 1 || status[0] != 1))
        sb.fail($sformatf(
                "APPLY during an open word: CTRL %0d STATUS 0x%0h, expected pending", value, status
                ));
      apb.read(REG_IRQ_STATUS, status);
      if (w.t_last_in < 0 && status[IRQ_APPLIED])
        sb.fail("APPLIED set while the word is still open");
    end
  join
  wait_idle(16);
  stim.prof[3].deadline = REG_IRQ_APPLY_DEADLINE;
  if (irq_rose_at != w.t_last_in + 2)
    sb.fail($sformatf(
            "APPLY pending behind a word: last beat at %0d, irq_o rose at %0d, expected %0d",
            w.t_last_in,
            irq_rose_at,
            w.t_last_in + 2
            ));
  $display("[%0d] reg_irq_soft: APPLY took effect after the word's last beat at %0d", tb_cycle,
           w.t_last_in);
  apb.read(REG_ACTIVE + REG_PROFILE_STRIDE * 3 + PROF_DEADLINE, value);
  if (value != REG_IRQ_APPLY_DEADLINE)
    sb.fail($sformatf("active DEADLINE of profile 3 reads %0d", value));
  apb.write(REG_IRQ_ENABLE, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);

  // Any write clears a counter
  reg_expect_counters("before clearing", mismatches);
  for (int i = 0; i < COUNTERS; i++) begin
    apb.write(REG_COUNTER + 4 * i, int'(rng.next32()));
    sb.tally[i] = 0;
  end
  reg_expect_counters("after clearing", 0);
endtask

// Bring the block away from its reset state: profiles, STATUS, IRQ, counters, records, slots
task automatic reg_disturb();
  brc_word words[$];
  brc_word w;
  reg_write_profile(1, reg_make_profile(458, 410, 10, 2, 12000, 600, 7000, 'h5));
  reg_write_profile(2, reg_make_profile(200, 152, 6, 3, 9000, 300, 3000, 'h1));
  reg_write_profile(3, reg_make_profile(600, 552, 10, 2, 12000, 600, 7000, 'h1));
  reg_apply();
  words.push_back(passing_word(1, 2));
  words.push_back(early_last_word(2, 2, 20));
  for (int s = 0; s < 2; s++) begin
    w = failing_word(3 + s, 1);
    reg_retained[w.id] = COMBINE_EN ? s : -1;
    words.push_back(w);
  end
  reg_run(words);
  if (COMBINE_EN) reg_slot_arm(1, 30, 'hF00D);
  apb.write(REG_IRQ_ENABLE, REG_IRQ_MASK);
  for (int p = 0; p < PROFILES; p++)
    for (int i = 0; i < REG_PROFILE_REGS; i++)
      apb.write(reg_profile_addr(0, p, i), int'(rng.next32()));
  $display("[%0d] reset: registers, counters, records%s disturbed", tb_cycle,
           COMBINE_EN ? " and slots" : "");
endtask

// Reset in mid-traffic with one APB transfer around it. Kind 0 holds a write that is open when
// reset falls, kind 1 starts a read in the first cycle after the release, kind 2 holds a read.
task automatic reg_reset_case(int kind, int addr, int wdata, output int rdata);
  brc_word traffic[$];
  brc_word first;
  longint done_edge;
  bit error;
  int value;

  reg_disturb();

  // Words in flight and an APPLY pending behind the open one
  for (int i = 0; i < 12; i++) traffic.push_back(passing_word(rng.range(0, 31), 0));
  fork
    send_all(traffic);
  join_none
  while (traffic[3].t_first_in < 0) @(posedge clk);
  apb.write(REG_CTRL, 1);
  apb.read(REG_CTRL, value);
  if (traffic[3].t_last_in < 0 && value != 1)
    sb.fail($sformatf("reset case %0d: APPLY not pending during an open word", kind));
  $display("[%0d] reset case %0d: %0d words accepted, APPLY pending %0d", tb_cycle, kind,
           sb.outstanding(), value);

  // Reset falls during the setup phase of the held transfer
  @(negedge clk);
  if (kind != 1) begin
    apb_if.psel = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite = (kind == 0);
    apb_if.paddr = APB_ADDR_W'(addr);
    apb_if.pwdata = (kind == 0) ? wdata : 0;
    apb_if.pstrb = (kind == 0) ? 4'hF : 4'h0;
    apb_if.pprot = 3'b000;
  end
  #(HALF_PERIOD / 2);
  rst_n = 1'b0;
  det.abort = 1;
  @(negedge clk);
  if (kind != 1) apb_if.penable = 1'b1;
  reg_reset_enter();
  first = make_word(rng.range(0, 31), 0, rng.range(1, 20), 0);
  reg_reset_release();

  // A read set up in the first cycle; a word offered in the same cycle
  if (kind == 1) begin
    apb_if.psel = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = APB_ADDR_W'(addr);
    apb_if.pwdata = 0;
    apb_if.pstrb = 4'h0;
  end
  fork
    // Offer the beat once the interface shows reset released, still in the first cycle
    begin
      #1;
      det.send(first, 1);
    end
    begin
      if (kind == 1) begin
        @(negedge clk);
        apb_if.penable = 1'b1;
      end
      do @(posedge clk); while (!apb_if.pready && tb_cycle - reg_reset_base < 50);
      done_edge = tb_cycle - reg_reset_base;
      rdata = int'(apb_if.prdata);
      error = apb_if.pslverr;
      @(negedge clk);
      apb.idle();
      if (done_edge != RESET_APB_DONE_EDGE || error)
        sb.fail($sformatf(
                "reset case %0d: transfer to 0x%03h completed at edge %0d pslverr %0d, expected edge %0d",
                kind,
                addr,
                done_edge,
                error,
                RESET_APB_DONE_EDGE
                ));
    end
    begin
      for (int k = 1; k <= REG_RESET_READY_EDGE; k++) begin
        @(posedge clk);
        if (in_if.tready === 1'b1 || s_enc_tready === 1'b1 || out_if.tvalid === 1'b1 ||
            irq === 1'b1)
          sb.fail($sformatf(
                  "reset case %0d: edge %0d: s_dec_tready %b s_enc_tready %b m_dec_tvalid %b irq %b",
                  kind,
                  k,
                  in_if.tready,
                  s_enc_tready,
                  out_if.tvalid,
                  irq
                  ));
      end
    end
  join
  if (first.t_first_in - reg_reset_base <= REG_RESET_READY_EDGE)
    sb.fail(
        $sformatf(
        "reset case %0d: first beat accepted at edge %0d", kind, first.t_first_in - reg_reset_base
        ));
  $display("[%0d] reset case %0d: transfer done at edge %0d, first beat at edge %0d, data 0x%08h",
           tb_cycle, kind, done_edge, first.t_first_in - reg_reset_base, rdata);
  wait_idle(16);
  model_push_done('{first});
endtask

task automatic test_reg_reset_first();
  int rdata;
  int time_first;

  reg_model_reset();
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;

  // Held write: it lands after the reset
  reg_reset_case(0, reg_profile_addr(0, 2, 2), 'h0001_2345, rdata);
  reg_shadow[2][2] = 'h0001_2345;
  reg_check_time_origin("reset case 0");
  reg_check_all("after reset with a held write");

  // Read in the first cycle: IRQ_ENABLE, then TIME as it was in the last wait state
  reg_reset_case(1, REG_IRQ_ENABLE, 0, rdata);
  if (rdata != 0) sb.fail($sformatf("IRQ_ENABLE read in the first cycle gave 0x%08h", rdata));
  reg_check_time_origin("reset case 1");
  reg_check_all("after reset with a first-cycle read");
  reg_reset_case(1, REG_TIME, 0, time_first);
  reg_check_time_origin("reset case 1, TIME");
  if (time_first != REG_RESET_READY_EDGE - int'(reg_time_origin - reg_reset_base))
    sb.fail($sformatf(
            "TIME read in the first cycle gave %0d, counting from edge %0d",
            time_first,
            reg_time_origin - reg_reset_base
            ));
  reg_check_all("after reset with a first-cycle TIME read");

  // Held read of a disturbed shadow returns its reset value
  reg_reset_case(2, reg_profile_addr(0, 0, 2), 0, rdata);
  if (rdata != reg_shadow[0][2])
    sb.fail($sformatf("held read of DEADLINE 0 gave 0x%08h, expected its reset value", rdata));
  reg_check_time_origin("reset case 2");
  reg_check_all("after reset with a held read");
  reg_pop_records("reg_reset_first");
endtask

// s_enc_tready over an APPLY: count the cycles it is low from the edge after the write. An APPLY
// that lowers DL_min waits for the backlog test, so its effect is dated from irq_o.
task automatic reg_dr12_apply(string name, string what, bit rebuild, bit waits = 0);
  longint write_edge;
  longint effect;
  int low_first;
  int high_again;
  int low_cycles;
  int status;
  apply_dated_write(write_edge);
  low_first  = -1;
  high_again = -1;
  low_cycles = 0;
  fork
    for (int c = 1; c <= REG_GENERATOR_BUILD_MAX + 64; c++) begin
      @(posedge clk);
      if (s_enc_tready !== 1'b1) begin
        low_cycles++;
        if (low_first < 0) low_first = c;
      end else if (low_first >= 0 && high_again < 0) begin
        high_again = c;
      end
    end
    apb.read(REG_STATUS, status);
  join
  apply_dated_end($sformatf("%s: %s", name, what), waits, write_edge, status, effect);
  reg_model_apply();
  $display("[%0d] %s: %s: s_enc_tready low from edge +%0d to +%0d, %0d cycles", tb_cycle, name,
           what, low_first, high_again, low_cycles);
  if (rebuild) begin
    // The first beat that would use the new set is sampled in the edge after the effect
    if (low_first < 0 || low_first > effect - write_edge + 1)
      sb.fail($sformatf(
              "%s: %s: s_enc_tready still high at edge +%0d after the APPLY (low from %0d)",
              name,
              what,
              effect - write_edge + 1,
              low_first
              ));
    if (high_again < 0 || high_again - low_first > REG_GENERATOR_BUILD_MAX || low_cycles > REG_GENERATOR_BUILD_MAX)
      sb.fail(
          $sformatf(
          "%s: %s: s_enc_tready low for %0d cycles, rose at +%0d", name, what, low_cycles,
          high_again));
  end else if (low_cycles != 0) begin
    sb.fail($sformatf("%s: %s: s_enc_tready dropped for %0d cycles", name, what, low_cycles));
  end
endtask

// Generator rebuilds over a series of APPLYs. With lower set, profile 1 takes DEADLINE 10,000
// and profile 0 returns to 12,000, so two of the APPLYs lower DL_min and wait.
task automatic reg_dr12_case(string name, bit lower);
  int rise;
  int short_deadline;
  brc_tb_profile_t prof;
  brc_word words[$];
  short_deadline = lower ? 10000 : 12000;

  // After reset
  @(negedge clk);
  reg_reset_enter();
  reg_reset_release();
  rise = -1;
  for (int k = 1; k <= REG_GENERATOR_BUILD_MAX + 64 && rise < 0; k++) begin
    @(posedge clk);
    if (s_enc_tready === 1'b1) rise = k;
  end
  $display("[%0d] %s: s_enc_tready first high at edge %0d after reset", tb_cycle, name, rise);
  if (rise <= REG_RESET_READY_EDGE || rise > REG_RESET_READY_EDGE + 1 + REG_GENERATOR_BUILD_MAX)
    sb.fail($sformatf("%s: s_enc_tready first high at edge %0d after reset", name, rise));
  reg_check_all({name, " after reset"});

  // n and k of profile 0
  prof = tb_profile_of(PROFILE_RESET0);
  prof.n = 200;
  prof.k = 152;
  prof.eta = 6;
  reg_write_profile(0, prof);
  reg_dr12_apply(name, "profile 0 to (200,152)", 1);

  // ENABLE of profile 1
  reg_write_profile(1, reg_make_profile(458, 410, 10, 2, 12000, 600, 7000, 'h1));
  reg_dr12_apply(name, "profile 1 enabled", 1);

  // Only eta, threshold, timing and the other flags
  prof.eta = 4;
  prof.thresh = 5;
  prof.deadline = 20000;
  prof.guard = 700;
  prof.budget = 4000;
  prof.out_parity = 1;
  reg_write_profile(0, prof);
  reg_write_profile(1, reg_make_profile(458, 410, 8, 1, short_deadline, 500, 6000, 'hD));
  reg_dr12_apply(name, "eta, thresholds, timing and flags only", 0, lower);
  reg_dr12_apply(name, "nothing changed", 0);

  // A refused profile loses its ENABLE, which rebuilds
  reg_write_profile(1, reg_make_profile(458, 400, 8, 1, short_deadline, 500, 6000, 'hD));
  reg_dr12_apply(name, "profile 1 refused", 1);
  reg_check_all({name, " after the APPLYs"});

  // Back to the reset code, then decoder words on it
  prof = tb_profile_of(PROFILE_RESET0);
  if (!lower) prof.deadline = 20000;
  reg_write_profile(0, prof);
  reg_write_profile(1, tb_profile_of(PROFILE_RESET_OFF));
  reg_dr12_apply(name, "profile 0 back to (458,410)", 1, lower);
  reg_check_all({name, " after the last APPLY"});
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;
  for (int i = 0; i < 3; i++) words.push_back(passing_word(i, 0));
  reg_run(words);
endtask

task automatic test_reg_dr12();
  reg_dr12_case("dr12", 0);
endtask

task automatic test_reg_dr12_wait();
  reg_dr12_case("dr12_wait", 1);
endtask

// Record FIFO full while failed words take every slot: firmware finds them from SLOT_STATE
task automatic test_reg_dr11();
  brc_word words[$];
  brc_word retained[$];
  brc_word w;
  int word;
  int tag;
  int found;
  int status;

  if (!COMBINE_EN) begin
    sb.fail("reg_dr11: the build has no combine slots");
    return;
  end
  reg_retain_profile(1, 1);
  reg_retain_profile(2, 0);
  apb.write(REG_IRQ_STATUS, 32'hFF);
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;

  // Fourteen records of words that are not retained, then six retained failures: two records
  // fit, the rest are dropped, and the last two find no free slot
  for (int i = 0; i < 14; i++) words.push_back(failing_word(rng.range(0, 31), 2));
  for (int s = 0; s < 6; s++) begin
    w = reg_retained_word(rng.range(0, 31), 1, (s < SLOT_COUNT) ? s : -1);
    words.push_back(w);
    if (s < SLOT_COUNT) retained.push_back(w);
  end
  $display("[%0d] dr11: %0d failed words, the last six of a retaining profile", tb_cycle,
           words.size());
  reg_run(words);
  apb.read(REG_REC_STATUS, status);
  if ((status & 'hFF) != REC_DEPTH || (status >> 16) != 4)
    sb.fail($sformatf("dr11: REC_STATUS 0x%08h, expected 16 held and 4 dropped", status));
  expect_status((1 << IRQ_REC_AVAIL) | (1 << IRQ_REC_DROP) | (1 << IRQ_UNCORRECTABLE),
                "dr11 after the drops");

  // Firmware scans every slot, matches it to a word and frees it, twice over
  for (int round = 0; round < 2; round++) begin
    for (int s = 0; s < SLOT_COUNT; s++) begin
      apb.read(slot_reg_addr(s, SLOT_REG_STATE), word);
      apb.read(slot_reg_addr(s, SLOT_REG_TAG), tag);
      found = -1;
      foreach (retained[i])
      if (retained[i].stream == ((word >> 4) & 'h1F) && retained[i].tag == tag &&
          retained[i].profile == ((word >> 2) & 3))
        found = i;
      if ((word & 3) != SLOT_STATE_BUSY || found != s)
        sb.fail($sformatf(
                "dr11 round %0d: slot %0d SLOT_STATE 0x%08h SLOT_TAG 0x%04h, expected BUSY with %s",
                round,
                s,
                word,
                tag,
                retained[s].describe()
                ));
      reg_slot_free(s);
      reg_slot_expect_free(s, "dr11 after firmware freed the slot");
    end
    $display("[%0d] dr11 round %0d: four BUSY slots found and freed", tb_cycle, round);

    // The FIFO is still full: the next retained failures take the freed slots
    if (round == 0) begin
      retained.delete();
      words.delete();
      for (int s = 0; s < SLOT_COUNT; s++) begin
        w = reg_retained_word(rng.range(0, 31), 1, s);
        words.push_back(w);
        retained.push_back(w);
      end
      reg_run(words);
    end
  end
  apb.read(REG_REC_STATUS, status);
  if ((status & 'hFF) != REC_DEPTH || (status >> 16) != 8)
    sb.fail($sformatf("dr11: REC_STATUS 0x%08h, expected 16 held and 8 dropped", status));
  reg_pop_records("dr11");
  for (int s = 0; s < SLOT_COUNT; s++) reg_slot_expect_free(s, "dr11 end");
endtask

// STATUS engine bits while soft jobs run. Two failed words back to back are bound to engines
// 0 and 1, or both to engine 0 with one engine, as the records show. An engine's bit may be set
// only while a job bound to it is in the block, and must be set once its job has been selected
// and until it is near the end of its commit.
task automatic test_reg_engine_busy();
  brc_word words[$];
  longint sampled[$];
  int values[$];
  int value;
  int seen[brc_soft_pkg::SOFT_ENGINES_MAX];
  int expected_engine;
  longint sure_from;
  longint sure_to;
  bit possible;
  bit sure;
  bit busy;
  int wrong;

  max_cycles = 200000;
  soft_profile(0, 458, 410, 10, 30000, soft_guard_min(458), soft_budget_min(458, 410, 10));
  out.set_mode(READY_ALWAYS);
  det.gap_percent = 0;
  reg_read(REG_STATUS, 0, "STATUS before the soft jobs");
  for (int i = 0; i < 2; i++) words.push_back(soft_word_at(1 + i, 0, 1000 - 40 * i));
  $display("[%0d] reg_engine_busy: two soft jobs back to back, STATUS read throughout", tb_cycle);
  fork
    send_all(words);
    begin
      while (words[0].t_first_in < 0) @(posedge clk);
      while (words[0].t_last_out < 0 || words[1].t_last_out < 0) begin
        apb.read(REG_STATUS, value);
        sampled.push_back(apb.last_access - 1);
        values.push_back(value);
      end
    end
  join
  wait_idle(16);
  reg_read(REG_STATUS, 0, "STATUS after the soft jobs");
  model_push_done(words);
  pop_all_records("reg_engine_busy");

  // Binding: engine 0 on a tie, then the idle engine
  foreach (words[i]) begin
    expected_engine = (SOFT_ENGINES > 1) ? i : 0;
    $display("reg_engine_busy: %s on engine %0d, latency %0d", words[i].describe(),
             words[i].rec_engine, words[i].latency);
    if (words[i].rec_engine != expected_engine)
      sb.fail($sformatf(
              "reg_engine_busy: %s bound to engine %0d, expected %0d",
              words[i].describe(),
              words[i].rec_engine,
              expected_engine
              ));
  end

  // Each sample against the jobs of each engine
  foreach (seen[e]) seen[e] = 0;
  wrong = 0;
  foreach (values[r]) begin
    if ((values[r] & ~status_busy_mask()) != 0)
      sb.fail($sformatf("reg_engine_busy: STATUS reads 0x%08h at %0d", values[r], sampled[r]));
    for (int e = 0; e < brc_soft_pkg::SOFT_ENGINES_MAX; e++) begin
      possible = 0;
      sure = 0;
      foreach (words[i]) begin
        if (words[i].rec_engine != e) continue;
        sure_from = words[i].t_last_in + 300;
        sure_to   = words[i].t_last_out - brc_model_out_latency(458, 410, 0) - 40;
        if (sampled[r] >= words[i].t_last_in && sampled[r] <= words[i].t_last_out) possible = 1;
        if (sampled[r] >= sure_from && sampled[r] <= sure_to) sure = 1;
      end
      busy = (values[r] >> (2 + e)) & 1;
      if (busy) seen[e]++;
      if ((busy && !possible) || (!busy && sure)) begin
        wrong++;
        if (wrong <= sb.max_report)
          sb.fail($sformatf(
                  "reg_engine_busy: engine %0d reads %s at %0d",
                  e,
                  busy ? "busy with no job of it in the block" : "idle while its job runs",
                  sampled[r]
                  ));
      end
    end
  end
  if (wrong > sb.max_report) sb.fail($sformatf("reg_engine_busy: %0d wrong samples", wrong));
  $display("reg_engine_busy: %0d samples, engine 0 busy in %0d, engine 1 busy in %0d",
           values.size(), seen[0], seen[1]);
  for (int e = 0; e < SOFT_ENGINES; e++)
    if (seen[e] == 0) sb.fail($sformatf("reg_engine_busy: engine %0d never read busy", e));
endtask

`BRC_TB_TEST("reg_map", test_reg_map())
`BRC_TB_TEST("reg_slot_cmds", test_reg_slot_cmds())
`BRC_TB_TEST("reg_irq_soft", test_reg_irq_soft())
`BRC_TB_TEST("reg_reset_first", test_reg_reset_first())
`BRC_TB_TEST("reg_dr12", test_reg_dr12())
`BRC_TB_TEST("reg_dr12_wait", test_reg_dr12_wait())
`BRC_TB_TEST("reg_dr11", test_reg_dr11())
`BRC_TB_TEST("reg_engine_busy", test_reg_engine_busy())
