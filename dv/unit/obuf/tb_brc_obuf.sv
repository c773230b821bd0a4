// Output unit testbench

module tb_brc_obuf
  import brc_pkg::*;
#(
    parameter int SOFT_ENGINES = 2
);

  localparam int SLOTS = 64;
  localparam int COMMIT_PORTS = SOFT_ENGINES;
  localparam int COMMIT_PCT = 60;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int NONE = -1;
  localparam int DRAIN_BATCH = 50;
  localparam int DRAIN_RUN = 20;
  localparam int DRAIN_MIXED_BATCHES = 4;
  localparam int DRAIN_PRIME_CYCLES = 8;
  localparam int DRAIN_STALL_LIMIT = 1000;
  localparam int BEHIND_ROUNDS = 24;
  localparam int REL_ROUNDS = 2;

  // Code shapes, covering every fill value, every parity length modulo four and a one-row word
  localparam int SHAPES = 15;
  localparam int SHAPE_458_410 = 0;
  localparam int SHAPE_N[SHAPES] = '{
      458,
      200,
      512,
      61,
      255,
      457,
      4,
      5,
      6,
      261,
      103,
      206,
      305,
      101,
      7
  };
  localparam int SHAPE_K[SHAPES] = '{
      410,
      152,
      464,
      13,
      207,
      409,
      2,
      3,
      4,
      213,
      60,
      163,
      258,
      64,
      3
  };

  // Short word stored ahead and long data-only word, for the release behind a waiting word
  localparam int BEHIND_SHORT[4] = '{6, 7, 8, 14};
  localparam int BEHIND_LONG[4] = '{0, 2, 1, 4};

  // Word held in a slot
  typedef struct {
    int unsigned    id;
    int unsigned    slot;
    brc_geom_t      geom;
    logic           out_parity;
    brc_out_side_t  side;
    brc_store_row_t row[ROWS_MAX];
    int unsigned    release_cycle;
    int unsigned    last_write_cycle;
    int unsigned    row_cycle[ROWS_MAX];
    bit             cut_through;
  } word_t;

  logic                                            clk;
  logic                                            rst_n;
  logic                                            store_wr_valid;
  brc_store_wr_t                                   store_wr;
  logic                                            rel_valid;
  logic                                            rel_ready;
  brc_release_t                                    rel;
  logic                                            out_done;
  logic           [          JOB_W-1:0]            out_done_slot;
  logic                                            m_tvalid;
  logic                                            m_tready;
  logic           [      DEC_OUT_W-1:0]            m_tdata;
  logic           [DEC_OUT_TUSER_W-1:0]            m_tuser;
  logic                                            m_tlast;

  // Commit ports
  logic           [   COMMIT_PORTS-1:0]            cm_rd_valid;
  logic           [   COMMIT_PORTS-1:0][JOB_W-1:0] cm_rd_slot;
  logic           [   COMMIT_PORTS-1:0][ROW_W-1:0] cm_rd_row;
  brc_store_row_t [   COMMIT_PORTS-1:0]            cm_rd_data;
  logic           [   COMMIT_PORTS-1:0]            cm_wr_valid;
  brc_store_wr_t  [   COMMIT_PORTS-1:0]            cm_wr;

  // Commit of a stored word on one port: each row read, checked and written back
  typedef struct {
    bit          active;
    int unsigned id;
    int          next_row;
    bit          read_issued;
    int          read_row;
  } committer_t;

  bit                                commit_mode;
  committer_t                        committers           [COMMIT_PORTS];
  bit                                commit_need          [int unsigned];
  bit                                commit_taken         [int unsigned];
  int                                commit_end_cycle     [int unsigned];
  int unsigned                       commits_done;
  int unsigned                       commit_rows_checked;
  int unsigned                       commit_rows_changed;
  int unsigned                       commit_both_writes;
  int unsigned                       commit_pass2_writes;
  int unsigned                       commit_output_writes;

  // Run state
  int unsigned                       seed;
  int unsigned                       words_per_phase;
  int unsigned                       errors;
  int unsigned                       cycle;
  int unsigned                       words_made;
  int unsigned                       words_done;
  int unsigned                       beats_checked;
  int unsigned                       cut_through_words;

  // Traffic knobs
  int unsigned                       ready_pct;
  int unsigned                       release_pct;
  int unsigned                       write_gap_pct;
  int unsigned                       word_gap_pct;
  bit                                cut_through_ok;
  bit                                hold_releases;
  bit                                release_oldest;
  int                                release_first;
  int unsigned                       words_to_make;

  // Shapes and output modes of the next words, random when empty
  int                                plan_shape           [           $];
  bit                                plan_parity          [           $];
  brc_reason_e                       plan_reason          [           $];

  // Stored reliabilities follow the position and are never zero
  bit                                rel_pattern;

  // Lanes seen on the port, by how their reliability was formed
  int unsigned                       rel_passed;
  int unsigned                       rel_from_carry;
  int unsigned                       rel_masked_erased;
  int unsigned                       rel_masked_integrity;
  int unsigned                       rel_invalid;

  // Slots and words
  bit                                slot_busy            [       SLOTS];
  word_t                             words                [int unsigned];
  int unsigned                       write_q              [           $];
  int unsigned                       unreleased           [           $];
  bit                                written              [int unsigned];
  int                                pending_done         [int unsigned];

  // Writer
  bit                                writing;
  int unsigned                       write_id;
  int unsigned                       write_row;

  // Releaser
  bit                                rel_pending;
  int unsigned                       rel_id;
  bit                                rel_taken;

  // Release behind a word whose last rows are still being written
  bit                                behind_mode;
  int                                behind_word;
  int                                behind_writer;
  int                                behind_written_cycle;
  bit                                behind_writer_out;
  int unsigned                       behind_hits;

  // Output checker
  int unsigned                       out_q                [           $];
  int unsigned                       out_beat;
  bit                                beat_taken;
  logic        [      DEC_OUT_W-1:0] held_data;
  logic        [DEC_OUT_TUSER_W-1:0] held_user;
  logic                              held_last;
  bit                                was_stalled;
  int                                done_slot_q          [           $];
  int                                done_first_q         [           $];
  int                                done_latest_q        [           $];
  int                                last_beat_cycle;
  int unsigned                       max_tail;
  int unsigned                       max_start;
  int unsigned                       bubbles;
  int unsigned                       max_word_gap;
  bit                                measure;

  brc_obuf #(
      .OBUF_SLOTS  (SLOTS),
      .COMMIT_PORTS(COMMIT_PORTS)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .store_wr_valid_i(store_wr_valid),
      .store_wr_i      (store_wr),
      .cm_rd_valid_i   (cm_rd_valid),
      .cm_rd_slot_i    (cm_rd_slot),
      .cm_rd_row_i     (cm_rd_row),
      .cm_rd_data_o    (cm_rd_data),
      .cm_wr_valid_i   (cm_wr_valid),
      .cm_wr_i         (cm_wr),
      .rel_valid_i     (rel_valid),
      .rel_ready_o     (rel_ready),
      .rel_i           (rel),
      .out_done_o      (out_done),
      .out_done_slot_o (out_done_slot),
      .m_tvalid_o      (m_tvalid),
      .m_tready_i      (m_tready),
      .m_tdata_o       (m_tdata),
      .m_tuser_o       (m_tuser),
      .m_tlast_o       (m_tlast)
  );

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

  // Geometry worked out with integer arithmetic
  function automatic brc_geom_t make_geom(int shape);
    brc_geom_t geom;
    geom.n      = N_W'(SHAPE_N[shape]);
    geom.k      = N_W'(SHAPE_K[shape]);
    geom.parity = PAR_W'(SHAPE_N[shape] - SHAPE_K[shape]);
    geom.rows   = ROWCNT_W'((SHAPE_N[shape] + LANES - 1) / LANES);
    geom.fill   = FILL_W'((LANES - SHAPE_N[shape] % LANES) % LANES);
    return geom;
  endfunction

  // Take a free slot and make a word for it
  task automatic make_word();
    word_t word;
    int free_slots[$];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!slot_busy[slot]) free_slots.push_back(slot);
    end
    if (free_slots.size() == 0) return;
    word.id   = words_made;
    word.slot = free_slots[$urandom_range(free_slots.size()-1)];
    if (plan_shape.size() > 0) begin
      word.geom = make_geom(plan_shape.pop_front());
      word.out_parity = plan_parity.pop_front();
    end else begin
      word.geom = make_geom($urandom_range(SHAPES - 1));
      word.out_parity = 1'($urandom_range(2) == 0);
    end
    word.side = brc_out_side_t'($bits(brc_out_side_t)'({$urandom, $urandom}));
    if (plan_reason.size() > 0) word.side.reason = plan_reason.pop_front();
    for (int r = 0; r < int'(word.geom.rows); r++) begin
      word.row[r] = brc_store_row_t'(STORE_ROW_W'({$urandom, $urandom}));
      if (rel_pattern) begin
        for (int lane = 0; lane < LANES; lane++) begin
          word.row[r].rel[lane] = REL_W'(1 + (r * LANES + lane + int'(word.id)) % 15);
        end
      end
    end
    word.cut_through = 1'b0;
    if (commit_mode && $urandom_range(99) < COMMIT_PCT) begin
      commit_need[word.id]  = 1'b1;
      commit_taken[word.id] = 1'b0;
    end
    slot_busy[word.slot] = 1'b1;
    words[word.id] = word;
    write_q.push_back(word.id);
    unreleased.push_back(word.id);
    written[word.id] = 1'b0;
    words_made++;
    words_to_make--;
  endtask

  // Drive one row of pass 2 a cycle, a word at a time
  task automatic drive_writer();
    store_wr_valid = 1'b0;
    store_wr = brc_store_wr_t'($bits(brc_store_wr_t)'({$urandom, $urandom}));
    if (!writing && write_q.size() > 0 && $urandom_range(99) >= word_gap_pct) begin
      write_id  = write_q.pop_front();
      write_row = 0;
      writing   = 1'b1;
    end
    if (writing && (write_row == 0 || $urandom_range(99) >= write_gap_pct)) begin
      store_wr_valid = 1'b1;
      store_wr.slot = JOB_W'(words[write_id].slot);
      store_wr.row = ROW_W'(write_row);
      store_wr.last = write_row == int'(words[write_id].geom.rows) - 1;
      store_wr.data = words[write_id].row[write_row];
      words[write_id].row_cycle[write_row] = cycle;
      write_row++;
      if (store_wr.last) begin
        if (int'(write_id) == behind_writer) behind_written_cycle = cycle;
        writing = 1'b0;
        written[write_id] = 1'b1;
        words[write_id].last_write_cycle = cycle;
        if (pending_done.exists(write_id)) begin
          foreach (done_slot_q[i]) begin
            if (done_slot_q[i] == int'(words[write_id].slot)) begin
              done_first_q[i]  = cycle + 2;
              done_latest_q[i] = cycle + 8;
            end
          end
          pending_done.delete(write_id);
          words.delete(write_id);
          written.delete(write_id);
        end
      end
    end
  endtask

  // A word that needs no commit, or whose commit wrote its last row in an earlier cycle
  function automatic bit commit_finished(int unsigned id);
    if (!commit_need.exists(id)) return 1'b1;
    return commit_end_cycle.exists(id) && commit_end_cycle[id] < int'(cycle);
  endfunction

  // Take a stored word that waits for its commit and that no other port holds
  function automatic int pick_commit();
    foreach (commit_need[id]) begin
      if (!commit_taken[id] && written[id] && words[id].last_write_cycle < cycle) return int'(id);
    end
    return NONE;
  endfunction

  // Check the row read in the last cycle and write it back, then read the next row
  task automatic drive_commits();
    cm_rd_valid = '0;
    cm_rd_slot  = '0;
    cm_rd_row   = '0;
    cm_wr_valid = '0;
    cm_wr       = '0;
    for (int port = 0; port < COMMIT_PORTS; port++) begin
      if (!committers[port].active) begin
        int id;
        id = pick_commit();
        if (id == NONE || $urandom_range(99) < 30) continue;
        committers[port] = '{active: 1'b1, id: id, next_row: 0, read_issued: 1'b0, read_row: 0};
        commit_taken[id] = 1'b1;
      end
      begin
        int unsigned    id;
        int             rows;
        brc_store_row_t row;
        id   = committers[port].id;
        rows = int'(words[id].geom.rows);
        if (committers[port].read_issued) begin
          row = words[id].row[committers[port].read_row];
          if (cm_rd_data[port] !== row) begin
            $display("ERROR cycle %0d: commit port %0d read word %0d row %0d as %h, stored %h",
                     cycle, port, id, committers[port].read_row, cm_rd_data[port], row);
            errors++;
          end
          commit_rows_checked++;
          if ($urandom_range(1) == 0) begin
            row = brc_store_row_t'(STORE_ROW_W'({$urandom, $urandom}));
            words[id].row[committers[port].read_row] = row;
            commit_rows_changed++;
          end
          cm_wr_valid[port]            = 1'b1;
          cm_wr[port].slot             = JOB_W'(words[id].slot);
          cm_wr[port].row              = ROW_W'(committers[port].read_row);
          cm_wr[port].last             = committers[port].read_row == rows - 1;
          cm_wr[port].data             = row;
          committers[port].read_issued = 1'b0;
          if (cm_wr[port].last) begin
            commit_end_cycle[id] = int'(cycle);
            committers[port].active = 1'b0;
            commits_done++;
          end
        end
        if (committers[port].active && committers[port].next_row < rows && $urandom_range(
                99
            ) < 80) begin
          cm_rd_valid[port]            = 1'b1;
          cm_rd_slot[port]             = JOB_W'(words[id].slot);
          cm_rd_row[port]              = ROW_W'(committers[port].next_row);
          committers[port].read_issued = 1'b1;
          committers[port].read_row    = committers[port].next_row;
          committers[port].next_row++;
        end
      end
    end

    // Count commit writes beside each other, beside pass 2 and beside the output
    if (cm_wr_valid == '1 && COMMIT_PORTS > 1) commit_both_writes++;
    if (cm_wr_valid != '0 && store_wr_valid) commit_pass2_writes++;
    if (cm_wr_valid != '0 && u_dut.busy_q) commit_output_writes++;
  endtask

  // Release one word at a time, some before their rows are written
  task automatic drive_release();
    if (rel_pending && !rel_taken) return;
    rel_pending = 1'b0;
    rel_valid = 1'b0;
    rel = brc_release_t'($bits(brc_release_t)'({$urandom, $urandom, $urandom}));
    if (hold_releases || unreleased.size() == 0 || $urandom_range(99) >= release_pct) return;
    begin
      int candidates[$];
      int pick;
      for (int i = 0; i < unreleased.size(); i++) begin
        int unsigned id;
        id = unreleased[i];
        if (release_first != NONE && int'(id) != release_first) continue;
        if (!commit_finished(id)) continue;
        if (written[id] || (cut_through_ok && ((writing && write_id == id)
            || (!writing && write_q.size() > 0 && write_q[0] == id)))) begin
          candidates.push_back(i);
        end
      end
      if (candidates.size() == 0) return;
      pick   = release_oldest ? candidates[0] : candidates[$urandom_range(candidates.size()-1)];
      rel_id = unreleased[pick];
      unreleased.delete(pick);
      if (int'(rel_id) == release_first) release_first = NONE;
    end
    rel_pending = 1'b1;
    rel_valid = 1'b1;
    rel.slot = JOB_W'(words[rel_id].slot);
    rel.geom = words[rel_id].geom;
    rel.out_parity = words[rel_id].out_parity;
    rel.side = words[rel_id].side;
    words[rel_id].cut_through = !written[rel_id];
  endtask

  // Expected beat of a word from its stored rows
  function automatic void expected_beat(input word_t word, input int unsigned index,
                                        output logic [DEC_OUT_W-1:0] data,
                                        output brc_dec_out_tuser_t user, output logic last);
    int symbols;
    int beats;
    symbols = word.out_parity ? int'(word.geom.n) : int'(word.geom.k);
    beats = (symbols + LANES - 1) / LANES;
    data = '0;
    user.side = word.side;
    user.lane_valid = '0;
    user.lane_erased = '0;
    user.lane_rel = '0;
    last = index == beats - 1;
    for (int lane = 0; lane < LANES; lane++) begin
      int symbol;
      int position;
      symbol   = int'(index) * LANES + lane;
      position = symbol + int'(word.geom.fill);
      if (symbol < symbols) begin
        user.lane_valid[lane] = 1'b1;
        user.lane_erased[lane]  = word.row[position/LANES].erased[position%LANES]
                                || word.side.reason == REASON_INTEGRITY;
        data[lane*SYM_W+:SYM_W] = word.row[position/LANES].sym[position%LANES];
        if (!user.lane_erased[lane]) begin
          user.lane_rel[lane] = word.row[position/LANES].rel[position%LANES];
        end
      end
    end
  endfunction

  // Sort the lanes of a checked beat by how their reliability was formed
  function automatic void count_rel(input word_t word, input brc_dec_out_tuser_t user);
    for (int lane = 0; lane < LANES; lane++) begin
      int position;
      brc_store_row_t row;
      if (!user.lane_valid[lane]) begin
        rel_invalid++;
        continue;
      end
      position = int'(out_beat) * LANES + lane + int'(word.geom.fill);
      row = word.row[position/LANES];
      if (row.rel[position%LANES] == '0) begin
        continue;
      end else if (word.side.reason == REASON_INTEGRITY && !row.erased[position%LANES]) begin
        rel_masked_integrity++;
      end else if (row.erased[position%LANES]) begin
        rel_masked_erased++;
      end else begin
        rel_passed++;
        if (word.geom.fill != '0 && lane + int'(word.geom.fill) < LANES) rel_from_carry++;
      end
    end
  endfunction

  // Check the port and the done pulse just before the edge
  task automatic sample_outputs();
    rel_taken = rel_valid && rel_ready;
    if (rel_taken) begin
      words[rel_id].release_cycle = cycle;
      out_q.push_back(rel_id);
    end

    // Done pulse follows the last beat, or the last write when that comes later
    if (out_done) begin
      int match;
      match = NONE;
      foreach (done_slot_q[i]) begin
        if (match == NONE && done_slot_q[i] == int'(out_done_slot)) match = i;
      end
      if (match == NONE || int'(cycle) < done_first_q[match]
          || int'(cycle) > done_latest_q[match]) begin
        $display("ERROR cycle %0d: out_done for slot %0d not expected now", cycle, out_done_slot);
        errors++;
      end
      if (match != NONE) begin
        slot_busy[done_slot_q[match]] = 1'b0;
        done_slot_q.delete(match);
        done_first_q.delete(match);
        done_latest_q.delete(match);
      end
    end
    foreach (done_latest_q[i]) begin
      if (int'(cycle) > done_latest_q[i]) begin
        $display("ERROR cycle %0d: out_done missing for slot %0d", cycle, done_slot_q[i]);
        errors++;
        done_latest_q[i] = WATCHDOG_CYCLES * 2;
      end
    end

    // Stalled beats hold
    if (was_stalled && (!m_tvalid || m_tdata !== held_data || m_tuser !== held_user
                        || m_tlast !== held_last)) begin
      $display("ERROR cycle %0d: stalled beat changed", cycle);
      errors++;
    end
    was_stalled = m_tvalid && !m_tready;
    held_data   = m_tdata;
    held_user   = m_tuser;
    held_last   = m_tlast;

    // Bubbles and gaps with the port open
    if (measure && m_tready && out_q.size() > 0) begin
      if (!m_tvalid && out_beat > 0) bubbles++;
    end

    beat_taken = m_tvalid && m_tready;
    if (beat_taken) check_beat();
  endtask

  task automatic check_beat();
    word_t word;
    logic [DEC_OUT_W-1:0] data;
    brc_dec_out_tuser_t user;
    logic last;
    if (out_q.size() == 0) begin
      $display("ERROR cycle %0d: beat with no word released", cycle);
      errors++;
      return;
    end
    word = words[out_q[0]];
    expected_beat(word, out_beat, data, user, last);
    if (m_tdata !== data || m_tuser !== user || m_tlast !== last) begin
      $display("ERROR cycle %0d: word %0d beat %0d is %h %h %b", cycle, word.id, out_beat, m_tdata,
               m_tuser, m_tlast);
      $display("      expected %h %h %b", data, user, last);
      errors++;
    end
    count_rel(word, user);
    if (measure && out_beat == 0) begin
      if (last_beat_cycle >= 0 && int'(cycle) - last_beat_cycle - 1 > int'(max_word_gap)) begin
        max_word_gap = cycle - last_beat_cycle - 1;
      end
      if (!word.cut_through && cycle - word.release_cycle > max_start) begin
        max_start = cycle - word.release_cycle;
      end
    end
    beats_checked++;
    out_beat++;
    if (last && int'(word.id) == behind_writer) behind_writer_out = 1'b1;
    if (last && int'(word.id) == behind_word && behind_writer_out
        && int'(cycle) == behind_written_cycle + 1) begin
      behind_hits++;
    end
    if (last) begin
      // Measure from the write of the last row this word needs, or from the release plus
      // one cycle a row when the reader had to catch up
      if (measure && word.cut_through) begin
        int symbols;
        int unsigned last_row;
        int unsigned start;
        symbols = word.out_parity ? int'(word.geom.n) : int'(word.geom.k);
        last_row = (int'(word.geom.fill) + symbols - 1) / LANES;
        start = word.row_cycle[last_row];
        if (word.release_cycle + last_row + 1 > start) start = word.release_cycle + last_row + 1;
        if (cycle - start > max_tail) max_tail = cycle - start;
      end
      if (word.cut_through) cut_through_words++;
      last_beat_cycle = cycle;
      done_slot_q.push_back(int'(word.slot));
      if (written[word.id] && word.last_write_cycle < cycle) begin
        done_first_q.push_back(cycle + 1);
        done_latest_q.push_back(cycle + 1);
      end else if (written[word.id]) begin
        // Last row written in this very cycle
        done_first_q.push_back(cycle + 2);
        done_latest_q.push_back(cycle + 8);
      end else begin
        pending_done[word.id] = done_slot_q.size() - 1;
        done_first_q.push_back(WATCHDOG_CYCLES * 2);
        done_latest_q.push_back(WATCHDOG_CYCLES * 2);
      end
      void'(out_q.pop_front());
      if (!pending_done.exists(word.id)) begin
        words.delete(word.id);
        written.delete(word.id);
      end
      out_beat = 0;
      words_done++;
      if (words_done % 100 == 0) begin
        $display("tb_brc_obuf: %0d words, %0d beats checked at cycle %0d", words_done,
                 beats_checked, cycle);
      end
    end
  endtask

  // One clock cycle of driving and checking
  task automatic step();
    @(negedge clk);
    if (words_to_make > 0 && write_q.size() < 3) make_word();
    drive_commits();
    drive_writer();
    drive_release();
    m_tready = behind_mode ? behind_ready() : ($urandom_range(99) < ready_pct);
    #4;
    sample_outputs();
  endtask

  // Run until every word made has left the port
  task automatic run_words(int unsigned count);
    int unsigned idle;
    words_to_make = count;
    idle = 0;
    while (words_to_make > 0 || words.size() > 0) begin
      step();
      if (beat_taken || store_wr_valid) idle = 0;
      else idle++;
      if (idle > 2000) begin
        $display("ERROR cycle %0d: no progress with %0d words held", cycle, words.size());
        errors++;
        break;
      end
    end
  endtask

  // Hold reset and check the ports stay quiet, then release in the first cycle after it
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    store_wr_valid = 1'b0;
    rel_valid = 1'b0;
    cm_rd_valid = '0;
    cm_wr_valid = '0;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      #4;
      if (m_tvalid !== 1'b0 || rel_ready !== 1'b0 || out_done !== 1'b0) begin
        $display("ERROR cycle %0d: port active in reset (valid %b, ready %b, done %b)", cycle,
                 m_tvalid, rel_ready, out_done);
        errors++;
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) slot_busy[slot] = 1'b0;
    words.delete();
    written.delete();
    write_q.delete();
    unreleased.delete();
    out_q.delete();
    writing = 1'b0;
    rel_pending = 1'b0;
    rel_taken = 1'b0;
    out_beat = 0;
    was_stalled = 1'b0;
    done_slot_q.delete();
    done_first_q.delete();
    done_latest_q.delete();
    pending_done.delete();
    commit_need.delete();
    commit_taken.delete();
    commit_end_cycle.delete();
    foreach (committers[port]) committers[port].active = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Store a batch with the port closed, then drain it with tready high and count the cycles
  // without a beat from the first open cycle to the last beat
  task automatic drain_batch(string name, int shapes[$], bit parities[$]);
    int unsigned batch_words;
    int unsigned first_beat;
    int unsigned cycles;
    int unsigned idle;
    batch_words    = shapes.size();
    plan_shape     = shapes;
    plan_parity    = parities;

    // Write every word with releases held
    hold_releases  = 1'b1;
    cut_through_ok = 1'b0;
    release_oldest = 1'b1;
    release_pct    = 100;
    write_gap_pct  = 0;
    word_gap_pct   = 0;
    ready_pct      = 0;
    words_to_make  = batch_words;
    while (words_to_make > 0 || writing || write_q.size() > 0) step();

    // Let the first word fill the output queue
    hold_releases = 1'b0;
    repeat (DRAIN_PRIME_CYCLES) step();

    // Drain
    ready_pct  = 100;
    first_beat = beats_checked;
    cycles     = 0;
    idle       = 0;
    while (words.size() > 0 && idle <= DRAIN_STALL_LIMIT) begin
      step();
      cycles++;
      if (!beat_taken) idle++;
    end
    $display(
        "tb_brc_obuf: drain %s: %0d words, %0d beats in %0d cycles, %0d idle, %0.2f cycles a word",
        name, batch_words, beats_checked - first_beat, cycles, idle,
        real'(cycles) / real'(batch_words));
    if (idle > 0 || words.size() > 0) begin
      $display("ERROR drain %s: %0d idle cycles, %0d words left", name, idle, words.size());
      errors++;
    end
  endtask

  // Drain runs of one shape, then every ordered pair of shapes in each mode, then mixed modes
  task automatic run_drain();
    int shapes[$];
    bit parities[$];
    string mode_name[2];
    mode_name[0] = "data-only";
    mode_name[1] = "OUT_PARITY";

    for (int mode = 0; mode < 2; mode++) begin
      shapes.delete();
      parities.delete();
      for (int word = 0; word < DRAIN_RUN; word++) begin
        shapes.push_back(SHAPE_458_410);
        parities.push_back(1'(mode));
      end
      drain_batch({"(458, 410) ", mode_name[mode]}, shapes, parities);
    end

    for (int mode = 0; mode < 2; mode++) begin
      int batch;
      shapes.delete();
      parities.delete();
      batch = 0;
      for (int first = 0; first < SHAPES; first++) begin
        for (int second = 0; second < SHAPES; second++) begin
          shapes.push_back(first);
          shapes.push_back(second);
          parities.push_back(1'(mode));
          parities.push_back(1'(mode));
          if (shapes.size() >= DRAIN_BATCH || (first == SHAPES - 1 && second == SHAPES - 1)) begin
            drain_batch($sformatf("%s pairs %0d", mode_name[mode], batch), shapes, parities);
            shapes.delete();
            parities.delete();
            batch++;
          end
        end
      end
    end

    for (int batch = 0; batch < DRAIN_MIXED_BATCHES; batch++) begin
      shapes.delete();
      parities.delete();
      for (int word = 0; word < DRAIN_BATCH; word++) begin
        shapes.push_back($urandom_range(SHAPES - 1));
        parities.push_back(1'($urandom_range(1)));
      end
      drain_batch($sformatf("mixed modes %0d", batch), shapes, parities);
    end
  endtask

  // Random, cut-through, back-to-back and reset phases
  task automatic run_phases();
    // Random traffic: cut-through, reordered releases, gaps and backpressure
    $display("tb_brc_obuf: random traffic");
    ready_pct = 70;
    release_pct = 40;
    write_gap_pct = 10;
    word_gap_pct = 30;
    cut_through_ok = 1'b1;
    run_words(words_per_phase);

    // Pass 2 pace with the port open: follow the writer without bubbles
    $display("tb_brc_obuf: cut-through at full rate");
    ready_pct = 100;
    release_pct = 100;
    write_gap_pct = 0;
    word_gap_pct = 0;
    measure = 1'b1;
    last_beat_cycle = NONE;
    run_words(words_per_phase / 3);
    measure = 1'b0;
    $display(
        "tb_brc_obuf: %0d bubbles, last beat at most %0d cycles after its last row was written",
        bubbles, max_tail);
    if (bubbles > 0 || max_tail > 6) begin
      $display("ERROR cut-through output slower than the writer");
      errors++;
    end

    // Pass 2 with gaps: the reader catches up with the writer
    $display("tb_brc_obuf: cut-through behind a writer with gaps");
    write_gap_pct = 30;
    run_words(words_per_phase / 3);

    // Words already stored, released back to back
    $display("tb_brc_obuf: stored words back to back");
    hold_releases  = 1'b1;
    cut_through_ok = 1'b0;
    words_to_make  = SLOTS / 2;
    repeat (SLOTS / 2 * (ROWS_MAX + 2)) step();
    hold_releases = 1'b0;
    measure = 1'b1;
    bubbles = 0;
    max_word_gap = 0;
    last_beat_cycle = NONE;
    run_words(0);
    measure = 1'b0;
    $display(
        "tb_brc_obuf: %0d bubbles, %0d idle cycles at most between words, first beat %0d cycles after release",
        bubbles, max_word_gap, max_start);
    if (bubbles > 0 || max_word_gap > 0) begin
      $display("ERROR stored words do not stream back to back");
      errors++;
    end

    // Reset in mid-word, then release in the first cycle after it
    $display("tb_brc_obuf: reset under traffic");
    ready_pct = 60;
    release_pct = 50;
    write_gap_pct = 5;
    word_gap_pct = 20;
    cut_through_ok = 1'b1;
    words_to_make = 1000;
    repeat (300 + $urandom_range(200)) step();
    apply_reset(2 + $urandom_range(3));
    make_word();
    drive_writer();
    release_pct = 100;
    drive_release();
    release_pct = 50;
    m_tready = 1'b1;
    #4;
    if (!rel_valid || rel_ready) begin
      $display("ERROR cycle %0d: first cycle after reset should offer a release and see ready low",
               cycle);
      errors++;
    end
    sample_outputs();
    run_words(words_per_phase / 2);

  endtask

  // Hold the last beat of the word released behind until the cycle after the word ahead of it
  // wrote its last row
  function automatic bit behind_ready();
    word_t word;
    int symbols;
    if (out_q.size() == 0 || int'(out_q[0]) != behind_word) return 1'b1;
    word = words[out_q[0]];
    symbols = word.out_parity ? int'(word.geom.n) : int'(word.geom.k);
    if (int'(out_beat) != (symbols + LANES - 1) / LANES - 1) return 1'b1;
    return behind_written_cycle != NONE && behind_written_cycle < int'(cycle);
  endfunction

  // Store a short word, release a long data-only word while pass 2 writes it, then release the
  // short word behind it. The long word leaves before its parity rows are written, and the short
  // word's last beat leaves as the long word completes, so both free their slots together.
  task automatic run_behind();
    $display("tb_brc_obuf: release behind a word still being written");
    behind_mode    = 1'b1;
    cut_through_ok = 1'b1;
    release_oldest = 1'b1;
    release_pct    = 100;
    write_gap_pct  = 0;
    word_gap_pct   = 0;
    for (int round = 0; round < BEHIND_ROUNDS; round++) begin
      behind_word          = int'(words_made);
      behind_writer        = int'(words_made) + 1;
      behind_written_cycle = NONE;
      behind_writer_out    = 1'b0;
      plan_shape           = '{BEHIND_SHORT[round%4], BEHIND_LONG[(round/4)%4]};
      plan_parity          = '{1'(round % 2), 1'b0};
      release_first        = behind_writer;
      run_words(2);
    end

    // Let the last round's frees reach the port before the run ends
    behind_mode = 1'b0;
    repeat (20) step();
    $display("tb_brc_obuf: %0d of %0d words left in the cycle the word ahead completed",
             behind_hits, BEHIND_ROUNDS);
    if (behind_hits != BEHIND_ROUNDS) begin
      $display("ERROR release behind a waiting word did not line up in every round");
      errors++;
    end
  endtask

  // Words of every shape in both output modes, each with a clean, an integrity and a failed
  // reason, under backpressure and cut-through
  task automatic run_rel();
    brc_reason_e reasons[3] = '{REASON_NONE, REASON_INTEGRITY, REASON_SOFT_FAILED};
    $display("tb_brc_obuf: lane reliabilities of every shape and reason");
    rel_pattern    = 1'b1;
    ready_pct      = 70;
    release_pct    = 60;
    write_gap_pct  = 10;
    word_gap_pct   = 20;
    cut_through_ok = 1'b1;
    for (int round = 0; round < REL_ROUNDS; round++) begin
      for (int shape = 0; shape < SHAPES; shape++) begin
        for (int mode = 0; mode < 2; mode++) begin
          foreach (reasons[r]) begin
            plan_shape.push_back(shape);
            plan_parity.push_back(1'(mode));
            plan_reason.push_back(reasons[r]);
          end
        end
      end
    end
    run_words(plan_shape.size());
    rel_pattern = 1'b0;
    if (rel_passed == 0 || rel_from_carry == 0 || rel_masked_erased == 0
        || rel_masked_integrity == 0 || rel_invalid == 0) begin
      $display("ERROR a kind of lane reliability was never seen on the port");
      errors++;
    end
  endtask

  // Random traffic in which most stored words are committed before their release, on every
  // commit port at once, beside pass 2 and the output
  task automatic run_commit();
    $display("tb_brc_obuf: commits on %0d ports beside pass 2 and the output", COMMIT_PORTS);
    commit_mode    = 1'b1;
    ready_pct      = 70;
    release_pct    = 50;
    write_gap_pct  = 10;
    word_gap_pct   = 10;
    cut_through_ok = 1'b1;
    run_words(words_per_phase);
    commit_mode = 1'b0;
    $display(
        "tb_brc_obuf: %0d commits, %0d rows read back, %0d rows changed, %0d cycles with writes on every commit port",
        commits_done, commit_rows_checked, commit_rows_changed, commit_both_writes);
    $display("tb_brc_obuf: commit writes beside pass 2 in %0d cycles, beside the output in %0d",
             commit_pass2_writes, commit_output_writes);
    if (commits_done == 0 || commit_pass2_writes == 0 || commit_output_writes == 0
        || (COMMIT_PORTS > 1 && commit_both_writes == 0)) begin
      $display("ERROR commits did not meet each other, pass 2 and the output");
      errors++;
    end
  endtask

  // Report the run and stop
  task automatic finish_run();
    $display("tb_brc_obuf: %0d words made, %0d output, %0d cut through, %0d beats", words_made,
             words_done, cut_through_words, beats_checked);
    $display(
        "tb_brc_obuf: lane reliabilities %0d passed (%0d from the carry row), %0d erased, %0d integrity, %0d invalid",
        rel_passed, rel_from_carry, rel_masked_erased, rel_masked_integrity, rel_invalid);
    if (errors == 0 && words_done > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words_per_phase)) words_per_phase = 300;
    void'($urandom(seed));
    $display("tb_brc_obuf: seed %0d, %0d words a phase", seed, words_per_phase);

    errors = 0;
    cycle = 0;
    words_made = 0;
    words_done = 0;
    beats_checked = 0;
    cut_through_words = 0;
    words_to_make = 0;
    hold_releases = 1'b0;
    release_oldest = 1'b0;
    release_first = NONE;
    behind_mode = 1'b0;
    behind_word = NONE;
    behind_writer = NONE;
    behind_written_cycle = NONE;
    behind_writer_out = 1'b0;
    behind_hits = 0;
    rel_pattern = 1'b0;
    rel_passed = 0;
    rel_from_carry = 0;
    rel_masked_erased = 0;
    rel_masked_integrity = 0;
    rel_invalid = 0;
    measure = 1'b0;
    max_tail = 0;
    max_start = 0;
    bubbles = 0;
    max_word_gap = 0;
    last_beat_cycle = NONE;
    store_wr_valid = 1'b0;
    store_wr = '0;
    rel_valid = 1'b0;
    rel = '0;
    m_tready = 1'b0;
    cm_rd_valid = '0;
    cm_rd_slot = '0;
    cm_rd_row = '0;
    cm_wr_valid = '0;
    cm_wr = '0;
    commit_mode = 1'b0;
    commits_done = 0;
    commit_rows_checked = 0;
    commit_rows_changed = 0;
    commit_both_writes = 0;
    commit_pass2_writes = 0;
    commit_output_writes = 0;
    foreach (committers[port]) committers[port].active = 1'b0;

    // Reset from random state before the first edge
    rst_n = 1'b0;
    apply_reset(3);

    if ($test$plusargs("drain")) begin
      $display("tb_brc_obuf: stored words drained with tready high");
      run_drain();
    end else if ($test$plusargs("behind")) begin
      run_behind();
    end else if ($test$plusargs("rel")) begin
      run_rel();
    end else if ($test$plusargs("commit")) begin
      run_commit();
    end else begin
      run_phases();
    end
    finish_run();
  end

endmodule : tb_brc_obuf
