// Selector proof harness

// Invariants, assumptions and covers, read only by the proof tools
`ifdef FORMAL
`define SEL_INV(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assert (prop); \
    end \
  end
`define SEL_ASSUME(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assume (prop); \
    end \
  end
`define SEL_COVER(name, prop) \
  always @(posedge clk_i) begin \
    if (rst_ni) begin \
      name : cover (prop); \
    end \
  end
`endif

module brc_sel_formal
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int CAPACITY   = 4,
    parameter int STAGE_ROWS = 4,
    parameter int ENTRIES    = 2,
    parameter int ROWS_LIMIT = 2,
    parameter int PAR_LIMIT  = 4,
    parameter bit CHECK_DATA = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Next word, whose verdict is given now and whose rows start in the next cycle
    input logic                      start_i,
    input logic         [   ROW_W:0] word_rows_i,
    input logic         [ PAR_W-1:0] word_parity_i,
    input logic         [FILL_W-1:0] word_fill_i,
    input logic                      word_cand_i,
    input logic                      word_ok_i,
    input brc_reason_e               word_reason_i,
    input brc_job_tag_t              word_job_i,

    // Metrics of the row in flight
    input brc_sym_metric_t [LANES-1:0] metric_i,

    // Decision on the oldest open candidate
    input logic                 admit_valid_i,
    input logic                 admit_admitted_i,
    input rec_idx_t             admit_rec_i,
    input logic     [ETA_W-1:0] admit_eta_i,

    // Abort of an admitted job
    input logic         abort_valid_i,
    input brc_job_tag_t abort_job_i,

    // Record reads, and the end of a job that frees its entry
    input logic        [        1:0] rd_valid_i,
    input brc_rec_rd_t [        1:0] rd_i,
    input logic        [ENTRIES-1:0] free_i,

    // Record checker choices
    input logic track_i,
    input logic release_i
);

  localparam int CHIEN_LIMIT = (ROWS_LIMIT + 1) / 2;
  localparam int SPACING_MAX = ROWS_LIMIT + PAR_LIMIT + CHIEN_LIMIT + 4;
  localparam int AGE_W = $clog2(SPACING_MAX + 1);
  localparam int DECIDE_MIN = 2;
  localparam int DECIDE_MAX = 8;
  localparam int OPEN_MAX = 4;
  localparam int OPEN_W = $clog2(OPEN_MAX + 1);
  localparam int DECIDE_W = $clog2(DECIDE_MAX + 1);
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int PHYS_W = $clog2(ENTRIES + brc_sel_pkg::SEL_SPARES);

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_WRITING,
    ENTRY_DONE,
    ENTRY_DEAD
  } entry_e;

  // -------------------------------------------------------------------------
  // Selector

  logic               verdict_valid;
  brc_verdict_t       verdict;
  logic               p2_valid;
  brc_p2_beat_t       p2;
  logic               admit_valid;
  brc_admit_t         admit;
  logic               rec_done_valid;
  brc_job_tag_t       rec_done_job;
  brc_rec_row_t [1:0] rd_data;
  logic               following;
  brc_job_tag_t       following_job;

  brc_sel #(
      .REC_ENTRIES(ENTRIES),
      .CAPACITY   (CAPACITY),
      .STAGE_ROWS (STAGE_ROWS)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .p2_valid_i      (p2_valid),
      .p2_i            (p2),
      .admit_valid_i   (admit_valid),
      .admit_i         (admit),
      .rec_done_valid_o(rec_done_valid),
      .rec_done_job_o  (rec_done_job),
      .rec_rd_valid_i  (rd_valid_i),
      .rec_rd_i        (rd_i),
      .rec_rd_data_o   (rd_data),
      .abort_valid_i   (abort_valid_i),
      .abort_job_i     (abort_job_i)
  );

  brc_sel_check #(
      .ROWS_LIMIT (ROWS_LIMIT),
      .RECORD_ROWS(CAPACITY),
      .CHECK_DATA (CHECK_DATA)
  ) u_check (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .track_i         (track_i),
      .release_i       (release_i),
      .verdict_valid_i (verdict_valid),
      .verdict_i       (verdict),
      .p2_valid_i      (p2_valid),
      .p2_i            (p2),
      .admit_valid_i   (admit_valid),
      .admit_i         (admit),
      .abort_valid_i   (abort_valid_i),
      .abort_job_i     (abort_job_i),
      .rec_done_valid_i(rec_done_valid),
      .rec_done_job_i  (rec_done_job),
      .rec_rd_valid_i  (rd_valid_i),
      .rec_rd_i        (rd_i),
      .rec_rd_data_i   (rd_data),
      .following_o     (following),
      .following_job_o (following_job),
      .checks_o        ()
  );

  // -------------------------------------------------------------------------
  // Hard decoder: verdict one cycle ahead of back-to-back pass-2 rows

  logic                      cur_q;
  logic         [   ROW_W:0] cur_rows_q;
  logic         [   ROW_W:0] cur_row_q;
  logic         [FILL_W-1:0] cur_fill_q;
  brc_job_tag_t              cur_job_q;
  logic                      cur_cand_q;
  logic                      last_cand_row_q;
  logic                      last_sop_q;
  logic                      last_eop_q;
  logic         [   ROW_W:0] last_row_q;
  logic                      prev_q;
  logic         [ AGE_W-1:0] age_q;
  logic         [   ROW_W:0] prev_rows_q;
  logic         [ PAR_W-1:0] prev_parity_q;
  logic                      verdict_cand;

  assign verdict_cand = start_i && word_cand_i;

  always_comb begin
    verdict_valid = start_i;
    verdict = '0;
    verdict.job = word_job_i;
    verdict.ok = !word_cand_i && word_ok_i;
    verdict.reason = word_cand_i ? REASON_NONE : word_reason_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_q           <= 1'b0;
      cur_rows_q      <= '0;
      cur_row_q       <= '0;
      cur_fill_q      <= '0;
      cur_job_q       <= '0;
      cur_cand_q      <= 1'b0;
      last_cand_row_q <= 1'b0;
      last_sop_q      <= 1'b0;
      last_eop_q      <= 1'b0;
      last_row_q      <= '0;
      prev_q          <= 1'b0;
      age_q           <= '0;
      prev_rows_q     <= '0;
      prev_parity_q   <= '0;
    end else begin
      if (start_i) begin
        prev_q        <= 1'b1;
        prev_rows_q   <= word_rows_i;
        prev_parity_q <= word_parity_i;
      end

      // Count from the first row of the last word
      if (start_i) begin
        age_q <= '0;
      end else if (int'(age_q) < SPACING_MAX) begin
        age_q <= age_q + 1'b1;
      end

      // Row that the selector's input stage holds in the next cycle
      last_cand_row_q <= cur_q && cur_cand_q;
      last_sop_q      <= cur_row_q == '0;
      last_eop_q      <= cur_row_q + 1'b1 == cur_rows_q;
      last_row_q      <= cur_row_q;

      // Stream the rows, the first one in the cycle after the verdict
      if (start_i) begin
        cur_cand_q <= word_cand_i;
        cur_q      <= 1'b1;
        cur_rows_q <= word_rows_i;
        cur_row_q  <= '0;
        cur_fill_q <= word_fill_i;
        cur_job_q  <= word_job_i;
      end else if (cur_q) begin
        cur_row_q <= cur_row_q + 1'b1;
        if (cur_row_q + 1'b1 == cur_rows_q) begin
          cur_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    p2_valid = cur_q;
    p2 = '0;
    p2.job = cur_job_q;
    p2.row = ROW_W'(cur_row_q);
    p2.sop = cur_row_q == '0;
    p2.eop = cur_row_q + 1'b1 == cur_rows_q;
    for (int l = 0; l < LANES; l++) begin
      p2.metric[l] = metric_i[l];
    end
  end

  // Words within the profile limits: 2 <= n - k <= PAR_LIMIT, k >= n - k, n = 4 * rows - fill
  `SEL_ASSUME(m_word_rows, !start_i || ((word_rows_i != '0) && (int'(word_rows_i) <= ROWS_LIMIT)))
  `SEL_ASSUME(m_word_parity,
              !start_i || ((int'(word_parity_i) >= 2) && (int'(word_parity_i) <= PAR_LIMIT)))
  `SEL_ASSUME(m_word_fill, !start_i || (int'(word_fill_i) < LANES))
  `SEL_ASSUME(m_word_verdict,
              !start_i || word_cand_i || word_ok_i || (word_reason_i != REASON_NONE))
  `SEL_ASSUME(
      m_word_code,
      !start_i || ({word_parity_i, 1'b0} + (PAR_W + 1)'(word_fill_i) <= (PAR_W + 1)'({word_rows_i, 2'b00})))

  // Fill lanes are hard zero, fully reliable and never erased, and other lanes have a real weak bit
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic fill;
    assign fill = cur_q && (cur_row_q == '0) && (l < int'(cur_fill_q));
    `SEL_ASSUME(m_fill_metric,
                !fill || ((metric_i[l].hard == '0) && (metric_i[l].reliability == '1)
                && !metric_i[l].erased))
    `SEL_ASSUME(m_weak_bit, int'(metric_i[l].weak_bit) < SYM_W)
  end

  // Start spacing of the hard decoder's stages, from the first pass-2 row of the word before,
  // with the Chien stage's length C = ceil(rows / 2) moved to the side that keeps the terms positive
  localparam int SPACE_W = ((AGE_W > ROW_W + 1) ? AGE_W : ROW_W + 1) + 3;

  typedef logic [SPACE_W-1:0] space_t;

  space_t gap;
  space_t rows;
  space_t chien;
  space_t parity;
  space_t prev_rows;
  space_t prev_chien;
  space_t prev_parity;
  space_t prev_hold;
  logic   spacing_ok;

  always_comb begin
    gap = space_t'(age_q) + 1'b1;
    rows = space_t'(word_rows_i);
    chien = space_t'((word_rows_i + 1'b1) >> 1);
    parity = space_t'(word_parity_i);
    prev_rows = space_t'(prev_rows_q);
    prev_chien = space_t'((prev_rows_q + 1'b1) >> 1);
    prev_parity = space_t'(prev_parity_q);
    prev_hold = (prev_chien > space_t'(4)) ? prev_chien : space_t'(4);
    spacing_ok  = (prev_rows <= gap) && (prev_hold + chien <= gap + prev_chien)
        && (parity + chien <= gap + prev_chien)
        && (rows + parity + chien <= gap + prev_parity + prev_chien);
  end

  `SEL_ASSUME(m_spacing, !start_i || !prev_q || spacing_ok)

  // -------------------------------------------------------------------------
  // Scheduler: a decision per candidate in verdict order, 2 to 8 cycles after its verdict

  logic         [  OPEN_W-1:0]               open_count_q;
  logic         [OPEN_MAX-1:0][DECIDE_W-1:0] open_age_q;
  brc_job_tag_t [OPEN_MAX-1:0]               open_job_q;
  logic         [OPEN_MAX-1:0][   PAR_W-1:0] open_parity_q;
  logic         [OPEN_MAX-1:0][     N_W-1:0] open_n_q;
  entry_e       [ ENTRIES-1:0]               entry_q;
  brc_job_tag_t [ ENTRIES-1:0]               entry_job_q;
  logic         [ ENTRIES-1:0][   PAR_W-1:0] entry_parity_q;

  always_comb begin
    admit_valid = admit_valid_i;
    admit = '0;
    admit.admitted = admit_admitted_i;
    admit.info.job = open_job_q[0];
    admit.info.rec = admit_rec_i;
    admit.info.n = open_n_q[0];
    admit.info.parity = open_parity_q[0];
    admit.info.eta_job = admit_eta_i;
  end

  `SEL_ASSUME(m_admit_open,
              !admit_valid_i || ((open_count_q != '0) && (int'(open_age_q[0]) >= DECIDE_MIN)))
  `SEL_ASSUME(m_admit_due,
              (open_count_q == '0) || (int'(open_age_q[0]) < DECIDE_MAX) || admit_valid_i)
  `SEL_ASSUME(
      m_admit_entry,
      !(admit_valid_i && admit_admitted_i) || ((int'(admit_rec_i) < ENTRIES) && (entry_q[ENTRY_W'(admit_rec_i)] == ENTRY_FREE)))
  `SEL_ASSUME(m_admit_eta, int'(admit_eta_i) <= ETA_MAX)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q  <= '0;
      open_age_q    <= '0;
      open_job_q    <= '0;
      open_parity_q <= '0;
      open_n_q      <= '0;
    end else begin
      logic [OPEN_W-1:0] count;
      count = open_count_q;
      for (int i = 0; i < OPEN_MAX; i++) begin
        if (int'(open_age_q[i]) < DECIDE_MAX) begin
          open_age_q[i] <= open_age_q[i] + 1'b1;
        end
      end
      if (admit_valid_i) begin
        for (int i = 0; i + 1 < OPEN_MAX; i++) begin
          open_age_q[i]    <= (int'(open_age_q[i+1]) < DECIDE_MAX) ? open_age_q[i+1] + 1'b1
              : open_age_q[i+1];
          open_job_q[i] <= open_job_q[i+1];
          open_parity_q[i] <= open_parity_q[i+1];
          open_n_q[i] <= open_n_q[i+1];
        end
        count = count - 1'b1;
      end
      if (verdict_cand) begin
        open_age_q[count]    <= DECIDE_W'(1);
        open_job_q[count]    <= word_job_i;
        open_parity_q[count] <= word_parity_i;
        open_n_q[count]      <= N_W'({word_rows_i, 2'b00}) - N_W'(word_fill_i);
        count = count + 1'b1;
      end
      open_count_q <= count;
    end
  end

  `SEL_ASSUME(m_open_room, !verdict_cand || (int'(open_count_q) < OPEN_MAX) || admit_valid_i)

  // Record entries: taken at admission, readable once the record is done, freed when the job ends
  logic [ENTRIES-1:0] entry_abort;
  logic [ENTRIES-1:0] entry_done;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_abort[e] = abort_valid_i && (abort_job_i == entry_job_q[e])
          && ((entry_q[e] == ENTRY_WRITING) || (entry_q[e] == ENTRY_DONE));
      entry_done[e] = rec_done_valid && (rec_done_job == entry_job_q[e])
          && (entry_q[e] == ENTRY_WRITING);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q        <= {ENTRIES{ENTRY_FREE}};
      entry_job_q    <= '0;
      entry_parity_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (entry_abort[e]) begin
          entry_q[e] <= ENTRY_DEAD;
        end else if (entry_done[e]) begin
          entry_q[e] <= ENTRY_DONE;
        end else if (free_i[e] && ((entry_q[e] == ENTRY_DONE) || (entry_q[e] == ENTRY_DEAD))) begin
          entry_q[e] <= ENTRY_FREE;
        end
        if (admit_valid_i && admit_admitted_i && (int'(admit_rec_i) == e)) begin
          entry_q[e]        <= ENTRY_WRITING;
          entry_job_q[e]    <= open_job_q[0];
          entry_parity_q[e] <= open_parity_q[0];
        end
      end
    end
  end

  // Aborts name an admitted job that is still open
  `SEL_ASSUME(m_abort_job, !abort_valid_i || (|entry_abort))

  // Reads name a done record and one of its rows
  for (genvar port = 0; port < 2; port++) begin : g_read
    `SEL_ASSUME(m_read_done,
                !rd_valid_i[port] || ((int'(rd_i[port].entry) < ENTRIES)
                && (entry_q[ENTRY_W'(rd_i[port].entry)] == ENTRY_DONE)
                && (rd_i[port].row < REC_ROW_W'(entry_parity_q[ENTRY_W'(rd_i[port].entry)]))))
  end

  // A new word's tag names no job still held by the selector, the scheduler or the checker
  logic tag_taken;

  always_comb begin
    tag_taken = 1'b0;
    for (int c = 0; c < brc_sel_pkg::SEL_CANDS; c++) begin
      if (u_dut.cand_valid_q[c] && (u_dut.cand_job_q[c] == word_job_i)) begin
        tag_taken = 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if ((entry_q[e] != ENTRY_FREE) && (entry_job_q[e] == word_job_i)) begin
        tag_taken = 1'b1;
      end
    end
    if (following && (following_job == word_job_i)) begin
      tag_taken = 1'b1;
    end
    if (cur_q && (cur_job_q == word_job_i)) begin
      tag_taken = 1'b1;
    end
    for (int i = 0; i < OPEN_MAX; i++) begin
      if ((int'(open_count_q) > i) && (open_job_q[i] == word_job_i)) begin
        tag_taken = 1'b1;
      end
    end
  end

  `SEL_ASSUME(m_tag_unique, !start_i || !tag_taken)

  // -------------------------------------------------------------------------
  // Candidate shadow, by the selector's queue slot

  localparam int CANDS = brc_sel_pkg::SEL_CANDS;
  localparam int CAND_W = brc_sel_pkg::SEL_CAND_W;
  localparam int STAGES = brc_sel_pkg::SEL_STAGES;

  function automatic logic [brc_sel_pkg::SEL_STAGE_W-1:0] stage_slot(
      input logic [brc_sel_pkg::SEL_STAGE_W-1:0] head, input int k);
    logic [brc_sel_pkg::SEL_STAGE_W:0] sum;
    sum = (brc_sel_pkg::SEL_STAGE_W + 1)'(head) + (brc_sel_pkg::SEL_STAGE_W + 1)'(k);
    if (sum >= (brc_sel_pkg::SEL_STAGE_W + 1)'(STAGES)) begin
      sum = sum - (brc_sel_pkg::SEL_STAGE_W + 1)'(STAGES);
    end
    return brc_sel_pkg::SEL_STAGE_W'(sum);
  endfunction

  logic [CANDS-1:0][  ROW_W:0] slot_rows_q;
  logic [CANDS-1:0][PAR_W-1:0] slot_parity_q;
  logic [CANDS-1:0][AGE_W-1:0] slot_age_q;
  logic [CANDS-1:0][  N_W-1:0] slot_n_q;

  // Keep each candidate's shape and the cycles since its verdict
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < CANDS; c++) begin
      if (slot_age_q[c] != '1) begin
        slot_age_q[c] <= slot_age_q[c] + 1'b1;
      end
    end
    if (verdict_cand) begin
      slot_rows_q[u_dut.tail_idx]   <= word_rows_i;
      slot_parity_q[u_dut.tail_idx] <= word_parity_i;
      slot_age_q[u_dut.tail_idx]    <= AGE_W'(1);
      slot_n_q[u_dut.tail_idx]      <= N_W'({word_rows_i, 2'b00}) - N_W'(word_fill_i);
    end
  end

  // -------------------------------------------------------------------------
  // Invariants for the induction

`ifdef FORMAL
  logic [  CAND_W:0]             cand_count;
  logic [  CAND_W:0]             cand_decided;
  logic [  CAND_W:0]             cand_sorted;
  logic [ CANDS-1:0]             slot_in;
  logic [ CANDS-1:0][CAND_W-1:0] slot_off;
  logic [ CANDS-1:0]             slot_staged;
  logic [ CANDS-1:0]             slot_in_s0;
  logic [ CANDS-1:0][       1:0] slot_places;
  logic [  CAND_W:0]             phys_count;
  logic [CAND_W-1:0]             sort_slot;
  logic [CAND_W-1:0]             last_slot;
  logic [CAND_W-1:0]             pending_want;
  logic [ CANDS-1:0][ PAR_W-1:0] slot_limit;

  assign cand_count   = u_dut.tail_q - u_dut.head_q;
  assign cand_decided = u_dut.decide_q - u_dut.head_q;
  assign cand_sorted  = u_dut.sort_q - u_dut.head_q;
  assign sort_slot    = u_dut.sort_idx;
  assign last_slot    = u_dut.sort_idx - 1'b1;

  // Slot offsets from the head, the stage contents and the array's owner
  always_comb begin
    phys_count = '0;
    for (int c = 0; c < CANDS; c++) begin
      slot_off[c] = CAND_W'(c) - u_dut.head_idx;
      slot_in[c] = (CAND_W + 1)'(slot_off[c]) < cand_count;
      slot_staged[c] = 1'b0;
      for (int k = 0; k < STAGES; k++) begin
        if ((k < int'(u_dut.u_hold.count_q)) && (u_dut.u_hold.stage_idx_q[stage_slot(
                u_dut.u_hold.head_q, k
            )] == CAND_W'(c))) begin
          slot_staged[c] = 1'b1;
        end
      end
      slot_in_s0[c] = u_dut.s0_valid_q && u_dut.s0_eop_q && (u_dut.s0_idx_q == CAND_W'(c));
      slot_places[c] = 2'(u_dut.pending_q && (u_dut.pending_idx_q == CAND_W'(c)))
          + 2'(u_dut.u_hold.busy_q && (u_dut.u_hold.idx_q == CAND_W'(c))) + 2'(slot_staged[c])
          + 2'(u_dut.cand_done_q[c]);
      slot_limit[c] = ({slot_rows_q[c], 1'b0} > (ROW_W + 2)'(CAPACITY)) ? PAR_W'(CAPACITY)
          : PAR_W'({slot_rows_q[c], 1'b0});
      if (slot_in[c] && u_dut.cand_has_phys_q[c]) begin
        phys_count = phys_count + 1'b1;
      end
    end
    pending_want = u_dut.sort_idx - 1'b1 - CAND_W'(u_dut.s0_valid_q && u_dut.s0_eop_q);
  end

  // Queue pointers
  `SEL_INV(
      q_count,
      (int'(cand_count) <= CANDS) && (cand_decided <= cand_count) && (cand_sorted <= cand_count))

  for (genvar c = 0; c < CANDS; c++) begin : g_cand
    logic streamed;
    assign streamed = (CAND_W + 1)'(slot_off[c]) < cand_sorted;

    `SEL_INV(q_valid, u_dut.cand_valid_q[c] == slot_in[c])
    `SEL_INV(
        q_decided,
        !slot_in[c] || (u_dut.cand_decided_q[c] == ((CAND_W + 1)'(slot_off[c]) < cand_decided)))
    `SEL_INV(q_open,
             !slot_in[c] || u_dut.cand_decided_q[c]
             || (!u_dut.cand_admitted_q[c] && !u_dut.cand_aborted_q[c]))
    `SEL_INV(q_aborted, !(slot_in[c] && u_dut.cand_aborted_q[c]) || u_dut.cand_admitted_q[c])
    `SEL_INV(q_lost, !slot_in[c] || !u_dut.cand_lost_q[c])
    `SEL_INV(q_unsorted,
             !slot_in[c] || streamed || (!u_dut.cand_has_phys_q[c]
             && !u_dut.cand_done_q[c] && (slot_places[c] == '0)))
    `SEL_INV(q_rec,
             !(slot_in[c] && u_dut.cand_decided_q[c] && u_dut.cand_admitted_q[c])
             || (int'(u_dut.cand_rec_q[c]) < ENTRIES))
    `SEL_INV(
        q_parity,
        !(slot_in[c] && u_dut.cand_decided_q[c]) || (u_dut.cand_parity_q[c] == slot_parity_q[c]))
    `SEL_INV(q_shape,
             !slot_in[c] || ((slot_rows_q[c] != '0) && (int'(slot_rows_q[c]) <= ROWS_LIMIT)
             && (int'(slot_parity_q[c]) >= 2) && (int'(slot_parity_q[c]) <= PAR_LIMIT)
             && ({slot_parity_q[c], 1'b0} <= (PAR_W + 1)'({slot_rows_q[c], 2'b00}))
             && (slot_n_q[c] <= N_W'({slot_rows_q[c], 2'b00}))
             && (slot_n_q[c] + N_W'(LANES) > N_W'({slot_rows_q[c], 2'b00}))
             && (slot_n_q[c] >= N_W'({slot_parity_q[c], 1'b0}))))

    // Each sorted candidate is in exactly one place: array, writer, stage or done
    `SEL_INV(q_place, !slot_in[c] || !streamed || (slot_places[c] == (slot_in_s0[c] ? 2'd0 : 2'd1)))
    `SEL_INV(q_phys,
             !(slot_in[c] && u_dut.cand_has_phys_q[c]) || u_dut.cand_done_q[c]
             || (u_dut.u_hold.busy_q && (u_dut.u_hold.idx_q == CAND_W'(c))))
    `SEL_INV(q_dropped,
             !(slot_in[c] && u_dut.cand_done_q[c] && !u_dut.cand_has_phys_q[c])
             || (u_dut.cand_decided_q[c] && (!u_dut.cand_admitted_q[c] || u_dut.cand_aborted_q[c])))
    `SEL_INV(
        q_phys_free,
        !(slot_in[c] && u_dut.cand_has_phys_q[c]) || !u_dut.u_store.free_q[u_dut.cand_phys_q[c]])

    for (genvar e = 0; e < ENTRIES; e++) begin : g_map
      `SEL_INV(q_phys_unmapped,
               !(slot_in[c] && u_dut.cand_has_phys_q[c])
               || (u_dut.u_store.map_q[e] != u_dut.cand_phys_q[c]))
      `SEL_INV(q_entry_tag,
               !(slot_in[c] && (entry_q[e] != ENTRY_FREE)
               && (entry_job_q[e] == u_dut.cand_job_q[c])) || (u_dut.cand_decided_q[c]
               && u_dut.cand_admitted_q[c] && (int'(u_dut.cand_rec_q[c]) == e)))
    end

    for (genvar d = c + 1; d < CANDS; d++) begin : g_pair
      `SEL_INV(q_job_unique,
               !(slot_in[c] && slot_in[d]) || (u_dut.cand_job_q[c] != u_dut.cand_job_q[d]))
      `SEL_INV(q_phys_unique,
               !(slot_in[c] && slot_in[d] && u_dut.cand_has_phys_q[c]
               && u_dut.cand_has_phys_q[d]) || (u_dut.cand_phys_q[c] != u_dut.cand_phys_q[d]))
    end

    // An admitted job that is still open holds its entry
    `SEL_INV(
        q_done_gone,
        !(slot_in[c] && u_dut.rec_done_valid_q) || (u_dut.cand_job_q[c] != u_dut.rec_done_job_q))
    `SEL_INV(q_entry,
             !(slot_in[c] && u_dut.cand_decided_q[c] && u_dut.cand_admitted_q[c]
             && !u_dut.cand_aborted_q[c]) || ((entry_q[ENTRY_W'(u_dut.cand_rec_q[c])] == ENTRY_WRITING)
             && (entry_job_q[ENTRY_W'(u_dut.cand_rec_q[c])] == u_dut.cand_job_q[c])))
  end

  `SEL_INV(q_spares, int'(u_dut.u_store.out_q) == int'(phys_count))
  for (genvar e = 0; e < ENTRIES; e++) begin : g_map_range
    `SEL_INV(q_map_range, int'(u_dut.u_store.map_q[e]) < ENTRIES + brc_sel_pkg::SEL_SPARES)
  end

  // Rows in flight
  `SEL_INV(
      r_prev,
      !prev_q || ((prev_rows_q != '0) && (int'(prev_rows_q) <= ROWS_LIMIT) && (int'(prev_parity_q) >= 2) && (int'(prev_parity_q) <= PAR_LIMIT) && (int'(age_q) <= SPACING_MAX)))
  `SEL_INV(r_cur, (cand_count - cand_sorted) == (CAND_W + 1)'(cur_q && cur_cand_q))
  `SEL_INV(
      r_cur_job,
      !(cur_q && cur_cand_q) || ((u_dut.cand_job_q[sort_slot] == cur_job_q) && (slot_rows_q[sort_slot] == cur_rows_q) && (slot_n_q[sort_slot] == N_W'({cur_rows_q, 2'b00}) - N_W'(cur_fill_q))))
  `SEL_INV(
      r_s0_last,
      !(u_dut.s0_valid_q && u_dut.s0_eop_q) || ((ROW_W + 1)'(u_dut.s0_row_q) + 1'b1 == slot_rows_q[u_dut.s0_idx_q]))
  `SEL_INV(
      r_cur_row,
      !cur_q || ((cur_rows_q != '0) && (int'(cur_rows_q) <= ROWS_LIMIT) && (cur_row_q < cur_rows_q) && (int'(cur_fill_q) < LANES)))
  `SEL_INV(r_in_word, u_dut.in_word_q == (cur_q && cur_cand_q && (cur_row_q != '0)))
  `SEL_INV(r_s0, u_dut.s0_valid_q == last_cand_row_q)
  `SEL_INV(
      r_s0_row,
      !u_dut.s0_valid_q || ((u_dut.s0_sop_q == last_sop_q) && (u_dut.s0_eop_q == last_eop_q) && (u_dut.s0_row_q == ROW_W'(last_row_q))))
  `SEL_INV(r_s0_sop, !u_dut.s0_valid_q || (u_dut.s0_sop_q == (u_dut.s0_row_q == '0)))
  `SEL_INV(r_s0_idx,
           !u_dut.s0_valid_q || (u_dut.s0_idx_q == (u_dut.s0_eop_q ? last_slot : sort_slot)))
  `SEL_INV(r_active, u_dut.active_q == (u_dut.s0_valid_q && !u_dut.s0_sop_q))
  for (genvar i = 0; i < CAPACITY; i++) begin : g_array_rows
    `SEL_INV(r_array_rows,
             !(u_dut.s0_valid_q && !u_dut.s0_sop_q && u_dut.array_valid[i])
             || (u_dut.array_entry[i].row < u_dut.s0_row_q))
  end
  `SEL_INV(
      r_pending,
      !u_dut.pending_q || ((u_dut.pending_idx_q == pending_want) && slot_in[u_dut.pending_idx_q] && (u_dut.last_row_q == ROW_W'(slot_rows_q[u_dut.pending_idx_q] - 1'b1))))

  // Writer and its queue
  `SEL_INV(
      h_busy,
      !u_dut.u_hold.busy_q || (slot_in[u_dut.u_hold.idx_q] && u_dut.cand_has_phys_q[u_dut.u_hold.idx_q] && (u_dut.u_hold.phys_q == u_dut.cand_phys_q[u_dut.u_hold.idx_q]) && (u_dut.u_hold.limit_q == slot_limit[u_dut.u_hold.idx_q]) && (REC_ROW_W'(u_dut.u_hold.row_q) < REC_ROW_W'(u_dut.u_hold.limit_q))))
  `SEL_INV(h_count, int'(u_dut.u_hold.count_q) <= STAGES)
  `SEL_INV(h_tail, u_dut.u_hold.tail_q == stage_slot(
           u_dut.u_hold.head_q, int'(u_dut.u_hold.count_q)))

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    logic                                used;
    logic [brc_sel_pkg::SEL_STAGE_W-1:0] slot;
    logic [                  CAND_W-1:0] idx;
    assign used = k < int'(u_dut.u_hold.count_q);
    assign slot = stage_slot(u_dut.u_hold.head_q, k);
    assign idx  = u_dut.u_hold.stage_idx_q[slot];

    `SEL_INV(h_stage,
             !used || (slot_in[idx] && !u_dut.cand_has_phys_q[idx]
             && (u_dut.u_hold.stage_limit_q[slot] == slot_limit[idx])))

    // Older records sit nearer the writer
    `SEL_INV(h_stage_after_busy,
             !(used && u_dut.u_hold.busy_q) || (slot_off[u_dut.u_hold.idx_q] < slot_off[idx]))
    `SEL_INV(h_stage_before_pending,
             !(used && u_dut.pending_q) || (slot_off[idx] < slot_off[u_dut.pending_idx_q]))
    if (k + 1 < STAGES) begin : g_next
      logic [brc_sel_pkg::SEL_STAGE_W-1:0] next_slot;
      assign next_slot = stage_slot(u_dut.u_hold.head_q, k + 1);
      `SEL_INV(h_stage_order,
               !(k + 1 < int'(u_dut.u_hold.count_q))
               || (slot_off[idx] < slot_off[u_dut.u_hold.stage_idx_q[next_slot]]))
    end
  end

  `SEL_INV(
      h_busy_before_pending,
      !(u_dut.u_hold.busy_q && u_dut.pending_q) || (slot_off[u_dut.u_hold.idx_q] < slot_off[u_dut.pending_idx_q]))

  // Decisions still owed, in verdict order
  `SEL_INV(
      o_count,
      (int'(open_count_q) <= OPEN_MAX) && ((CAND_W + 1)'(open_count_q) == cand_count - cand_decided))
  for (genvar i = 0; i < OPEN_MAX; i++) begin : g_open
    logic [CAND_W-1:0] slot;
    assign slot = u_dut.decide_idx + CAND_W'(i);
    `SEL_INV(o_job,
             !(i < int'(open_count_q)) || ((open_job_q[i] == u_dut.cand_job_q[slot])
             && (open_parity_q[i] == slot_parity_q[slot]) && (open_n_q[i] == slot_n_q[slot])
             && (open_n_q[i] + N_W'(LANES) > N_W'({slot_rows_q[slot], 2'b00}))
             && (open_n_q[i] <= N_W'({slot_rows_q[slot], 2'b00}))
             && (open_n_q[i] >= N_W'({open_parity_q[i], 1'b0}))))
  end

  // Entries
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic owned;
    always_comb begin
      owned = u_dut.rec_done_valid_q && (u_dut.rec_done_job_q == entry_job_q[e]);
      for (int c = 0; c < CANDS; c++) begin
        if (slot_in[c] && u_dut.cand_decided_q[c] && u_dut.cand_admitted_q[c]
            && !u_dut.cand_aborted_q[c] && (int'(u_dut.cand_rec_q[c]) == e)
            && (u_dut.cand_job_q[c] == entry_job_q[e])) begin
          owned = 1'b1;
        end
      end
    end
    `SEL_INV(e_writing, (entry_q[e] != ENTRY_WRITING) || owned)
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      `SEL_INV(e_job_unique,
               (entry_q[e] == ENTRY_FREE) || (entry_q[f] == ENTRY_FREE)
               || (entry_job_q[e] != entry_job_q[f]))
    end
  end

  `SEL_INV(e_done, !u_dut.rec_done_valid_q || (|entry_done))

  // Followed word against the selector's candidate, with the checker's state codes
  localparam logic [1:0] TRACK_ROWS = 2'd1;
  localparam logic [1:0] TRACK_WAIT = 2'd2;
  localparam logic [1:0] TRACK_DONE = 2'd3;

  logic              track_in;
  logic [CAND_W-1:0] track_slot;

  always_comb begin
    track_in   = 1'b0;
    track_slot = '0;
    for (int c = 0; c < CANDS; c++) begin
      if (slot_in[c] && (u_dut.cand_job_q[c] == u_check.job_q)) begin
        track_in   = 1'b1;
        track_slot = CAND_W'(c);
      end
    end
  end

  `SEL_INV(
      t_rows,
      (u_check.state_q == TRACK_ROWS) == (following && cur_q && cur_cand_q && (cur_job_q == u_check.job_q)))
  `SEL_INV(t_rows_slot, (u_check.state_q != TRACK_ROWS) || (track_in && (track_slot == sort_slot)))
  `SEL_INV(
      t_wait,
      (u_check.state_q != TRACK_WAIT) || (track_in ? ((CAND_W + 1)'(slot_off[track_slot]) < cand_sorted) : ((u_dut.rec_done_valid_q && (u_dut.rec_done_job_q == u_check.job_q)) || (u_check.decided_q && (!u_check.admitted_q || u_check.aborted_q)))))
  `SEL_INV(
      t_done,
      (u_check.state_q != TRACK_DONE) || (!track_in && u_check.decided_q && u_check.admitted_q))
  `SEL_INV(
      t_done_entry,
      (u_check.state_q != TRACK_DONE) || ((int'(u_check.entry_q) < ENTRIES) && ((entry_q[ENTRY_W'(u_check.entry_q)] == ENTRY_FREE) || ((entry_job_q[ENTRY_W'(u_check.entry_q)] == u_check.job_q) && (entry_parity_q[ENTRY_W'(u_check.entry_q)] == u_check.parity_q) && (entry_q[ENTRY_W'(u_check.entry_q)] != ENTRY_WRITING)))))
  `SEL_INV(
      t_wait_entry,
      !(((u_check.state_q == TRACK_WAIT) || (u_check.state_q == TRACK_ROWS)) && u_check.decided_q && u_check.admitted_q && !u_check.aborted_q) || ((int'(u_check.entry_q) < ENTRIES) && (entry_q[ENTRY_W'(u_check.entry_q)] == ENTRY_WRITING) && (entry_job_q[ENTRY_W'(u_check.entry_q)] == u_check.job_q) && (entry_parity_q[ENTRY_W'(u_check.entry_q)] == u_check.parity_q)))
  `SEL_INV(
      t_flags,
      !(following && track_in) || ((u_check.decided_q == u_dut.cand_decided_q[track_slot]) && (u_check.aborted_q == u_dut.cand_aborted_q[track_slot]) && (!u_check.decided_q || ((u_check.admitted_q == u_dut.cand_admitted_q[track_slot]) && (u_check.entry_q == u_dut.cand_rec_q[track_slot]) && (u_check.parity_q == u_dut.cand_parity_q[track_slot])))))
  `SEL_INV(
      t_done_job,
      !(following && u_dut.rec_done_valid_q && (u_dut.rec_done_job_q == u_check.job_q)) || ((u_check.state_q == TRACK_WAIT) && u_check.decided_q && u_check.admitted_q && !u_check.aborted_q))
  `SEL_INV(t_s0_age, !(following && track_in && slot_in_s0[track_slot]) || (u_check.age_q == '0))

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_parity
    `SEL_INV(e_parity,
             (entry_q[e] == ENTRY_FREE) || ((int'(entry_parity_q[e]) >= 2)
             && (int'(entry_parity_q[e]) <= PAR_LIMIT)))
  end

  // Timing at the small sizes, where words start every 4 cycles and a record takes one write
  if ((ROWS_LIMIT <= 2) && (CAPACITY <= 2 * LANES)) begin : g_small
    for (genvar i = 0; i < OPEN_MAX; i++) begin : g_open_age
      `SEL_INV(s_open_age,
               !(i < int'(open_count_q))
               || (AGE_W'(open_age_q[i]) == slot_age_q[u_dut.decide_idx + CAND_W'(i)]))
    end

    for (genvar c = 0; c < CANDS; c++) begin : g_cand
      logic [ AGE_W-1:0] age;
      logic [ AGE_W-1:0] rows;
      logic [CAND_W-1:0] next;
      assign age  = slot_age_q[c];
      assign rows = AGE_W'(slot_rows_q[c]);
      assign next = CAND_W'(c) + 1'b1;

      `SEL_INV(s_age, !slot_in[c] || ((age != '0) && (int'(age) <= 9)))
      `SEL_INV(s_age_gap,
               !(slot_in[c] && slot_in[next] && (slot_off[next] != '0))
               || (age >= slot_age_q[next] + AGE_W'(4)))
      `SEL_INV(s_open, !slot_in[c] || u_dut.cand_decided_q[c] || (int'(age) <= 8))
      `SEL_INV(s_rows,
               !(slot_in[c] && (CAND_W'(c) == sort_slot) && cur_q && cur_cand_q)
               || (age == AGE_W'(cur_row_q) + 1'b1))
      `SEL_INV(s_s0, !(slot_in[c] && slot_in_s0[c]) || (age == rows + 1'b1))
      `SEL_INV(s_pending,
               !(slot_in[c] && u_dut.pending_q && (u_dut.pending_idx_q == CAND_W'(c)))
               || (age == rows + AGE_W'(2)))
      `SEL_INV(s_busy,
               !(slot_in[c] && u_dut.u_hold.busy_q && (u_dut.u_hold.idx_q == CAND_W'(c)))
               || (age == rows + AGE_W'(3)))
      `SEL_INV(s_done,
               !(slot_in[c] && (u_dut.cand_done_q[c] || u_dut.cand_has_phys_q[c]))
               || (age >= rows + AGE_W'(3)))
      `SEL_INV(s_wait,
               !(following && track_in && (track_slot == CAND_W'(c))
               && (u_check.state_q == TRACK_WAIT))
               || (8'(u_check.age_q) + 8'(rows) + 8'd1 == 8'(age)))
    end

    `SEL_INV(s_stage_empty, u_dut.u_hold.count_q == '0)
    `SEL_INV(
        s_s0_row,
        !u_dut.s0_valid_q || (slot_age_q[u_dut.s0_idx_q] == AGE_W'(u_dut.s0_row_q) + AGE_W'(2)))
    `SEL_INV(s_newest,
             (cand_count == '0) || (prev_q && (slot_age_q[u_dut.tail_idx-1'b1] >= age_q + 1'b1)))

    // Data of the followed word, wherever the selector holds it
    if (CHECK_DATA) begin : g_data
      localparam int SYMBOLS = ROWS_LIMIT * LANES;
      localparam int RANK_W = $clog2(SYMBOLS + 1);
      localparam sym_t POLY_LOW = sym_t'(10'h009);

      typedef struct packed {
        sym_t                 hard;
        logic [LLR_MAG_W-1:0] reliability;
        logic [BIT_IDX_W-1:0] weak_bit;
        logic                 erased;
      } symbol_t;

      function automatic sym_t times_alpha_pow(input sym_t x, input int e);
        sym_t y;
        y = x;
        for (int i = 0; i < e; i++) begin
          y = {y[SYM_W-2:0], 1'b0} ^ (y[SYM_W-1] ? POLY_LOW : '0);
        end
        return y;
      endfunction

      function automatic logic ahead(input symbol_t a, input int arrival_a, input symbol_t b,
                                     input int arrival_b);
        if (a.erased != b.erased) begin
          return a.erased;
        end
        if (a.reliability != b.reliability) begin
          return a.reliability < b.reliability;
        end
        return arrival_a > arrival_b;
      endfunction

      symbol_t [ SYMBOLS-1:0]                          symbol;
      logic    [ROWS_LIMIT:1][SYMBOLS-1:0][RANK_W-1:0] rank;
      sym_t    [CAPACITY-1:0]                          syn_ref;
      logic    [  PHYS_W-1:0]                          track_phys_q;
      logic                                            own_s0;
      logic                                            own_pending;
      logic    [     ROW_W:0]                          own_rows;
      logic    [     ROW_W:0]                          word_rows;
      logic                                            written;
      logic    [  PHYS_W-1:0]                          written_phys;
      logic    [   PAR_W-1:0]                          written_rows;

      assign symbol  = u_check.g_data.symbol_q;
      assign syn_ref = u_check.g_data.syn_q;

      // Rank of each symbol among the first 4m arrivals
      always_comb begin
        for (int m = 1; m <= ROWS_LIMIT; m++) begin
          for (int a = 0; a < SYMBOLS; a++) begin
            rank[m][a] = '0;
            for (int b = 0; b < m * LANES; b++) begin
              if ((b != a) && ahead(symbol[b], b, symbol[a], a)) begin
                rank[m][a] = rank[m][a] + 1'b1;
              end
            end
          end
        end
      end

      // Physical copy of the followed record
      always_ff @(posedge clk_i) begin
        if (following && track_in && u_dut.hold_start && (u_dut.hold_start_idx == track_slot)) begin
          track_phys_q <= u_dut.alloc_phys;
        end
      end

      assign own_s0 = following && track_in && u_dut.s0_valid_q && (u_dut.s0_idx_q == track_slot);
      assign own_pending = following && track_in && u_dut.pending_q
          && (u_dut.pending_idx_q == track_slot);
      assign own_rows = own_pending ? slot_rows_q[track_slot] : (ROW_W + 1)'(u_dut.s0_row_q);
      assign word_rows = u_check.rows_q;

      // Sorted array of any word: a valid prefix in selection order, one entry per symbol so far
      logic [ROW_W:0] array_rows;
      assign array_rows = u_dut.pending_q ? (ROW_W + 1)'(u_dut.last_row_q) + 1'b1
          : (ROW_W + 1)'(u_dut.s0_row_q);

      for (genvar i = 0; i < CAPACITY; i++) begin : g_any_array
        `SEL_INV(d_array_fill,
                 !(u_dut.pending_q || (u_dut.s0_valid_q && !u_dut.s0_sop_q))
                 || (u_dut.array_valid[i] == (i < int'(array_rows) * LANES)))
        if (i + 1 < CAPACITY) begin : g_next
          `SEL_INV(d_array_order,
                   !u_dut.array_valid[i+1] || (u_dut.array_valid[i]
                   && ((u_dut.array_key[i] < u_dut.array_key[i+1])
                   || ((u_dut.array_key[i] == u_dut.array_key[i+1])
                   && ({u_dut.array_entry[i].row, u_dut.array_entry[i].lane}
                   > {u_dut.array_entry[i+1].row, u_dut.array_entry[i+1].lane})))))
        end
      end

      // Input stage row
      for (genvar l = 0; l < LANES; l++) begin : g_s0_lane
        symbol_t held;
        assign held = symbol[int'(u_dut.s0_row_q)*LANES+l];
        `SEL_INV(d_s0,
                 !own_s0 || ((u_dut.s0_metric_q[l].hard == held.hard)
                 && (u_dut.s0_metric_q[l].reliability == held.reliability)
                 && (u_dut.s0_metric_q[l].weak_bit == held.weak_bit)
                 && (u_dut.s0_metric_q[l].erased == held.erased)))
      end

      // Sorted array: entry i is the symbol with i symbols ahead of it so far
      for (genvar i = 0; i < CAPACITY; i++) begin : g_array
        int      arrival;
        symbol_t held;
        logic    owned;
        assign owned   = (own_s0 || own_pending) && (own_rows != '0);
        assign arrival = int'(u_dut.array_entry[i].row) * LANES + int'(u_dut.array_entry[i].lane);
        assign held    = symbol[arrival];
        `SEL_INV(d_array_count, !owned || (u_dut.array_valid[i] == (i < int'(own_rows) * LANES)))
        `SEL_INV(d_array,
                 !(owned && u_dut.array_valid[i]) || ((arrival < int'(own_rows) * LANES)
                 && (int'(rank[own_rows][arrival]) == i)
                 && (u_dut.array_key[i] == {!held.erased, held.reliability})
                 && (u_dut.array_entry[i].hard == held.hard)
                 && (u_dut.array_entry[i].second == (held.hard ^ (sym_t'(1) << held.weak_bit)))))
      end

      // Syndromes so far, the input stage row still to come
      always_comb begin
        sym_t [CAPACITY-1:0] folded;
        for (int j = 1; j <= CAPACITY; j++) begin
          sym_t s;
          s = (u_dut.s0_row_q == '0) ? '0 : u_dut.syn[j-1];
          for (int l = 0; l < LANES; l++) begin
            s = times_alpha_pow(s, j) ^ u_dut.s0_metric_q[l].hard;
          end
          folded[j-1] = s;
        end
        d_syn_s0 : assert (!(rst_ni && own_s0) || (folded == syn_ref));
      end

      `SEL_INV(d_syn_pending, !own_pending || (u_dut.syn == syn_ref))

      // Code shape of the followed word, and its fill symbols
      logic [N_W-1:0] track_n;
      logic           rows_seen;
      assign track_n = track_in ? slot_n_q[track_slot] : u_check.n_q;
      assign rows_seen = following && ((u_check.state_q == TRACK_WAIT)
          || (u_check.state_q == TRACK_DONE) || (cur_row_q != '0));

      `SEL_INV(d_shape,
               !(following && track_in) || ((slot_rows_q[track_slot] == u_check.rows_q)
               || (u_check.state_q == TRACK_ROWS)))
      `SEL_INV(d_decided_n,
               !(following && u_check.decided_q) || ((u_check.n_q == track_n)
               && ((u_check.state_q == TRACK_ROWS) || (u_check.n_q <= N_W'({u_check.rows_q, 2'b00})))
               && ((u_check.state_q == TRACK_ROWS)
               || (u_check.n_q + N_W'(LANES) > N_W'({u_check.rows_q, 2'b00})))
               && (u_check.n_q >= N_W'({u_check.parity_q, 1'b0}))
               && (int'(u_check.parity_q) >= 2) && (int'(u_check.parity_q) <= PAR_LIMIT)))
      `SEL_INV(d_track_rows,
               !following || (u_check.state_q == TRACK_ROWS)
               || ((u_check.rows_q != '0) && (int'(u_check.rows_q) <= ROWS_LIMIT)))
      for (genvar a = 0; a < LANES; a++) begin : g_fill
        `SEL_INV(d_fill,
                 !(rows_seen && (a + int'(track_n) < LANES * int'(u_check.state_q
                 == TRACK_ROWS ? cur_rows_q : u_check.rows_q))) || ((symbol[a].hard == '0)
                 && (symbol[a].reliability == '1) && !symbol[a].erased))
      end

      // Expected record row r, named by the position that it holds
      function automatic logic row_ok(
          input brc_soft_pkg::brc_rec_row_t data, input int r, input symbol_t [SYMBOLS-1:0] sym,
          input logic [SYMBOLS-1:0][RANK_W-1:0] ranks, input int total, input sym_t syndrome);
        int      arrival;
        symbol_t held;
        arrival = total - 1 - int'(data.unrel.pos);
        held = '0;
        for (int a = 0; a < SYMBOLS; a++) begin
          if (a == arrival) begin
            held = sym[a];
          end
        end
        return (int'(data.unrel.pos) < total) && (int'(ranks[arrival]) == r)
            && (data.unrel.hard == held.hard)
            && (data.unrel.second == (held.hard ^ (sym_t'(1) << held.weak_bit)))
            && (data.unrel.erased == held.erased) && (data.syndrome == syndrome);
      endfunction

      // Writer
      for (genvar i = 0; i < CAPACITY; i++) begin : g_writer
        brc_soft_pkg::brc_rec_row_t data;
        assign data.unrel    = u_dut.u_hold.unrel_q[i];
        assign data.syndrome = u_dut.u_hold.syn_q[i];
        `SEL_INV(d_writer,
                 !(following && track_in && u_dut.u_hold.busy_q
                 && (u_dut.u_hold.idx_q == track_slot)) || ((u_dut.u_hold.row_q == '0)
                 && row_ok(
                 data,
                 i,
                 symbol,
                 rank[slot_rows_q[track_slot]],
                 int'(slot_rows_q[track_slot]) * LANES,
                 syn_ref[i]
                 )))
      end

      // Store copy, written before the commit and renamed into the entry by it
      always_comb begin
        written      = 1'b0;
        written_phys = track_phys_q;
        written_rows = u_check.parity_q;
        if (following && track_in) begin
          written = u_dut.cand_has_phys_q[track_slot] && u_dut.cand_done_q[track_slot]
              && !(u_dut.cand_decided_q[track_slot] && (!u_dut.cand_admitted_q[track_slot]
              || u_dut.cand_aborted_q[track_slot]));
          written_rows = slot_parity_q[track_slot];
        end else if (following && ((u_check.state_q == TRACK_DONE)
                     || (u_dut.rec_done_valid_q && (u_dut.rec_done_job_q == u_check.job_q)))) begin
          written = 1'b1;
        end
      end

      `SEL_INV(d_phys,
               !(following && track_in && u_dut.cand_has_phys_q[track_slot])
               || (track_phys_q == u_dut.cand_phys_q[track_slot]))
      `SEL_INV(d_mapped,
               !(following && (written && !track_in))
               || (u_dut.u_store.map_q[ENTRY_W'(u_check.entry_q)] == track_phys_q))
      `SEL_INV(d_entry, !(following && !track_in && written) || (int'(u_check.entry_q) < ENTRIES))

      for (genvar port = 0; port < 2; port++) begin : g_port
        for (genvar r = 0; r < CAPACITY; r++) begin : g_row
          brc_soft_pkg::brc_rec_row_t data;
          assign data = u_dut.u_store.g_port[port].g_bank[r%LANES].u_ram.mem_q[int'(written_phys)
              *(CAPACITY/LANES)+r/LANES];
          `SEL_INV(d_store, !(written && (r < int'(written_rows))) || row_ok(
                   data, r, symbol, rank[word_rows], int'(word_rows) * LANES, syn_ref[r]))
        end

        // Read in flight
        logic                       [      1:0] bank;
        brc_soft_pkg::brc_rec_row_t [LANES-1:0] bank_data;
        brc_soft_pkg::brc_rec_row_t             data;
        for (genvar b = 0; b < LANES; b++) begin : g_bank
          assign bank_data[b] = u_dut.u_store.g_port[port].g_bank[b].u_ram.rd_data_q;
        end
        assign bank = u_check.g_data.check_row_q[port][1:0];
        assign data = bank_data[bank];
        `SEL_INV(d_read,
                 !u_check.g_data.check_q[port] || ((u_dut.u_store.rd_bank_q[port] == bank)
                 && row_ok(
                 data,
                 int'(u_check.g_data.check_row_q[port]),
                 symbol,
                 rank[word_rows],
                 int'(word_rows) * LANES,
                 syn_ref[u_check.g_data.check_row_q[port]]
                 )))
      end
    end
  end
`endif

  // -------------------------------------------------------------------------
  // Reachability

`ifdef FORMAL
  `SEL_COVER(c_refused_written,
             u_dut.commit && !u_dut.keep && u_dut.cand_has_phys_q[u_dut.head_idx])
  `SEL_COVER(c_abort_done,
             abort_valid_i && (entry_q[0] == ENTRY_DONE) && (abort_job_i == entry_job_q[0]))
  `SEL_COVER(c_spares_used, int'(u_dut.u_store.out_q) == brc_sel_pkg::SEL_SPARES)
  `SEL_COVER(c_word_spacing,
             verdict_cand && (cand_count != '0) && (slot_age_q[u_dut.tail_idx-1'b1] == AGE_W'(4)))
  `SEL_COVER(
      c_record_late,
      following && rec_done_valid && (rec_done_job == following_job) && (int'(u_check.age_q) >= 8))

  if (CHECK_DATA) begin : g_data_cover
    logic [1:0] checked;
    logic       tied;

    assign checked = u_check.checks_o;

    // Every symbol of a two-row word at one level, so that only the position orders them
    always_comb begin
      tied = (u_check.rows_q == (ROW_W + 1)'(2)) && (u_check.n_q == N_W'(2 * LANES));
      for (int a = 0; a < 2 * LANES; a++) begin
        if (u_check.g_data.symbol_q[a].erased || (u_check.g_data.symbol_q[a].reliability
            != u_check.g_data.symbol_q[0].reliability)) begin
          tied = 1'b0;
        end
      end
    end

    `SEL_COVER(c_record_checked, checked[0] && checked[1])
    `SEL_COVER(c_record_tied, checked[0] && tied)
    `SEL_COVER(
        c_record_erased,
        checked[0] && (u_check.g_data.rho != '0) && !u_check.g_data.g_port[0].data.unrel.erased)
  end
`endif

  // Start from reset, with every input idle while it is asserted
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      m_init_reset : assume (!rst_ni);
    end
    if (!rst_ni) begin
      m_reset_idle : assume (!start_i && !admit_valid_i && !abort_valid_i && (rd_valid_i == '0));
    end
  end
`endif

endmodule : brc_sel_formal
