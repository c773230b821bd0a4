// Scheduler unit testbench

module tb_brc_sched;
  import brc_pkg::*;
  import brc_soft_pkg::*;

  localparam int SLOTS = 64;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int WATCHDOG_CYCLES = 1500000;
  localparam int LATENCY_LIMIT = (1 << LATENCY_W) - 1;

  // Idle time after which every stream's urgency key has been raised as stale, with a margin for
  // the sweep and the last deadlines
  localparam int STALE_IDLE = (1 << (TIME_W - 3)) + 65536;

  // Largest gap between a word's last input beat and its last row, as after an early tlast
  localparam int LAG_MAX = 130;

  // A word's key joins the output order on the fifth edge after its end, and a stream's
  // urgency is recomputed five edges after one of its words leaves
  localparam int KEY_DELAY = 5;
  localparam int LEAVE_DELAY = 5;

  // Edges from a verdict to its admission decision, one for the scheduler's verdict register
  // and the rest in the admission pipeline. A word that is not a soft candidate rides the same
  // pipeline and becomes final on that edge too.
  localparam int FINAL_DELAY = 1 + ADMIT_STAGES;

  // The hard decoder spaces its verdicts by at least four cycles
  localparam int VERDICT_GAP = 4;

  // Profiles used by the tests
  localparam int PROF_LONG = 0;
  localparam int PROF_MID = 1;
  localparam int PROF_SHORT_PAR = 2;
  localparam int PROF_URGENT = 3;
  localparam int PROF_COUNT = 4;

  typedef struct {
    int          stream;
    int          tag;
    int          slot;
    int          gen;
    int          beats;
    longint      deadline_cfg;
    bit          combined;
    bit          out_parity;
    brc_geom_t   geom;
    longint      take_edge;
    longint      end_edge;
    time_t       end_stamp;
    time_t       done_time;
    longint      verdict_edge;
    longint      final_edge;
    bit          settled;
    longint      release_edge;
    longint      done_edge;
    bit          ended;
    bit          judged;
    bit          released;
    bit          done;
    bit          ok;
    brc_reason_e reason;
    int          err_count;
    int          erasures;
    int          margin;
  } word_t;

  typedef struct {
    brc_job_tag_t job;
    longint       due;
    bit           ok;
    brc_reason_e  reason;
    int           err_count;
    int           erasures;
    int           margin;
  } verdict_req_t;

  typedef struct {
    longint apply;
    int     stream;
    longint key;
    bit     fresh;
    bit     replace;
  } key_update_t;

  logic                       clk;
  logic                       rst_n;

  logic                       slot_avail;
  brc_job_tag_t               slot_tag;
  logic                       slot_take;
  brc_word_desc_t             slot_desc;
  logic                       word_end;
  brc_job_tag_t               word_end_job;
  time_t                      word_end_time;
  time_t                      time_now;
  logic                       verdict_valid;
  brc_verdict_t               verdict;
  logic                       rel_valid;
  logic                       rel_ready;
  brc_release_t               rel;
  logic                       out_done;
  logic           [JOB_W-1:0] out_done_slot;
  logic                       record_valid;
  brc_record_t                record;
  brc_final_evt_t             final_evt;
  logic                       admit_valid;
  brc_admit_t                 admit;

  // Driven values
  logic                       take_req;
  brc_word_desc_t             take_desc;

  assign slot_take = take_req && slot_avail;

  always_comb begin
    slot_desc     = take_desc;
    slot_desc.job = slot_tag;
  end

  brc_sched #(
      .OBUF_SLOTS(SLOTS),
      .SOFT_EN   (1'b1)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .time_i                (time_now),
      .slot_avail_o          (slot_avail),
      .slot_tag_o            (slot_tag),
      .slot_take_i           (slot_take),
      .slot_desc_i           (slot_desc),
      .word_end_i            (word_end),
      .word_end_job_i        (word_end_job),
      .word_end_time_i       (word_end_time),
      .verdict_valid_i       (verdict_valid),
      .verdict_i             (verdict),
      .rel_valid_o           (rel_valid),
      .rel_ready_i           (rel_ready),
      .rel_o                 (rel),
      .out_done_i            (out_done),
      .out_done_slot_i       (out_done_slot),
      .retain_valid_i        (1'b0),
      .retain_job_i          ('0),
      .retain_slot_i         ('0),
      .soft_final_valid_o    (),
      .soft_final_job_o      (),
      .soft_final_corrected_o(),
      .record_valid_o        (record_valid),
      .record_o              (record),
      .final_evt_o           (final_evt),

      // Soft units stay idle: every profile here has soft decoding off
      .admit_valid_o       (admit_valid),
      .admit_o             (admit),
      .rec_done_valid_i    (1'b0),
      .rec_done_job_i      ('0),
      .reenc_start_valid_o (),
      .reenc_start_o       (),
      .reenc_start_ready_i ('0),
      .reenc_done_valid_i  ('0),
      .reenc_done_job_i    ('0),
      .interp_load_free_i  ('0),
      .interp_start_valid_o(),
      .interp_start_o      (),
      .interp_start_ready_i('0),
      .interp_done_valid_i ('0),
      .interp_done_job_i   ('0),
      .dec_valid_i         ('0),
      .dec_i               ('0),
      .dec_ready_o         (),
      .corr_start_valid_o  (),
      .corr_start_o        (),
      .corr_start_ready_i  ('0),
      .corr_result_valid_i ('0),
      .corr_result_i       ('0),
      .commit_go_o         (),
      .commit_job_o        (),
      .commit_done_valid_i ('0),
      .commit_done_i       ('0),
      .abort_valid_o       (),
      .abort_job_o         (),
      .engine_busy_o       (),

      // One DEADLINE for every word, so the backlog test stays off
      .dl_min_i       ('1),
      .backlog_limit_i('1),
      .backlog_wait_i (1'b0),
      .backlog_fits_o ()
  );

  // -------------------------------------------------------------------------
  // Settings and shared state

  int unsigned  seed;
  int unsigned  word_count;
  string        test_name;
  brc_profile_t profiles          [PROF_COUNT];

  word_t        words             [         $];
  int           slot_word         [     SLOTS];
  int           expected_gen      [     SLOTS];
  int           stream_words      [   STREAMS] [$];
  longint       eff               [   STREAMS];
  key_update_t  key_updates       [         $];
  int           key_pending       [         $];
  int           leave_streams     [         $];
  int           release_order     [         $];
  verdict_req_t verdict_queue     [         $];
  int           admit_expected    [         $];

  longint       edge_count;
  int unsigned  errors;
  int unsigned  releases;
  int unsigned  margin_releases;
  int unsigned  records;
  int unsigned  finals;
  int unsigned  decisions;
  int unsigned  contested;
  int unsigned  same_cycle_take;
  int unsigned  store_full_cycles;

  // Random knobs
  int unsigned  ready_percent;
  int unsigned  verdict_delay_max;
  int unsigned  fail_percent;
  bit           manual_ready;
  int unsigned  output_fixed;

  function automatic brc_profile_t make_profile(int n, int k, int deadline, bit out_parity);
    brc_profile_t profile;
    profile            = PROFILE_RESET0;
    profile.n          = N_W'(n);
    profile.k          = N_W'(k);
    profile.deadline   = DEADLINE_W'(deadline);
    profile.out_parity = out_parity;
    profile.soft_en    = 1'b0;
    return profile;
  endfunction

  function automatic int expected_beats(brc_profile_t profile);
    return profile.out_parity ? (int'(profile.n) + 3) / 4 : (int'(profile.k) + 3) / 4;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("ERROR edge %0d: %s", edge_count, message);
    if (errors > 20) begin
      $display("FAIL too many errors");
      $finish;
    end
  endtask

  // -------------------------------------------------------------------------
  // Clock, reset and watchdog

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Free-running time, as the register block counts it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) time_now <= '0;
    else time_now <= time_now + 1'b1;
  end

  always @(posedge clk) begin
    if (edge_count > WATCHDOG_CYCLES + ((test_name == "stale") ? STALE_IDLE : 0)) begin
      $display("FAIL watchdog after %0d cycles", edge_count);
      $finish;
    end
  end

  // -------------------------------------------------------------------------
  // Scoreboard
  //
  // Every check samples at the rising edge. An input seen at edge t has changed the
  // design's registers from edge t on, and a registered output seen at edge t was
  // loaded at edge t-1.

  int           expect_decision;
  int           expect_stream;
  int           expect_word;
  int           done_word_1;
  int           done_word_2;
  logic         hold_seen;
  brc_release_t hold_value;
  int           given_way = 0;

  // Apply key updates that the design has folded into its order
  task automatic apply_keys();
    while (key_updates.size() > 0 && key_updates[0].apply <= edge_count) begin
      key_update_t update;
      update = key_updates.pop_front();
      if (update.replace || update.fresh || update.key < eff[update.stream]) begin
        eff[update.stream] = update.key;
      end
    end
  endtask

  // Check the offer loaded at the last edge
  task automatic check_decision();
    if (expect_decision == 0) begin
      return;
    end
    if (expect_decision == 1) begin
      if (rel_valid) begin
        fail($sformatf("offer of stream %0d with no eligible head", rel.side.stream));
      end
    end else if (!rel_valid) begin
      fail($sformatf("no offer, stream %0d was eligible", expect_stream));
    end else if ((int'(rel.side.stream) != expect_stream)
                 || (int'(rel.slot) != words[expect_word].slot)) begin
      fail($sformatf(
           "offered stream %0d slot %0d, expected stream %0d slot %0d",
           rel.side.stream,
           rel.slot,
           expect_stream,
           words[expect_word].slot
           ));
    end
    expect_decision = 0;
  endtask

  // Predict the next offer by the earliest effective deadline. The offer is loaded again in
  // every cycle that does not transfer it.
  task automatic predict_decision();
    int best;
    int candidates;
    if (rel_valid && rel_ready) begin
      return;
    end
    apply_keys();
    best       = -1;
    candidates = 0;
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_words[s].size() != 0) begin
        int head;
        head = stream_words[s][0];
        if (words[head].settled && (words[head].final_edge < edge_count)
            && (words[head].end_edge + KEY_DELAY <= edge_count)) begin
          candidates++;
          if ((best < 0) || (eff[s] < eff[best])) begin
            best = s;
          end
        end
      end
    end
    if (best < 0) begin
      expect_decision = 1;
    end else begin
      expect_decision = 2;
      expect_stream   = best;
      expect_word     = stream_words[best][0];
      decisions++;
      if (candidates > 1) begin
        contested++;
      end
    end
  endtask

  task automatic observe_release();
    int            word;
    brc_out_side_t side;
    if (hold_seen && !rel_valid) begin
      fail("offer withdrawn under backpressure");
    end
    if (hold_seen && rel_valid && (rel != hold_value) && (rel.side.stream == hold_value.side.stream))
    begin
      fail("offer changed to another word of its stream under backpressure");
    end
    if (hold_seen && rel_valid && (rel.side.stream != hold_value.side.stream)) begin
      given_way++;
    end
    hold_seen  = rel_valid && !rel_ready;
    hold_value = rel;
    if (!(rel_valid && rel_ready)) begin
      return;
    end
    releases++;
    word = slot_word[rel.slot[SLOT_W-1:0]];
    if (word < 0) begin
      fail($sformatf("release of free slot %0d", rel.slot));
      return;
    end
    if (words[word].released) begin
      fail($sformatf("word %0d released twice", word));
    end
    if (!words[word].settled) begin
      fail($sformatf("word %0d released before it was final", word));
    end
    if ((stream_words[words[word].stream].size() == 0)
        || (stream_words[words[word].stream][0] != word)) begin
      fail($sformatf("word %0d of stream %0d released out of order", word, words[word].stream));
    end else begin
      void'(stream_words[words[word].stream].pop_front());
    end
    side.path   = '{combined: words[word].combined, soft_dec: 1'b0};
    side.tag    = TAG_W'(words[word].tag);
    side.stream = STREAM_W'(words[word].stream);
    if (words[word].ok) begin
      side.outcome = (words[word].err_count == 0) ? OUTCOME_CLEAN : OUTCOME_CORRECTED;
      side.reason  = REASON_NONE;
    end else begin
      side.outcome = OUTCOME_UNCORRECTABLE;
      side.reason  = (words[word].reason == REASON_NONE) ? REASON_NOT_ADMITTED : words[word].reason;
    end
    side.err_count = ERRCNT_W'(words[word].err_count);
    side.margin    = words[word].ok ? MARGIN_W'(words[word].margin) : '0;
    if (side.margin != '0) begin
      margin_releases++;
    end
    if (rel.side != side) begin
      fail($sformatf("word %0d sideband %p, expected %p", word, rel.side, side));
    end
    if ((rel.geom != words[word].geom) || (rel.out_parity != words[word].out_parity)) begin
      fail($sformatf("word %0d geometry or parity mode wrong", word));
    end
    words[word].released     = 1'b1;
    words[word].release_edge = edge_count;
    release_order.push_back(word);
    leave_streams.push_back(words[word].stream);
  endtask

  // Keep key updates in the order they reach the design's order
  task automatic push_update(key_update_t update);
    int index;
    index = key_updates.size();
    while ((index > 0) && (key_updates[index-1].apply > update.apply)) begin
      index--;
    end
    key_updates.insert(index, update);
  endtask

  // Urgency of a stream from its words that have ended by now
  function automatic longint stream_urgency(int stream, longint upto);
    longint backlog;
    longint best;
    bit     found;
    backlog = 0;
    best    = 0;
    found   = 1'b0;
    foreach (stream_words[stream][i]) begin
      int word;
      word = stream_words[stream][i];
      backlog += words[word].beats;
      if (words[word].ended && (words[word].end_edge <= upto)) begin
        longint value;
        value = longint'(words[word].end_stamp) + words[word].deadline_cfg - backlog;
        if (!found || (value < best)) begin
          best = value;
        end
        found = 1'b1;
      end
    end
    return best;
  endfunction

  // Recompute the urgency of a stream whose word left at this edge
  task automatic observe_leaves();
    while (leave_streams.size() > 0) begin
      int          stream;
      int          head;
      bit          held;
      key_update_t update;
      stream = leave_streams.pop_front();
      if (stream_words[stream].size() == 0) begin
        continue;
      end
      head = stream_words[stream][0];
      if (!words[head].ended || (words[head].end_edge > edge_count - 3)) begin
        continue;
      end
      held = 1'b0;
      foreach (words[i]) begin
        if (words[i].ended && (words[i].end_edge == edge_count) && (words[i].stream != stream)) begin
          held = 1'b1;
        end
      end
      update.apply   = edge_count + LEAVE_DELAY + (held ? 1 : 0);
      update.stream  = stream;
      update.key     = stream_urgency(stream, edge_count);
      update.fresh   = 1'b0;
      update.replace = 1'b1;
      push_update(update);
    end
  endtask

  // Form the key of a word two edges after its end
  task automatic observe_keys();
    while (key_pending.size() > 0 && words[key_pending[0]].end_edge + 2 <= edge_count) begin
      int          word;
      int          stream;
      longint      backlog;
      key_update_t update;
      word    = key_pending.pop_front();
      stream  = words[word].stream;
      backlog = 0;
      foreach (stream_words[stream][i]) begin
        int ahead;
        ahead = stream_words[stream][i];
        backlog += words[ahead].beats;
        if (ahead == word) begin
          break;
        end
      end
      update.apply  = words[word].end_edge + KEY_DELAY;
      update.stream = stream;
      update.key    = longint'(words[word].end_stamp) + words[word].deadline_cfg - backlog;
      update.fresh  = (stream_words[stream][0] == word);
      update.replace = 1'b0;
      push_update(update);
    end
  endtask

  task automatic observe_take();
    int    word;
    int    slot;
    word_t entry;
    if (!slot_take) begin
      return;
    end
    slot = int'(slot_tag.id);
    if (!slot_avail) begin
      fail("allocation without a free slot");
    end
    if (slot_word[slot] >= 0) begin
      fail($sformatf("slot %0d allocated while in use", slot));
    end
    if (int'(slot_tag.gen) != expected_gen[slot]) begin
      fail($sformatf("slot %0d generation %0d, expected %0d", slot, slot_tag.gen, expected_gen[slot]
           ));
    end
    if (rel_valid && rel_ready && (rel.side.stream == slot_desc.stream)) begin
      same_cycle_take++;
    end
    entry.stream       = int'(slot_desc.stream);
    entry.tag          = int'(slot_desc.tag);
    entry.slot         = slot;
    entry.gen          = int'(slot_tag.gen);
    entry.beats        = expected_beats(slot_desc.profile);
    entry.deadline_cfg = longint'(slot_desc.profile.deadline);
    entry.combined     = slot_desc.combined;
    entry.out_parity   = slot_desc.profile.out_parity;
    entry.geom         = slot_desc.geom;
    entry.take_edge    = edge_count;
    entry.end_edge     = 0;
    entry.verdict_edge = 0;
    entry.release_edge = 0;
    entry.done_edge    = 0;
    entry.ended        = 1'b0;
    entry.judged       = 1'b0;
    entry.settled      = 1'b0;
    entry.final_edge   = 0;
    entry.released     = 1'b0;
    entry.done         = 1'b0;
    entry.ok           = 1'b0;
    entry.reason       = REASON_NONE;
    entry.err_count    = 0;
    entry.erasures     = 0;
    words.push_back(entry);
    word            = words.size() - 1;
    slot_word[slot] = word;
    stream_words[entry.stream].push_back(word);
  endtask

  task automatic observe_end();
    int word;
    if (!word_end) begin
      return;
    end
    word = slot_word[word_end_job.id[SLOT_W-1:0]];
    if ((word < 0) || (words[word].gen != int'(word_end_job.gen)) || words[word].ended) begin
      fail("word end for a slot not in input");
      return;
    end
    words[word].ended     = 1'b1;
    words[word].end_edge  = edge_count;
    words[word].end_stamp = word_end_time;
    key_pending.push_back(word);
  endtask

  task automatic observe_verdict();
    int word;
    if (!verdict_valid) begin
      return;
    end
    word = slot_word[verdict.job.id[SLOT_W-1:0]];
    if ((word < 0) || (words[word].gen != int'(verdict.job.gen)) || words[word].judged) begin
      fail("verdict for a slot not waiting for one");
      return;
    end
    words[word].judged       = 1'b1;
    words[word].verdict_edge = edge_count;
    words[word].settled      = verdict.ok || (verdict.reason != REASON_NONE);

    // A word that needs no admission decision becomes final as late as a refused candidate
    words[word].final_edge   = edge_count + FINAL_DELAY;
    if (!words[word].settled) begin
      admit_expected.push_back(word);
    end
    words[word].ok        = verdict.ok;
    words[word].reason    = verdict.reason;
    words[word].err_count = int'(verdict.err_count);
    words[word].erasures  = int'(verdict.erasures);
    words[word].margin    = int'(verdict.margin);
  endtask

  // Every candidate gets one refusal, in verdict order, while soft decoding is off
  task automatic observe_admit();
    int word;
    if (!admit_valid) begin
      return;
    end
    if (admit_expected.size() == 0) begin
      fail("admission decision without a candidate");
      return;
    end
    word = admit_expected.pop_front();
    if ((admit.info.job.id != JOB_W'(words[word].slot)) || (admit.info.job.gen != GEN_W'(words[word].gen))
        || admit.admitted) begin
      fail($sformatf("decision %p for word %0d", admit, word));
    end
    if (edge_count - words[word].verdict_edge != FINAL_DELAY) begin
      fail($sformatf(
           "decision for word %0d %0d edges after its verdict",
           word,
           edge_count - words[word].verdict_edge
           ));
    end
    words[word].settled    = 1'b1;
    words[word].final_edge = edge_count;
  endtask

  // Records and final events follow the last beat by two edges
  task automatic check_completion();
    int          word;
    brc_record_t expected;
    word        = done_word_2;
    done_word_2 = done_word_1;
    done_word_1 = -1;
    if (word < 0) begin
      if (record_valid || final_evt.valid) begin
        fail("record or final event without a finished word");
      end
      return;
    end
    expected = '0;
    expected.stream = STREAM_W'(words[word].stream);
    expected.tag = TAG_W'(words[word].tag);
    expected.path = '{combined: words[word].combined, soft_dec: 1'b0};
    expected.err_count = ERRCNT_W'(words[word].err_count);
    expected.erasures = ERASCNT_W'(words[word].erasures);
    expected.margin = words[word].ok ? MARGIN_W'(words[word].margin) : '0;
    begin
      time_t age;
      age = words[word].done_time - words[word].end_stamp;
      expected.latency = LATENCY_W'((age > time_t'(LATENCY_LIMIT)) ? LATENCY_LIMIT : age);
    end
    if (words[word].ok) begin
      expected.outcome = (words[word].err_count == 0) ? OUTCOME_CLEAN : OUTCOME_CORRECTED;
      expected.reason  = REASON_NONE;
    end else begin
      expected.outcome = OUTCOME_UNCORRECTABLE;
      expected.reason  = (words[word].reason == REASON_NONE) ? REASON_NOT_ADMITTED
                                                             : words[word].reason;
    end
    if (!final_evt.valid || (final_evt.outcome != expected.outcome)
        || (final_evt.reason != expected.reason) || (final_evt.path != expected.path)) begin
      fail($sformatf("final event of word %0d wrong: %p", word, final_evt));
    end
    finals++;
    if (record_valid != !words[word].ok) begin
      fail($sformatf("record valid %0d for word %0d with ok %0d", record_valid, word, words[word].ok
           ));
    end
    if (record_valid) begin
      records++;
      if (record != expected) begin
        fail($sformatf("record of word %0d is %p, expected %p", word, record, expected));
      end
    end
  endtask

  task automatic observe_done();
    int word;
    int slot;
    if (!out_done) begin
      return;
    end
    slot = int'(out_done_slot);
    word = slot_word[slot];
    if ((word < 0) || !words[word].released || words[word].done) begin
      fail($sformatf("last beat of slot %0d, which is not in output", slot));
      return;
    end
    words[word].done      = 1'b1;
    words[word].done_edge = edge_count;
    words[word].done_time = time_now;
    slot_word[slot]       = -1;
    expected_gen[slot]    = (expected_gen[slot] + 1) % (1 << GEN_W);
    done_word_1           = word;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      edge_count++;
      store_full_cycles += slot_avail ? 0 : 1;
      check_decision();
      predict_decision();
      check_completion();
      observe_release();
      observe_take();
      observe_keys();
      observe_end();
      observe_leaves();
      observe_verdict();
      observe_admit();
      observe_done();
    end
  end

  // -------------------------------------------------------------------------
  // Input model: words back to back on random streams

  task automatic ingest_word(int stream, int profile_index, int length, bit combined,
                             output brc_job_tag_t job, input int deadline = 0, input int lag = 0);
    brc_profile_t profile;
    profile = profiles[profile_index];
    if (deadline != 0) begin
      profile.deadline = DEADLINE_W'(deadline);
    end
    take_desc            <= '0;
    take_desc.stream     <= STREAM_W'(stream);
    take_desc.tag        <= TAG_W'($urandom);
    take_desc.profile_id <= PROF_W'(profile_index);
    take_desc.profile    <= profile;
    take_desc.geom       <= geom_of(profile);
    take_desc.combined   <= combined;
    take_req             <= 1'b1;
    do begin
      @(posedge clk);
    end while (!slot_take);
    job = slot_tag;
    take_req <= 1'b0;
    repeat (length - 1) @(posedge clk);
    end_word(job, lag);
  endtask

  // End a word whose last input beat came lag cycles before this one
  task automatic end_word(brc_job_tag_t job, int lag);
    end_word_hold(job, lag);
    word_end <= 1'b0;
  endtask

  // Drive one word end for one cycle and leave it high for the next one
  task automatic end_word_hold(brc_job_tag_t job, int lag);
    word_end      <= 1'b1;
    word_end_job  <= job;
    word_end_time <= time_now + 1'b1 - time_t'((lag > int'(time_now)) ? 0 : lag);
    @(posedge clk);
  endtask

  // End words every other cycle, the closest the output order takes them, and judge them
  task automatic end_words(brc_job_tag_t jobs[$]);
    foreach (jobs[i]) begin
      end_word(jobs[i], $urandom_range(LAG_MAX));
      queue_verdict(jobs[i], KEY_DELAY + 1);
      @(posedge clk);
    end
  endtask

  // Queue a verdict in input order
  task automatic queue_verdict(brc_job_tag_t job, int delay);
    verdict_req_t request;
    longint       last_due;
    last_due          = (verdict_queue.size() > 0) ? verdict_queue[$].due : 0;
    request.job       = job;
    request.due       = edge_count + longint'(delay);
    request.due       = (request.due <= last_due) ? last_due + 1 : request.due;
    request.ok        = ($urandom_range(99) >= fail_percent);
    request.reason    = REASON_NONE;
    request.err_count = request.ok ? $urandom_range(24) : $urandom_range((1 << ERRCNT_W) - 1);
    request.erasures  = $urandom_range(60);
    if (!request.ok) begin
      case ($urandom_range(
          5
      ))
        0: request.reason = REASON_LENGTH;
        1: request.reason = REASON_PROFILE;
        2: request.reason = REASON_ERASURES;
        default: request.reason = REASON_NONE;
      endcase
    end

    // Margin that the corrections leave, taken from no random draw so each seed keeps its words
    request.margin = request.ok ? 48 - 2 * request.err_count : 0;
    verdict_queue.push_back(request);
  endtask

  task automatic ingest_loop();
    for (int i = 0; i < int'(word_count); i++) begin
      brc_job_tag_t job;
      int           profile_index;
      int           length;
      profile_index = $urandom_range(PROF_COUNT - 1);
      length        = 2 + $urandom_range(int'(geom_of(profiles[profile_index]).rows) - 1);
      ingest_word($urandom_range(STREAMS - 1), profile_index, length, 1'($urandom_range(1)), job, 0,
                  $urandom_range(LAG_MAX));
      queue_verdict(job, KEY_DELAY + 1 + $urandom_range(verdict_delay_max));
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(20)) @(posedge clk);
      end
      if ((i + 1) % 1000 == 0) begin
        $display("progress: %0d words in, %0d released, edge %0d", i + 1, releases, edge_count);
      end
    end
  endtask

  // Hard decoder model: verdicts in input order
  task automatic verdict_loop();
    longint last_edge;
    last_edge = -VERDICT_GAP;
    forever begin
      @(posedge clk);
      verdict_valid <= 1'b0;
      if ((verdict_queue.size() > 0) && (verdict_queue[0].due <= edge_count + 1)
          && (edge_count + 1 >= last_edge + VERDICT_GAP)) begin
        verdict_req_t request;
        last_edge = edge_count + 1;
        request   = verdict_queue.pop_front();
        verdict_valid     <= 1'b1;
        verdict.job       <= request.job;
        verdict.ok        <= request.ok;
        verdict.reason    <= request.reason;
        verdict.err_count <= ERRCNT_W'(request.err_count);
        verdict.erasures  <= ERASCNT_W'(request.erasures);
        verdict.margin    <= MARGIN_W'(request.margin);
      end
    end
  endtask

  // Send one verdict now through the decoder model
  task automatic drive_verdict(brc_job_tag_t job, bit ok, brc_reason_e reason, int err_count);
    verdict_req_t request;
    request.job       = job;
    request.due       = 0;
    request.ok        = ok;
    request.reason    = reason;
    request.err_count = err_count;
    request.erasures  = 3;
    request.margin    = ok ? 2 * err_count + 1 : 0;
    verdict_queue.push_back(request);
    while (verdict_queue.size() != 0) begin
      @(posedge clk);
    end
  endtask

  // Output model: one word at a time, random acceptance and duration
  int               output_busy;
  logic [JOB_W-1:0] output_slot;
  bit               manual_done;

  task automatic output_loop();
    int busy;
    output_busy = 0;
    forever begin
      @(posedge clk);
      if (!manual_done) begin
        out_done <= 1'b0;
      end
      if (rel_valid && rel_ready) begin
        output_slot = rel.slot;
        output_busy = (output_fixed != 0) ? int'(output_fixed) :
            1 + $urandom_range(expected_beats_of(rel));
      end
      if (output_busy > 0) begin
        output_busy--;
        if ((output_busy == 0) && !manual_done) begin
          out_done      <= 1'b1;
          out_done_slot <= output_slot;
        end
      end
      busy = output_busy;
      if (manual_ready) begin
        continue;
      end
      // Ready in the cycle of a last beat, so a release can meet a free
      rel_ready <= (busy == 0) && ($urandom_range(99) < ready_percent);
    end
  endtask

  function automatic int expected_beats_of(brc_release_t release_word);
    return release_word.out_parity ? int'(release_word.geom.rows)
                                   : (int'(release_word.geom.k) + 3) / 4;
  endfunction

  // -------------------------------------------------------------------------
  // Directed cases

  task automatic wait_edges(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_offer(int word);
    int guard;
    guard = 0;
    while (!(rel_valid && (int'(rel.slot) == words[word].slot))) begin
      @(posedge clk);
      guard++;
      if (guard > 1000) begin
        fail($sformatf("word %0d never offered", word));
        return;
      end
    end
  endtask

  // Release a stream's only word and free a word of the same stream in the cycle a
  // new word of that stream takes the last free slot
  task automatic test_take_on_release();
    brc_job_tag_t job_b;
    brc_job_tag_t job_a;
    brc_job_tag_t job_c;
    brc_job_tag_t filler [$];
    int           word_b;
    int           word_a;
    int           slot_b;
    int           gen_b;
    $display("directed: take on release");
    manual_ready = 1'b1;
    output_fixed = 100000;
    rel_ready <= 1'b0;

    // Put word B of stream 7 in the output
    ingest_word(7, PROF_MID, 4, 1'b0, job_b);
    word_b = slot_word[job_b.id];
    wait_edges(KEY_DELAY);
    drive_verdict(job_b, 1'b1, REASON_NONE, 2);
    wait_offer(word_b);
    rel_ready <= 1'b1;
    @(posedge clk);
    rel_ready <= 1'b0;

    // Offer word A of stream 7 and hold it
    ingest_word(7, PROF_MID, 4, 1'b0, job_a);
    word_a = slot_word[job_a.id];
    wait_edges(KEY_DELAY);
    drive_verdict(job_a, 1'b0, REASON_NONE, 0);
    wait_offer(word_a);

    // Fill every slot but one with words of stream 9
    for (int i = 0; i < SLOTS - 3; i++) begin
      brc_job_tag_t job;
      ingest_word(9, PROF_MID, 2, 1'b0, job);
      filler.push_back(job);
    end
    wait_edges(2);
    begin
      int in_use;
      in_use = 0;
      foreach (slot_word[i]) in_use += (slot_word[i] >= 0) ? 1 : 0;
      if ((in_use != SLOTS - 1) || !slot_avail) begin
        fail($sformatf("%0d slots in use before the collision, expected %0d", in_use, SLOTS - 1));
      end
    end
    output_fixed = 3;
    manual_done  = 1'b1;
    @(posedge clk);

    // Release A, free B and take C in one cycle
    slot_b = words[word_b].slot;
    gen_b  = words[word_b].gen;
    take_desc         <= '0;
    take_desc.stream  <= STREAM_W'(7);
    take_desc.tag     <= TAG_W'(16'h0c0c);
    take_desc.profile <= profiles[PROF_MID];
    take_desc.geom    <= geom_of(profiles[PROF_MID]);
    take_req          <= 1'b1;
    rel_ready         <= 1'b1;
    out_done          <= 1'b1;
    out_done_slot     <= JOB_W'(slot_b);
    @(posedge clk);
    if (!(slot_take && rel_valid && (int'(rel.slot) == words[word_a].slot))) begin
      fail("the three events did not meet in one cycle");
    end
    job_c = slot_tag;
    if (int'(job_c.id) == slot_b) begin
      fail("the slot freed in this cycle was allocated in it");
    end
    take_req  <= 1'b0;
    rel_ready <= 1'b0;
    out_done  <= 1'b0;
    @(posedge clk);
    manual_done = 1'b0;
    if (!slot_avail || (int'(slot_tag.id) != slot_b)
        || (int'(slot_tag.gen) != (gen_b + 1) % (1 << GEN_W))) begin
      fail($sformatf("freed slot %0d not offered next with a new generation", slot_b));
    end

    // Finish C and drain everything in order
    end_word(job_c, 0);
    wait_edges(KEY_DELAY);
    drive_verdict(job_c, 1'b1, REASON_NONE, 0);
    foreach (filler[i]) begin
      drive_verdict(filler[i], 1'b1, REASON_NONE, 1);
    end
    manual_ready  = 1'b0;
    ready_percent = 100;
  endtask

  // Stream 5 holds a long-deadline word A ahead of final words and a short-deadline
  // word B. Once A is final, stream 5 goes ahead of heads with earlier own deadlines.
  task automatic test_effective_deadline();
    brc_job_tag_t job_z;
    brc_job_tag_t job_a;
    brc_job_tag_t job_ahead  [2];
    brc_job_tag_t job_b;
    brc_job_tag_t job_other  [3];
    int           word_z;
    int           word_a;
    int           word_b;
    int           word_other;
    int           expected   [$];
    int           first;
    $display("directed: effective deadline");
    manual_ready = 1'b1;
    output_fixed = 3;
    rel_ready <= 1'b0;

    // Hold word Z of stream 31 in the offer
    word_z = words.size();
    ingest_word(31, PROF_MID, 4, 1'b0, job_z);
    wait_edges(KEY_DELAY);
    drive_verdict(job_z, 1'b1, REASON_NONE, 0);
    wait_offer(word_z);

    // Stream 5: A, two more long words, then B
    word_a = words.size();
    ingest_word(5, PROF_LONG, 4, 1'b0, job_a);
    ingest_word(5, PROF_LONG, 4, 1'b0, job_ahead[0]);
    ingest_word(5, PROF_LONG, 4, 1'b0, job_ahead[1]);
    word_b = words.size();
    ingest_word(5, PROF_URGENT, 4, 1'b0, job_b);

    // One word each on streams 1 to 3
    word_other = words.size();
    for (int i = 0; i < 3; i++) begin
      ingest_word(i + 1, PROF_MID, 4, 1'b0, job_other[i]);
    end
    wait_edges(KEY_DELAY);
    drive_verdict(job_ahead[0], 1'b1, REASON_NONE, 0);
    drive_verdict(job_ahead[1], 1'b1, REASON_NONE, 0);
    drive_verdict(job_b, 1'b0, REASON_ERASURES, 0);
    for (int i = 0; i < 3; i++) begin
      drive_verdict(job_other[i], 1'b1, REASON_NONE, 0);
    end
    wait_edges(4);
    apply_keys();
    $display(
        "directed: deadlines of A %0d and B %0d, effective deadlines of streams 5 %0d and 1 %0d",
        words[word_a].end_edge + words[word_a].deadline_cfg,
        words[word_b].end_edge + words[word_b].deadline_cfg, eff[5], eff[1]);

    // Z leaves while A is not final, so stream 1 is offered next
    rel_ready <= 1'b1;
    @(posedge clk);
    rel_ready <= 1'b0;
    wait_offer(word_other);

    // A becomes final while stream 1's word waits in the offer, so stream 5 takes the offer and
    // goes ahead of streams 1 to 3
    drive_verdict(job_a, 1'b1, REASON_NONE, 0);
    wait_edges(2 + FINAL_DELAY);
    manual_ready = 1'b0;
    ready_percent = 100;
    expected = '{
        word_z,
        word_a,
        word_a + 1,
        word_a + 2,
        word_b,
        word_other,
        word_other + 1,
        word_other + 2
    };
    first = release_order.size() - 1;
    while (release_order.size() < first + expected.size()) begin
      @(posedge clk);
    end
    foreach (expected[i]) begin
      if (release_order[first+i] != expected[i]) begin
        fail($sformatf(
             "release %0d was word %0d (stream %0d), expected word %0d (stream %0d)",
             i,
             release_order[first+i],
             words[release_order[first+i]].stream,
             expected[i],
             words[expected[i]].stream
             ));
      end
    end
    $display("directed: release order by stream: %0d %0d %0d %0d %0d %0d %0d %0d",
             words[release_order[first]].stream, words[release_order[first+1]].stream,
             words[release_order[first+2]].stream, words[release_order[first+3]].stream,
             words[release_order[first+4]].stream, words[release_order[first+5]].stream,
             words[release_order[first+6]].stream, words[release_order[first+7]].stream);
  endtask

  // Two pairs of streams with equal effective deadlines, each pair ending in the
  // opposite stream order. The lower stream of a pair must go first.
  task automatic test_tie();
    brc_job_tag_t job_z;
    brc_job_tag_t job           [4];
    int           stream        [4];
    int           word_first;
    int           first;
    int           base_deadline;
    int           expected      [$];
    $display("directed: equal deadlines");
    manual_ready = 1'b1;
    output_fixed = 3;
    rel_ready <= 1'b0;
    stream = '{12, 4, 3, 20};
    base_deadline = int'(profiles[PROF_MID].deadline);

    // Hold word Z of stream 31 in the offer
    ingest_word(31, PROF_MID, 4, 1'b0, job_z);
    wait_edges(KEY_DELAY);
    drive_verdict(job_z, 1'b1, REASON_NONE, 0);
    while (!rel_valid) @(posedge clk);

    // The second word of a pair ends 1 + length edges after the first
    word_first = words.size();
    for (int i = 0; i < 4; i += 2) begin
      ingest_word(stream[i], PROF_MID, 4, 1'b0, job[i]);
      ingest_word(stream[i+1], PROF_MID, 4, 1'b0, job[i+1], base_deadline - 5);
    end
    wait_edges(KEY_DELAY);
    for (int i = 0; i < 4; i++) begin
      drive_verdict(job[i], 1'b1, REASON_NONE, 0);
    end
    wait_edges(4);
    apply_keys();
    $display("directed: effective deadlines %0d %0d %0d %0d of streams %0d %0d %0d %0d",
             eff[stream[0]], eff[stream[1]], eff[stream[2]], eff[stream[3]], stream[0], stream[1],
             stream[2], stream[3]);
    if ((eff[stream[0]] != eff[stream[1]]) || (eff[stream[2]] != eff[stream[3]])) begin
      fail("tie setup: effective deadlines differ");
    end

    // Let everything go, Z first
    first = release_order.size();
    manual_ready = 1'b0;
    ready_percent = 100;
    expected = '{word_first + 1, word_first, word_first + 2, word_first + 3};
    while (release_order.size() < first + 1 + expected.size()) begin
      @(posedge clk);
    end
    foreach (expected[i]) begin
      if (release_order[first+1+i] != expected[i]) begin
        fail($sformatf(
             "release %0d was stream %0d, expected stream %0d",
             i,
             words[release_order[first+1+i]].stream,
             words[expected[i]].stream
             ));
      end
    end
  endtask

  // Run words, leave every stream idle until the order has raised its key as stale, then run
  // words again and check their order as before
  task automatic test_stale();
    $display("directed: stale urgency keys");
    ingest_loop();
    drain();
    $display("idle for %0d cycles from edge %0d", STALE_IDLE, edge_count);
    for (int block = 0; block < STALE_IDLE / 65536; block++) begin
      wait_edges(65536);
      if (block % 8 == 7) $display("progress: idle at edge %0d", edge_count);
    end
    wait_edges(STALE_IDLE % 65536);
    $display("traffic again at edge %0d", edge_count);
    ingest_loop();
  endtask

  // Take a slot in every cycle until the store is full, then keep taking as slots free
  task automatic test_take_burst();
    brc_job_tag_t taken[$];
    int           run;
    $display("directed: allocation in consecutive cycles");
    manual_ready = 1'b1;
    rel_ready         <= 1'b0;
    take_desc         <= '0;
    take_desc.profile <= profiles[PROF_SHORT_PAR];
    take_desc.geom    <= geom_of(profiles[PROF_SHORT_PAR]);
    take_req          <= 1'b1;
    run = 0;
    do begin
      @(posedge clk);
      if (slot_take) begin
        taken.push_back(slot_tag);
        run++;
      end
      take_desc.stream <= STREAM_W'($urandom_range(STREAMS - 1));
      take_desc.tag    <= TAG_W'($urandom);
    end while (slot_take);
    take_req <= 1'b0;
    $display("directed: %0d allocations in consecutive cycles", run);
    if ((run != SLOTS) || slot_avail) begin
      fail($sformatf("%0d allocations in a row before the store was full, expected %0d", run, SLOTS
           ));
    end

    // End the words with early and late last beats, and judge them
    end_words(taken);
    taken.delete();

    // Take again while the output frees slots every other cycle
    output_fixed  = 1;
    manual_ready  = 1'b0;
    ready_percent = 100;
    take_req <= 1'b1;
    while (taken.size() < SLOTS) begin
      @(posedge clk);
      if (slot_take) begin
        taken.push_back(slot_tag);
      end
      take_desc.stream <= STREAM_W'($urandom_range(STREAMS - 1));
      take_desc.tag    <= TAG_W'($urandom);
    end
    take_req <= 1'b0;
    end_words(taken);
  endtask

  // -------------------------------------------------------------------------
  // Main

  task automatic drain();
    int guard;
    guard = 0;
    forever begin
      bit all_done;
      all_done = 1'b1;
      foreach (words[i]) begin
        all_done &= words[i].done;
      end
      if (all_done && (done_word_1 < 0) && (done_word_2 < 0)) begin
        break;
      end
      @(posedge clk);
      guard++;
      if (guard > 400000) begin
        fail("words still in flight after the drain limit");
        break;
      end
    end
    wait_edges(4);
  endtask

  task automatic final_checks();
    int failed_words;
    failed_words = 0;
    foreach (words[i]) begin
      if (!words[i].released || !words[i].done) begin
        fail($sformatf("word %0d not released or not freed", i));
      end
      failed_words += words[i].ok ? 0 : 1;
    end
    if (records != failed_words) begin
      fail($sformatf("%0d records for %0d failed words", records, failed_words));
    end
    if (finals != words.size()) begin
      fail($sformatf("%0d final events for %0d words", finals, words.size()));
    end
    if (!slot_avail) begin
      fail("no free slot at the end");
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", word_count)) word_count = 2000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("fail=%d", fail_percent)) fail_percent = 25;
    if (!$value$plusargs("delay=%d", verdict_delay_max)) verdict_delay_max = 150;
    void'($urandom(seed));
    $display("tb_brc_sched: test %s, seed %0d, %0d words", test_name, seed, word_count);

    // Close deadlines in random runs, so that backlogs and end times decide the order
    if (test_name == "random") begin
      profiles[PROF_LONG]      = make_profile(458, 410, 2600, 1'b0);
      profiles[PROF_MID]       = make_profile(200, 152, 2450, 1'b0);
      profiles[PROF_SHORT_PAR] = make_profile(64, 48, 2350, 1'b1);
      profiles[PROF_URGENT]    = make_profile(458, 410, 2500, 1'b1);
    end else begin
      profiles[PROF_LONG]      = make_profile(458, 410, 20000, 1'b0);
      profiles[PROF_MID]       = make_profile(200, 152, 4000, 1'b0);
      profiles[PROF_SHORT_PAR] = make_profile(64, 48, 1500, 1'b1);
      profiles[PROF_URGENT]    = make_profile(458, 410, 700, 1'b0);
    end

    foreach (slot_word[i]) slot_word[i] = -1;
    foreach (expected_gen[i]) expected_gen[i] = 0;
    foreach (eff[i]) eff[i] = 0;
    edge_count      = 0;
    expect_decision = 0;
    done_word_1     = -1;
    done_word_2     = -1;
    hold_seen       = 1'b0;
    manual_ready    = 1'b0;
    output_fixed    = 0;
    manual_done     = 1'b0;

    rst_n           = 1'b0;
    take_req        = 1'b0;
    take_desc       = '0;
    word_end        = 1'b0;
    word_end_job    = '0;
    word_end_time   = '0;
    verdict_valid   = 1'b0;
    verdict         = '0;
    rel_ready       = 1'b0;
    out_done        = 1'b0;
    out_done_slot   = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    fork
      verdict_loop();
      output_loop();
    join_none

    case (test_name)
      "random": begin
        ingest_loop();
      end
      "take_on_release": begin
        test_take_on_release();
      end
      "effective_deadline": begin
        test_effective_deadline();
      end
      "tie": begin
        test_tie();
      end
      "take_burst": begin
        test_take_burst();
      end
      "stale": begin
        test_stale();
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    drain();
    final_checks();
    $display("tb_brc_sched: %0d words, %0d releases, %0d records, %0d final events", words.size(),
             releases, records, finals);
    $display("tb_brc_sched: %0d releases with a nonzero margin", margin_releases);
    $display("tb_brc_sched: %0d decisions checked, %0d with more than one eligible stream",
             decisions, contested);
    $display("tb_brc_sched: %0d held offers gave way to a more urgent stream", given_way);
    $display("tb_brc_sched: %0d allocations met a release of the same stream", same_cycle_take);
    $display("tb_brc_sched: %0d cycles with no free slot", store_full_cycles);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule : tb_brc_sched
