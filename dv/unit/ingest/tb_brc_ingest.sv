// Ingest unit testbench

module tb_brc_ingest #(
    parameter bit COMBINE_EN = 1'b1
);
  import brc_pkg::*;
  import brc_combine_pkg::*;
  import brc_model_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int MAX_BEATS = ROWS_MAX + 4;

  // Time starts close to the wrap of its counter
  localparam time_t TIME_START = time_t'(-3000);

  // Length of a word on the wire compared with its profile
  typedef enum int {
    LEN_EXACT,
    LEN_SHORT,
    LEN_LONG
  } len_mode_e;

  // Word as the source sends it
  typedef struct {
    int unsigned    id;
    int unsigned    beats;
    brc_dec_tuser_t user;
    logic [DEC_IN_W-1:0] data[MAX_BEATS];
  } word_t;

  // Word as the checker expects it from the first-beat grant on
  typedef struct {
    int unsigned    id;
    brc_word_desc_t desc;
    int unsigned    rows;
    len_mode_e      length;
    brc_beat_t      row[ROWS_MAX];
    brc_word_err_t  err;
    brc_llr_row_t   slot_row[ROWS_MAX];
    int unsigned    take_cycle;
    int unsigned    comb_index;
  } expect_t;

  // Code shapes, covering every fill value and one-row words
  localparam int SHAPES = 9;
  localparam int SHAPE_N[SHAPES] = '{458, 200, 512, 61, 255, 457, 4, 5, 6};
  localparam int SHAPE_K[SHAPES] = '{410, 152, 464, 13, 207, 409, 2, 3, 4};

  logic                             clk;
  logic                             rst_n;

  logic                             s_tvalid;
  logic                             s_tready;
  logic           [   DEC_IN_W-1:0] s_tdata;
  logic           [DEC_TUSER_W-1:0] s_tuser;
  logic                             s_tlast;
  brc_profile_t   [   PROFILES-1:0] profiles;
  logic                             boundary;
  logic                             slot_avail;
  brc_job_tag_t                     slot_tag;
  logic                             slot_take;
  brc_word_desc_t                   slot_desc;
  logic                             word_end;
  brc_job_tag_t                     word_end_job;
  brc_geom_t                        hdd_start_geom;
  logic                             hdd_start_ready;
  logic                             beat_valid;
  brc_beat_t                        beat;
  brc_word_desc_t                   beat_desc;
  brc_word_err_t                    beat_err;
  time_t                            time_now;
  time_t                            word_end_time;
  brc_comb_word_t                   comb_word;
  logic                             comb_hit;
  logic                             comb_rd_valid;
  logic           [      ROW_W-1:0] comb_rd_row;
  brc_llr_row_t                     comb_rd_data;
  logic                             comb_done;

  // Run state
  int unsigned                      seed;
  int unsigned                      words_per_phase;
  int unsigned                      errors;
  int unsigned                      cycle;
  int unsigned                      words_made;
  int unsigned                      words_checked;
  int unsigned                      rows_checked;
  int unsigned                      stalls;
  int unsigned                      held_cycles;
  int unsigned                      takes;
  int unsigned                      profile_changes;
  int unsigned                      length_words;
  int unsigned                      disabled_words;
  int unsigned                      stamps_checked   [len_mode_e];
  int unsigned                      applies_on_first;

  // Traffic knobs
  int unsigned                      gap_pct;
  int unsigned                      grant_pct;
  int unsigned                      sop_wait;
  int unsigned                      sop_waited;
  int unsigned                      short_pct;
  int unsigned                      long_pct;
  int unsigned                      disabled_pct;
  int unsigned                      change_pct;
  bit                               sending;
  bit                               offer_now;
  int unsigned                      words_to_send;
  int                               next_profile;
  int                               next_beats;
  bit                               slots_held;

  // Source state
  word_t                            sent_q           [         $];
  word_t                            current;
  bit                               have_word;
  int unsigned                      beat_index;
  bit                               accepted;

  // Port model: open word, its snapshot and the time of its last beat
  bit                               port_in_word;
  bit                               port_ended;
  int unsigned                      port_beat;
  int unsigned                      port_rows;
  brc_profile_t                     snap_q           [         $];
  time_t                            stamp_q          [         $];

  // APPLY model: the profile changes after a cycle with boundary high
  bit                               change_pending;
  bit                               apply_pending;
  int unsigned                      apply_profile;
  brc_profile_t                     apply_value;
  bit                               apply_fired;
  bit                               apply_on_first;

  // Retained slot as the combine unit would read it
  int unsigned                      comb_pct;
  bit                               comb_open;
  int unsigned                      comb_next_row;
  int unsigned                      comb_rows;
  brc_llr_row_t                     comb_slot        [  ROWS_MAX];
  bit                               comb_read_due;
  int unsigned                      comb_held_cycles;
  int unsigned                      comb_read_row;
  int unsigned                      comb_done_at     [         $];
  int unsigned                      combined_words;
  int unsigned                      sat_high;
  int unsigned                      sat_low;

  // Checker state
  expect_t                          expect_q         [         $];
  int unsigned                      out_row;
  brc_profile_t                     taken_profile    [int unsigned];

  brc_ingest #(
      .COMBINE_EN(COMBINE_EN)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .time_i           (time_now),
      .s_tvalid_i       (s_tvalid),
      .s_tready_o       (s_tready),
      .s_tdata_i        (s_tdata),
      .s_tuser_i        (s_tuser),
      .s_tlast_i        (s_tlast),
      .profiles_i       (profiles),
      .boundary_o       (boundary),
      .slot_avail_i     (slot_avail),
      .slot_tag_i       (slot_tag),
      .slot_take_o      (slot_take),
      .slot_desc_o      (slot_desc),
      .comb_word_o      (comb_word),
      .comb_hit_i       (comb_hit),
      .comb_rd_valid_o  (comb_rd_valid),
      .comb_rd_row_o    (comb_rd_row),
      .comb_rd_data_i   (comb_rd_data),
      .comb_done_o      (comb_done),
      .word_end_o       (word_end),
      .word_end_job_o   (word_end_job),
      .word_end_time_o  (word_end_time),
      .hdd_start_geom_o (hdd_start_geom),
      .hdd_start_ready_i(hdd_start_ready),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .beat_desc_o      (beat_desc),
      .beat_err_o       (beat_err)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Free-running time, as the register block counts it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_now <= TIME_START;
    else time_now <= time_now + 1'b1;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // Make a random profile of one code shape
  function automatic brc_profile_t make_profile(int unsigned shape, bit enable);
    brc_profile_t profile;
    profile.enable       = enable;
    profile.soft_en      = 1'($urandom);
    profile.retain       = 1'($urandom);
    profile.out_parity   = 1'($urandom);
    profile.n            = N_W'(SHAPE_N[shape]);
    profile.k            = N_W'(SHAPE_K[shape]);
    profile.eta          = ETA_W'(1 + $urandom_range(1));
    profile.erase_thresh = LLR_MAG_W'($urandom_range(15));
    profile.deadline     = DEADLINE_W'($urandom);
    profile.expire_guard = GUARD_W'($urandom);
    profile.soft_budget  = BUDGET_W'($urandom);
    profile.rel          = brc_rel_table_t'({$urandom, $urandom});
    return profile;
  endfunction

  // Geometry worked out with integer arithmetic
  function automatic brc_geom_t expected_geom(brc_profile_t profile);
    brc_geom_t geom;
    int n;
    n           = int'(profile.n);
    geom.n      = profile.n;
    geom.k      = profile.k;
    geom.parity = PAR_W'(n - int'(profile.k));
    geom.rows   = ROWCNT_W'((n + LANES - 1) / LANES);
    geom.fill   = FILL_W'((LANES - n % LANES) % LANES);
    return geom;
  endfunction

  // Random LLR, biased towards small magnitudes and the extremes
  function automatic llr_t random_llr();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 40) return llr_t'($urandom_range(31));
    if (pick < 85) return llr_t'(int'($urandom_range(6)) - 3);
    if (pick < 92) return -16;
    return 15;
  endfunction

  function automatic logic [DEC_IN_W-1:0] random_beat();
    logic [DEC_IN_W-1:0] data;
    for (int field = 0; field < LANES * SYM_W; field++) begin
      data[field*LLR_W+:LLR_W] = random_llr();
    end
    return data;
  endfunction

  // Symbol metrics from the rules, one bit at a time
  function automatic void expected_metric(input sym_llr_t llr, input int thresh,
                                          input bit force_erase, output sym_t hard,
                                          output bit erased, output rel_t reliability);
    int weak_bits;
    int least;
    weak_bits = 0;
    least     = 15;
    for (int b = 0; b < SYM_W; b++) begin
      int value;
      int magnitude;
      value     = int'(llr[b]);
      hard[b]   = value < 0;
      magnitude = value < 0 ? -value : value;
      if (magnitude > 15) magnitude = 15;
      if (magnitude < thresh) weak_bits++;
      if (magnitude < least) least = magnitude;
    end
    erased      = force_erase || weak_bits >= 2;
    reliability = rel_t'(least);
  endfunction

  // Saturating LLR sum
  function automatic llr_t llr_sum(input llr_t a, input llr_t b);
    int sum;
    sum = int'(a) + int'(b);
    if (sum > 15) begin
      sat_high++;
      return 15;
    end
    if (sum < -16) begin
      sat_low++;
      return -16;
    end
    return llr_t'(sum);
  endfunction

  // Retained rows for a combined word; fill lanes hold the strong zero as a retained word would
  function automatic void make_slot(input int n, ref brc_llr_row_t slot_row[ROWS_MAX]);
    int fill;
    fill = (LANES - n % LANES) % LANES;
    for (int r = 0; r < ROWS_MAX; r++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int b = 0; b < SYM_W; b++) begin
          slot_row[r][lane][b] = (r == 0 && lane < fill) ? 5'sd15 : random_llr();
        end
      end
    end
  endfunction

  // Metrics of a combined word from the C model on the summed LLRs
  function automatic void combine_expect(ref expect_t expected);
    int n;
    int fill;
    int llr[MODEL_LLR_LEN];
    int hard[MODEL_N_MAX];
    int rel[MODEL_N_MAX];
    int weak_bit[MODEL_N_MAX];
    int erased[MODEL_N_MAX];
    n    = int'(expected.desc.geom.n);
    fill = expected.rows * LANES - n;
    foreach (llr[i]) llr[i] = 0;
    for (int r = 0; r < int'(expected.rows); r++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int b = 0; b < SYM_W; b++) begin
          expected.row[r].llr[lane][b] =
              llr_sum(expected.row[r].llr[lane][b], expected.slot_row[r][lane][b]);
        end
        if (r * LANES + lane >= fill) begin
          int position;
          position = n - 1 - (r * LANES + lane - fill);
          for (int b = 0; b < SYM_W; b++) begin
            llr[SYM_W*position+b] = int'(expected.row[r].llr[lane][b]);
          end
        end
      end
    end
    brc_model_metrics(n, int'(expected.desc.profile.erase_thresh), llr, hard, rel, weak_bit,
                      erased);
    for (int r = 0; r < int'(expected.rows); r++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (r * LANES + lane >= fill) begin
          int position;
          position = n - 1 - (r * LANES + lane - fill);
          expected.row[r].hard[lane] = sym_t'(hard[position]);
          expected.row[r].erased[lane] = (erased[position] != 0)
              || expected.row[r].force_erase[lane];
          expected.row[r].reliability[lane] = rel_t'(rel[position]);
        end
      end
    end
  endfunction

  // Build the rows a word should produce under the profile it was granted
  function automatic void build_expect(input word_t word, input brc_word_desc_t desc,
                                       output expect_t expected);
    int n;
    int fill;
    int rows;
    int wire_rows;
    int received;
    n                        = int'(desc.geom.n);
    rows                     = (n + LANES - 1) / LANES;
    fill                     = rows * LANES - n;
    wire_rows                = rows;
    received                 = word.beats < wire_rows ? int'(word.beats) * LANES : n;
    expected.id              = word.id;
    expected.desc            = desc;
    expected.rows            = rows;
    expected.err.length_err  = word.beats != wire_rows;
    expected.err.profile_err = !desc.profile.enable;
    for (int r = 0; r < rows; r++) begin
      expected.row[r].sop = r == 0;
      expected.row[r].eop = r == rows - 1;
      for (int lane = 0; lane < LANES; lane++) begin
        int index;
        int symbol;
        sym_llr_t llr;
        bit force_erase;
        sym_t hard;
        bit erased;
        rel_t reliability;
        index = r * LANES + lane;
        if (index < fill) begin
          for (int b = 0; b < SYM_W; b++) llr[b] = 5'sd15;
          force_erase = 1'b0;
        end else begin
          symbol = index - fill;
          if (symbol < received) begin
            llr = word.data[symbol/LANES][(symbol%LANES)*SYM_W*LLR_W+:SYM_W*LLR_W];
            force_erase = !desc.profile.enable;
          end else begin
            llr = '0;
            force_erase = 1'b1;
          end
        end
        expected_metric(llr, int'(desc.profile.erase_thresh), force_erase, hard, erased,
                        reliability);
        expected.row[r].llr[lane] = llr;
        expected.row[r].force_erase[lane] = force_erase;
        expected.row[r].hard[lane] = hard;
        expected.row[r].erased[lane] = erased;
        expected.row[r].reliability[lane] = reliability;
      end
    end
  endfunction

  // Make the next word for the source
  function automatic word_t make_word();
    word_t word;
    int unsigned pid;
    int wire_rows;
    int unsigned pick;
    pid = (next_profile >= 0) ? next_profile : $urandom_range(PROFILES - 1);
    wire_rows = (int'(profiles[pid].n) + LANES - 1) / LANES;
    word.id = words_made;
    word.user.stream = STREAM_W'($urandom);
    word.user.profile = PROF_W'(pid);
    word.user.tag = TAG_W'($urandom);
    pick = $urandom_range(99);
    if (next_beats > 0) begin
      word.beats = next_beats;
    end else if (pick < short_pct && wire_rows > 1) begin
      word.beats = $urandom_range(wire_rows - 1, 1);
    end else if (pick < short_pct + long_pct) begin
      word.beats = wire_rows + $urandom_range(3, 1);
    end else begin
      word.beats = wire_rows;
    end
    for (int b = 0; b < int'(word.beats); b++) begin
      word.data[b] = random_beat();
    end
    words_made++;
    return word;
  endfunction

  // Drive the source, the grants and the profile writes for one cycle
  task automatic drive_inputs();
    if (change_pending) begin
      int unsigned pid;
      pid = $urandom_range(PROFILES - 1);
      profiles[pid] = make_profile($urandom_range(SHAPES - 1), $urandom_range(99) >= disabled_pct);
      change_pending = 1'b0;
      profile_changes++;
    end
    if (apply_fired) begin
      profiles[apply_profile] = apply_value;
      apply_fired = 1'b0;
      profile_changes++;
    end

    slot_avail = !slots_held && ($urandom_range(99) < grant_pct);
    comb_hit   = COMBINE_EN && ($urandom_range(99) < comb_pct);

    // Serve the row read in the last cycle, and garbage in any other cycle, as the slot RAM does
    if (comb_read_due) begin
      comb_rd_data  = comb_slot[comb_read_row];
      comb_read_due = 1'b0;
    end else begin
      comb_rd_data = brc_llr_row_t'(random_beat());
    end
    hdd_start_ready = $urandom_range(99) < grant_pct;

    // Keep a first row waiting for the hard decoder for sop_wait cycles
    if (sop_wait > 0 && u_dut.beat_valid_q && u_dut.beat_q.sop) begin
      hdd_start_ready = sop_waited >= sop_wait;
      sop_waited = hdd_start_ready ? 0 : sop_waited + 1;
    end
    slot_tag = brc_job_tag_t'($urandom);

    if (accepted) begin
      beat_index++;
      if (beat_index == current.beats) begin
        have_word = 1'b0;
      end
    end

    // Hold a stalled beat, otherwise pick the next one or a gap
    if (s_tvalid && !accepted) begin
      return;
    end
    if (!have_word && sending && words_to_send > 0) begin
      current = make_word();
      sent_q.push_back(current);
      have_word  = 1'b1;
      beat_index = 0;
      words_to_send--;
    end
    if (have_word && (offer_now || $urandom_range(99) >= gap_pct)) begin
      s_tvalid = 1'b1;
      s_tdata  = current.data[beat_index];
      s_tuser  = current.user;
      s_tlast  = beat_index == current.beats - 1;
    end else begin
      s_tvalid = 1'b0;
      s_tdata  = random_beat();
      s_tuser  = DEC_TUSER_W'($urandom);
      s_tlast  = 1'($urandom);
    end
  endtask

  // Check a granted first beat against the source and the snapshot taken at the port
  task automatic check_take();
    word_t word;
    brc_word_desc_t desc;
    expect_t expected;
    brc_profile_t snapshot;
    if (!slot_avail) begin
      $display("ERROR cycle %0d: slot taken without a free slot", cycle);
      errors++;
    end
    if (sent_q.size() == 0 || snap_q.size() == 0) begin
      $display("ERROR cycle %0d: slot taken with no first beat accepted", cycle);
      errors++;
      return;
    end
    word                   = sent_q.pop_front();
    snapshot               = snap_q.pop_front();
    desc.job               = slot_tag;
    desc.stream            = word.user.stream;
    desc.tag               = word.user.tag;
    desc.profile_id        = word.user.profile;
    desc.profile           = snapshot;
    desc.geom              = expected_geom(snapshot);
    desc.combined          = COMBINE_EN && comb_hit;
    taken_profile[word.id] = slot_desc.profile;
    if (COMBINE_EN) begin
      brc_comb_word_t want;
      want.job        = slot_tag;
      want.retain     = snapshot.retain;
      want.profile_id = word.user.profile;
      want.key.stream = word.user.stream;
      want.key.tag    = word.user.tag;
      want.key.n      = snapshot.n;
      if (comb_word !== want) begin
        $display("ERROR cycle %0d: word %0d combine word %h, expected %h", cycle, word.id,
                 comb_word, want);
        errors++;
      end
    end
    if (slot_desc !== desc) begin
      $display("ERROR cycle %0d: word %0d descriptor %h, expected %h", cycle, word.id, slot_desc,
               desc);
      errors++;
    end
    build_expect(word, desc, expected);
    expected.take_cycle = cycle;
    if (desc.combined) begin
      if (comb_open) begin
        $display("ERROR cycle %0d: combined word taken before the last one ended", cycle);
        errors++;
      end
      make_slot(int'(desc.geom.n), expected.slot_row);
      comb_slot           = expected.slot_row;
      comb_open           = 1'b1;
      comb_next_row       = 0;
      comb_rows           = expected.rows;
      expected.comb_index = combined_words;
      combine_expect(expected);
      combined_words++;
    end
    expected.length = (word.beats == expected.rows) ? LEN_EXACT :
        (word.beats < expected.rows) ? LEN_SHORT : LEN_LONG;
    expect_q.push_back(expected);
    takes++;
    if (expected.err.length_err) length_words++;
    if (expected.err.profile_err) disabled_words++;
  endtask

  // Check one row to the hard decoder
  task automatic check_row();
    expect_t expected;
    if (expect_q.size() == 0) begin
      $display("ERROR cycle %0d: row with no word granted", cycle);
      errors++;
      return;
    end
    expected = expect_q[0];
    if (beat.sop && (!hdd_start_ready || hdd_start_geom !== expected.desc.geom)) begin
      $display("ERROR cycle %0d: word %0d first row with start grant %0b, geometry %h, expected %h",
               cycle, expected.id, hdd_start_ready, hdd_start_geom, expected.desc.geom);
      errors++;
    end
    if (beat !== expected.row[out_row]) begin
      $display("ERROR cycle %0d: word %0d row %0d is %h", cycle, expected.id, out_row, beat);
      $display("      expected %h", expected.row[out_row]);
      errors++;
    end
    if (beat_desc !== expected.desc) begin
      $display("ERROR cycle %0d: word %0d row %0d descriptor %h, expected %h", cycle, expected.id,
               out_row, beat_desc, expected.desc);
      errors++;
    end
    if (word_end != beat.eop || (word_end && word_end_job !== expected.desc.job)) begin
      $display("ERROR cycle %0d: word %0d word end %0b job %h", cycle, expected.id, word_end,
               word_end_job);
      errors++;
    end
    if (expected.desc.combined && beat.eop && (expected.comb_index >= comb_done_at.size()
        || comb_done_at[expected.comb_index] <= expected.take_cycle
        || comb_done_at[expected.comb_index] >= cycle)) begin
      $display("ERROR cycle %0d: word %0d taken at %0d, last combined row before its done", cycle,
               expected.id, expected.take_cycle);
      errors++;
    end
    rows_checked++;
    out_row++;
    if (out_row == expected.rows) begin
      if (beat_err !== expected.err) begin
        $display("ERROR cycle %0d: word %0d flags %b, expected %b", cycle, expected.id, beat_err,
                 expected.err);
        errors++;
      end

      // Compare the time of the last beat at the port
      if (stamp_q.size() == 0) begin
        $display("ERROR cycle %0d: word %0d ends before its last beat was accepted", cycle,
                 expected.id);
        errors++;
      end else begin
        time_t stamp;
        stamp = stamp_q.pop_front();
        if (word_end_time !== stamp) begin
          $display("ERROR cycle %0d: word %0d end time %0d, expected %0d", cycle, expected.id,
                   word_end_time, stamp);
          errors++;
        end
        stamps_checked[expected.length]++;
      end
      void'(expect_q.pop_front());
      out_row = 0;
      words_checked++;
      if (words_checked % 100 == 0) begin
        $display("tb_brc_ingest: %0d words, %0d rows checked at cycle %0d", words_checked,
                 rows_checked, cycle);
      end
    end
  endtask

  // Follow words at the port: snapshot on the first beat, time on the last
  task automatic track_port();
    if (boundary !== !port_in_word) begin
      $display("ERROR cycle %0d: boundary %b with a word %s at the port", cycle, boundary,
               port_in_word ? "open" : "closed");
      errors++;
    end
    if (apply_pending && boundary) begin
      apply_pending  = 1'b0;
      apply_fired    = 1'b1;
      apply_on_first = accepted && !port_in_word;
    end
    if (!accepted) return;
    if (!port_in_word) begin
      brc_dec_tuser_t user;
      user = brc_dec_tuser_t'(s_tuser);
      snap_q.push_back(profiles[user.profile]);
      port_rows  = (int'(profiles[user.profile].n) + LANES - 1) / LANES;
      port_beat  = 0;
      port_ended = 1'b0;
    end
    if (!port_ended && (s_tlast || port_beat == port_rows - 1)) begin
      stamp_q.push_back(time_now);
      port_ended = 1'b1;
    end
    port_beat++;
    port_in_word = !s_tlast;
  endtask

  // Follow the combine reads of the open combined word
  task automatic check_combine();
    if (comb_rd_valid) begin
      if (!comb_open || comb_rd_row != ROW_W'(comb_next_row) || comb_next_row >= comb_rows) begin
        $display("ERROR cycle %0d: combine read of row %0d, open %0b, expected row %0d", cycle,
                 comb_rd_row, comb_open, comb_next_row);
        errors++;
      end
      comb_read_due = 1'b1;
      comb_read_row = int'(comb_rd_row);
      comb_next_row++;
    end
  endtask

  // The last combined row leaves the staged stage, at the latest as the next word is taken
  task automatic check_combine_done();
    if (comb_done) begin
      if (!comb_open || comb_next_row != comb_rows) begin
        $display("ERROR cycle %0d: combine done with %0d of %0d rows read", cycle, comb_next_row,
                 comb_rows);
        errors++;
      end
      comb_open = 1'b0;
      comb_done_at.push_back(cycle);
    end
  endtask

  // Sample outputs just before the clock edge
  task automatic sample_outputs();
    if (u_dut.sop_held) held_cycles++;
    accepted = s_tvalid && s_tready;
    if (s_tvalid && !s_tready) stalls++;
    check_combine_done();
    if (slot_take) check_take();
    check_combine();
    track_port();
    if (beat_valid) check_row();
    else if (word_end) begin
      $display("ERROR cycle %0d: word end without a row", cycle);
      errors++;
    end
    if (boundary && $urandom_range(99) < change_pct) begin
      change_pending = 1'b1;
    end
  endtask

  // One clock cycle of driving and checking
  task automatic step();
    @(negedge clk);
    drive_inputs();
    #4;
    if (u_dut.staged_valid_q && u_dut.staged_desc_q.combined && u_dut.sop_held) begin
      comb_held_cycles++;
    end
    sample_outputs();
  endtask

  // Run until the source has sent its words and every row is out
  task automatic run_words(int unsigned count);
    int unsigned idle;
    words_to_send = count;
    sending = 1'b1;
    idle = 0;
    while (words_to_send > 0 || have_word || expect_q.size() > 0 || sent_q.size() > 0) begin
      step();
      if (beat_valid || slot_take) idle = 0;
      else idle++;
      if (idle > 5000) begin
        $display("ERROR cycle %0d: no progress, %0d words waiting", cycle, sent_q.size());
        errors++;
        break;
      end
    end
    sending = 1'b0;
  endtask

  // Hold reset for a few cycles and check every port is quiet
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      #4;
      if (s_tready !== 1'b0 || beat_valid !== 1'b0 || slot_take !== 1'b0 || word_end !== 1'b0) begin
        $display("ERROR cycle %0d: port active in reset (ready %b, valid %b, take %b)", cycle,
                 s_tready, beat_valid, slot_take);
        errors++;
      end
    end
    sent_q.delete();
    expect_q.delete();
    while (comb_done_at.size() < combined_words) comb_done_at.push_back(0);
    comb_open = 1'b0;
    comb_read_due = 1'b0;
    snap_q.delete();
    stamp_q.delete();
    port_in_word = 1'b0;
    apply_pending = 1'b0;
    have_word = 1'b0;
    accepted = 1'b0;
    out_row = 0;
    @(negedge clk);
    rst_n = 1'b1;
    offer_now = 1'b1;
    drive_inputs();
    offer_now = 1'b0;
    #4;
    sample_outputs();
  endtask

  // Run cycles until a condition holds, with a limit
  task automatic step_until(input string what, ref bit condition, input int unsigned limit);
    int unsigned count;
    count = 0;
    while (!condition && count < limit) begin
      step();
      count++;
    end
    if (!condition) begin
      $display("ERROR cycle %0d: %s did not happen in %0d cycles", cycle, what, limit);
      errors++;
    end
  endtask

  // Compare the profile a word was granted with
  task automatic expect_granted(input int unsigned id, input brc_profile_t want, input string what);
    if (!taken_profile.exists(id)) begin
      $display("ERROR: word %0d (%s) was never granted", id, what);
      errors++;
    end else if (taken_profile[id] !== want) begin
      $display("ERROR: word %0d (%s) granted with n %0d, expected n %0d", id, what,
               taken_profile[id].n, want.n);
      errors++;
    end else begin
      $display("tb_brc_ingest: word %0d (%s) keeps n %0d", id, what, want.n);
    end
  endtask

  // APPLY while a first beat waits in the skid buffer with no free slot
  task automatic test_apply_in_skid();
    brc_profile_t old_profile;
    brc_profile_t new_profile;
    int unsigned first_id;
    bit waiting;
    $display("tb_brc_ingest: APPLY while a first beat waits for a slot");
    gap_pct = 0;
    grant_pct = 100;
    change_pct = 0;
    short_pct = 0;
    long_pct = 0;

    // One-beat word: the port is between words while its beat waits
    profiles[2] = make_profile(6, 1'b1);
    old_profile = profiles[2];
    new_profile = make_profile(7, 1'b1);
    slots_held = 1'b1;
    next_profile = 2;
    first_id = words_made;
    words_to_send = 1;
    sending = 1'b1;
    waiting = 1'b0;
    for (int i = 0; i < 50 && !waiting; i++) begin
      step();
      waiting = u_dut.head_valid && u_dut.idle && boundary;
    end
    if (!waiting) begin
      $display("ERROR cycle %0d: first beat never waited in the skid buffer", cycle);
      errors++;
    end
    apply_profile = 2;
    apply_value   = new_profile;
    apply_pending = 1'b1;
    repeat (2) step();
    if (apply_pending || profiles[2] !== new_profile) begin
      $display("ERROR cycle %0d: APPLY did not take effect at the port boundary", cycle);
      errors++;
    end
    repeat (10) step();
    slots_held = 1'b0;
    run_words(1);
    expect_granted(first_id, old_profile, "one beat, waited in skid");
    expect_granted(first_id + 1, new_profile, "next word");

    // Long word: APPLY waits for its last beat at the port
    profiles[0] = make_profile(0, 1'b1);
    old_profile = profiles[0];
    new_profile = make_profile(1, 1'b1);
    slots_held = 1'b1;
    next_profile = 0;
    first_id = words_made;
    words_to_send = 1;
    sending = 1'b1;
    repeat (10) step();
    if (!(u_dut.head_valid && u_dut.idle) || boundary) begin
      $display("ERROR cycle %0d: long word not waiting with its first beat, boundary %b", cycle,
               boundary);
      errors++;
    end
    apply_profile = 0;
    apply_value   = new_profile;
    apply_pending = 1'b1;
    repeat (20) step();
    if (!apply_pending) begin
      $display("ERROR cycle %0d: APPLY took effect inside an open word", cycle);
      errors++;
    end
    slots_held = 1'b0;
    step_until("APPLY after the long word", apply_fired, 1000);
    run_words(1);
    expect_granted(first_id, old_profile, "long word, waited in skid");
    expect_granted(first_id + 1, new_profile, "word after the long word");
    next_profile = -1;
  endtask

  // APPLY in the cycle that accepts a first beat: that word keeps the old profile
  task automatic test_apply_on_first();
    brc_profile_t old_profile;
    brc_profile_t new_profile;
    int unsigned  first_id;
    $display("tb_brc_ingest: APPLY in the cycle of a first beat");
    gap_pct = 0;
    grant_pct = 100;
    change_pct = 0;
    profiles[1] = make_profile(3, 1'b1);
    old_profile = profiles[1];
    new_profile = make_profile(4, 1'b1);
    next_profile = 1;
    first_id = words_made;

    // Pend APPLY inside a word that is followed back to back by the next one
    words_to_send = 3;
    sending = 1'b1;
    while (!port_in_word) step();
    apply_profile  = 1;
    apply_value    = new_profile;
    apply_pending  = 1'b1;
    apply_on_first = 1'b0;
    step_until("APPLY at the next first beat", apply_fired, 1000);
    if (!apply_on_first) begin
      $display("ERROR cycle %0d: APPLY did not meet the first beat of the next word", cycle);
      errors++;
    end else begin
      applies_on_first++;
    end
    run_words(words_to_send);
    expect_granted(first_id, old_profile, "word open at the APPLY");
    expect_granted(first_id + 1, old_profile, "first beat in the APPLY cycle");
    expect_granted(first_id + 2, new_profile, "word after the APPLY");
    next_profile = -1;
  endtask

  // Combined words back to back, each first row held for the hard decoder while the second
  // combined row is staged
  task automatic test_comb_held_row();
    int unsigned held_before;
    int unsigned combined_before;
    $display("tb_brc_ingest: combined rows held behind a waiting first row");
    gap_pct = 0;
    grant_pct = 100;
    short_pct = 0;
    long_pct = 0;
    change_pct = 0;
    comb_pct = 100;
    for (int pid = 0; pid < PROFILES; pid++) profiles[pid] = make_profile(0, 1'b1);
    held_before = comb_held_cycles;
    combined_before = combined_words;
    for (int wait_cycles = 1; wait_cycles <= 6; wait_cycles++) begin
      sop_wait   = wait_cycles;
      sop_waited = 0;
      run_words(4);
    end
    sop_wait = 0;
    comb_pct = 30;
    $display("tb_brc_ingest: %0d combined words, %0d held cycles of a combined row",
             combined_words - combined_before, comb_held_cycles - held_before);
    if (COMBINE_EN && comb_held_cycles == held_before) begin
      $display("ERROR no combined row was held behind a waiting first row");
      errors++;
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words_per_phase)) words_per_phase = 300;
    void'($urandom(seed));
    $display("tb_brc_ingest: seed %0d, %0d words a phase", seed, words_per_phase);

    errors = 0;
    cycle = 0;
    words_made = 0;
    words_checked = 0;
    rows_checked = 0;
    takes = 0;
    profile_changes = 0;
    length_words = 0;
    disabled_words = 0;
    change_pending = 1'b0;
    apply_pending = 1'b0;
    apply_fired = 1'b0;
    apply_on_first = 1'b0;
    port_in_word = 1'b0;
    port_ended = 1'b0;
    port_beat = 0;
    port_rows = 0;
    next_profile = -1;
    next_beats = 0;
    slots_held = 1'b0;
    stamps_checked[LEN_EXACT] = 0;
    stamps_checked[LEN_SHORT] = 0;
    stamps_checked[LEN_LONG] = 0;
    applies_on_first = 0;
    have_word = 1'b0;
    accepted = 1'b0;
    sending = 1'b0;
    offer_now = 1'b0;
    words_to_send = 0;
    out_row = 0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tuser = '0;
    s_tlast = 1'b0;
    slot_avail = 1'b0;
    hdd_start_ready = 1'b0;
    slot_tag = '0;
    comb_hit = 1'b0;
    comb_rd_data = '0;
    comb_pct = 30;
    comb_open = 1'b0;
    comb_read_due = 1'b0;
    comb_held_cycles = 0;
    sop_wait = 0;
    sop_waited = 0;
    combined_words = 0;
    sat_high = 0;
    sat_low = 0;
    profiles[0] = make_profile(0, 1'b1);
    profiles[1] = make_profile(1, 1'b1);
    profiles[2] = make_profile(3, 1'b1);
    profiles[3] = make_profile(2, 1'b0);

    // Reset from random state before the first edge
    rst_n = 1'b0;
    apply_reset(3);

    // Random traffic with gaps, grant stalls, bad lengths and profile writes
    $display("tb_brc_ingest: random traffic");
    gap_pct = 20;
    grant_pct = 70;
    short_pct = 15;
    long_pct = 15;
    disabled_pct = 20;
    change_pct = 5;
    run_words(words_per_phase);

    // Back-to-back (458, 410) words with the grants held: no input stall
    $display("tb_brc_ingest: back-to-back traffic");
    for (int pid = 0; pid < PROFILES; pid++) profiles[pid] = make_profile(0, 1'b1);
    gap_pct = 0;
    grant_pct = 100;
    short_pct = 0;
    long_pct = 0;
    change_pct = 0;
    stalls = 0;
    run_words(words_per_phase / 4);
    $display("tb_brc_ingest: %0d stalled input cycles in back-to-back traffic", stalls);
    if (stalls > 0) begin
      $display("ERROR input stalled in back-to-back traffic");
      errors++;
    end

    // Every fill value back to back, one profile each
    $display("tb_brc_ingest: back-to-back mixed fill");
    profiles[0] = make_profile(0, 1'b1);
    profiles[1] = make_profile(1, 1'b1);
    profiles[2] = make_profile(3, 1'b1);
    profiles[3] = make_profile(4, 1'b1);
    stalls = 0;
    run_words(words_per_phase / 4);
    $display("tb_brc_ingest: %0d stalled input cycles in mixed traffic", stalls);
    if (stalls > 0) begin
      $display("ERROR input stalled in back-to-back mixed traffic");
      errors++;
    end

    test_comb_held_row();

    // APPLY against waiting and newly accepted first beats
    test_apply_in_skid();
    test_apply_on_first();

    // Reset in mid-word, then offer a beat in the first cycle after it
    $display("tb_brc_ingest: reset under traffic");
    gap_pct = 10;
    grant_pct = 80;
    short_pct = 15;
    long_pct = 15;
    change_pct = 5;
    words_to_send = 1000;
    sending = 1'b1;
    repeat (150 + $urandom_range(100)) step();
    apply_reset(2 + $urandom_range(3));
    if (!s_tvalid || s_tready) begin
      $display("ERROR cycle %0d: first cycle after reset should offer a beat and see ready low",
               cycle);
      errors++;
    end
    run_words(words_per_phase / 2);

    $display("tb_brc_ingest: %0d words made, %0d taken, %0d checked, %0d rows", words_made, takes,
             words_checked, rows_checked);
    $display("tb_brc_ingest: %0d length errors, %0d disabled, %0d profile writes", length_words,
             disabled_words, profile_changes);
    $display("tb_brc_ingest: end times checked for %0d full, %0d short and %0d long words",
             stamps_checked[LEN_EXACT], stamps_checked[LEN_SHORT], stamps_checked[LEN_LONG]);
    $display("tb_brc_ingest: %0d combined words, %0d sums saturated high and %0d low",
             combined_words, sat_high, sat_low);
    $display("tb_brc_ingest: %0d cycles with a combined row held", comb_held_cycles);
    if (COMBINE_EN && (combined_words == 0 || sat_high == 0 || sat_low == 0
        || comb_held_cycles == 0)) begin
      $display("ERROR combined words or saturation at both ends not seen");
      errors++;
    end
    if (stamps_checked[LEN_EXACT] == 0 || stamps_checked[LEN_SHORT] == 0
        || stamps_checked[LEN_LONG] == 0) begin
      $display("ERROR end times not checked for every word length");
      errors++;
    end
    if (errors == 0 && words_checked > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_ingest
