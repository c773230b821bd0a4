// Unreliable-set selector

`include "brc_assert.svh"

module brc_sel
  import brc_pkg::*;
  import brc_sel_pkg::*;
#(
    parameter int REC_ENTRIES = 8,
    parameter int RD_PORTS    = 2,
    parameter int CAPACITY    = PAR_MAX,
    parameter int STAGE_ROWS  = SEL_STAGE_ROWS
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      verdict_valid_i,
    input  brc_verdict_t                              verdict_i,
    input  logic                                      p2_valid_i,
    // The LLRs of the rows are for combining
    /* verilator lint_off UNUSEDSIGNAL */
    input  brc_p2_beat_t                              p2_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      admit_valid_i,
    input  brc_soft_pkg::brc_admit_t                  admit_i,
    output logic                                      rec_done_valid_o,
    output brc_job_tag_t                              rec_done_job_o,
    input  logic                       [RD_PORTS-1:0] rec_rd_valid_i,
    input  brc_soft_pkg::brc_rec_rd_t  [RD_PORTS-1:0] rec_rd_i,
    output brc_soft_pkg::brc_rec_row_t [RD_PORTS-1:0] rec_rd_data_o,
    input  logic                                      abort_valid_i,
    input  brc_job_tag_t                              abort_job_i
);

  localparam int PHYS = REC_ENTRIES + SEL_SPARES;
  localparam int PHYS_W = $clog2(PHYS);
  localparam int PTR_W = SEL_CAND_W + 1;

  typedef logic [SEL_CAND_W-1:0] cand_idx_t;
  typedef logic [PTR_W-1:0] cand_ptr_t;
  typedef logic [PHYS_W-1:0] phys_t;
  typedef brc_soft_pkg::rec_idx_t rec_idx_t;
  typedef brc_soft_pkg::brc_unrel_t brc_unrel_t;
  typedef brc_soft_pkg::brc_rec_row_t brc_rec_row_t;
  localparam int REC_ROW_W = brc_soft_pkg::REC_ROW_W;

  if (REC_ENTRIES > brc_soft_pkg::REC_ENTRIES_MAX) begin : g_bad_entries
    $error("REC_ENTRIES must not exceed %0d", brc_soft_pkg::REC_ENTRIES_MAX);
  end

  // Candidate queue, verdict to record commit
  logic            [SEL_CANDS-1:0]            cand_valid_q;
  logic            [SEL_CANDS-1:0]            cand_valid_d;
  brc_job_tag_t    [SEL_CANDS-1:0]            cand_job_q;
  brc_job_tag_t    [SEL_CANDS-1:0]            cand_job_d;
  logic            [SEL_CANDS-1:0]            cand_decided_q;
  logic            [SEL_CANDS-1:0]            cand_decided_d;
  logic            [SEL_CANDS-1:0]            cand_admitted_q;
  logic            [SEL_CANDS-1:0]            cand_admitted_d;
  rec_idx_t        [SEL_CANDS-1:0]            cand_rec_q;
  rec_idx_t        [SEL_CANDS-1:0]            cand_rec_d;
  logic            [SEL_CANDS-1:0][PAR_W-1:0] cand_parity_q;
  logic            [SEL_CANDS-1:0][PAR_W-1:0] cand_parity_d;
  logic            [SEL_CANDS-1:0]            cand_aborted_q;
  logic            [SEL_CANDS-1:0]            cand_aborted_d;
  logic            [SEL_CANDS-1:0]            cand_lost_q;
  logic            [SEL_CANDS-1:0]            cand_lost_d;
  logic            [SEL_CANDS-1:0]            cand_done_q;
  logic            [SEL_CANDS-1:0]            cand_done_d;
  logic            [SEL_CANDS-1:0]            cand_has_phys_q;
  logic            [SEL_CANDS-1:0]            cand_has_phys_d;
  phys_t           [SEL_CANDS-1:0]            cand_phys_q;
  phys_t           [SEL_CANDS-1:0]            cand_phys_d;
  cand_ptr_t                                  head_q;
  cand_ptr_t                                  head_d;
  cand_ptr_t                                  tail_q;
  cand_ptr_t                                  tail_d;
  cand_ptr_t                                  decide_q;
  cand_ptr_t                                  decide_d;
  cand_ptr_t                                  sort_q;
  cand_ptr_t                                  sort_d;

  // Row input stage
  logic                                       in_word_q;
  logic                                       in_word_d;
  logic                                       s0_valid_q;
  logic                                       s0_sop_q;
  logic                                       s0_eop_q;
  logic            [    ROW_W-1:0]            s0_row_q;
  cand_idx_t                                  s0_idx_q;
  brc_sym_metric_t [    LANES-1:0]            s0_metric_q;

  // Merge stage and finished array
  logic                                       active_q;
  logic                                       active_d;
  logic                                       pending_q;
  logic                                       pending_d;
  cand_idx_t                                  pending_idx_q;
  cand_idx_t                                  pending_idx_d;
  logic            [    ROW_W-1:0]            last_row_q;
  logic            [    ROW_W-1:0]            last_row_d;
  logic                                       rec_done_valid_q;
  brc_job_tag_t                               rec_done_job_q;

  logic                                       verdict_cand;
  logic                                       cand_full;
  cand_idx_t                                  tail_idx;
  cand_idx_t                                  head_idx;
  cand_idx_t                                  decide_idx;
  cand_idx_t                                  sort_idx;
  logic                                       sort_avail;
  logic                                       row_match;
  sel_key_t        [    LANES-1:0]            lane_key;
  sel_entry_t      [    LANES-1:0]            lane_entry;
  sym_t            [    LANES-1:0]            row_hard;
  logic                                       accept;
  logic                                       take;
  logic            [ CAPACITY-1:0]            array_valid;
  sel_key_t        [ CAPACITY-1:0]            array_key;
  sel_entry_t      [ CAPACITY-1:0]            array_entry;
  sym_t            [ CAPACITY-1:0]            syn;
  logic                                       pend_drop;
  logic                                       load;
  logic                                       discard;
  logic                                       move;
  brc_unrel_t      [ CAPACITY-1:0]            load_unrel;
  logic            [    PAR_W-1:0]            load_limit;
  logic            [    ROW_W+1:0]            rows_twice;
  logic                                       alloc_ready;
  phys_t                                      alloc_phys;
  logic            [SEL_CANDS-1:0]            cand_drop;
  logic                                       hold_ready;
  logic                                       hold_start;
  cand_idx_t                                  hold_start_idx;
  logic                                       hold_busy;
  cand_idx_t                                  hold_busy_idx;
  logic                                       hold_done;
  cand_idx_t                                  hold_done_idx;
  logic                                       hold_skip;
  cand_idx_t                                  hold_skip_idx;
  logic            [SEL_BANKS-1:0]            wr_valid;
  phys_t                                      wr_phys;
  logic            [REC_ROW_W-1:0]            wr_row;
  brc_rec_row_t    [SEL_BANKS-1:0]            wr_data;
  logic                                       head_valid;
  logic                                       head_abort;
  logic                                       commit;
  logic                                       keep;

  assign tail_idx = tail_q[SEL_CAND_W-1:0];
  assign head_idx = head_q[SEL_CAND_W-1:0];
  assign decide_idx = decide_q[SEL_CAND_W-1:0];
  assign sort_idx = sort_q[SEL_CAND_W-1:0];

  // Candidate at its hard verdict
  assign verdict_cand = verdict_valid_i && !verdict_i.ok && (verdict_i.reason == REASON_NONE);
  assign cand_full = (tail_q[SEL_CAND_W-1:0] == head_q[SEL_CAND_W-1:0])
      && (tail_q[SEL_CAND_W] != head_q[SEL_CAND_W]);

  // Match pass-2 rows to the next candidate to stream
  assign sort_avail = sort_q != tail_q;
  assign row_match = p2_valid_i && sort_avail && (p2_i.job == cand_job_q[sort_idx]);

  always_comb begin
    in_word_d = in_word_q;
    sort_d    = sort_q;
    if (row_match) begin
      in_word_d = !p2_i.eop;
      if (p2_i.eop) begin
        sort_d = sort_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_word_q  <= 1'b0;
      s0_valid_q <= 1'b0;
      s0_sop_q   <= 1'b0;
      s0_eop_q   <= 1'b0;
      s0_row_q   <= '0;
      s0_idx_q   <= '0;
    end else begin
      in_word_q  <= in_word_d;
      s0_valid_q <= row_match;
      if (row_match) begin
        s0_sop_q <= p2_i.sop;
        s0_eop_q <= p2_i.eop;
        s0_row_q <= p2_i.row;
        s0_idx_q <= sort_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_match) begin
      s0_metric_q <= p2_i.metric;
    end
  end

  // Form the sort keys and entries of a row
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_key[l] = {!s0_metric_q[l].erased, s0_metric_q[l].reliability};
      lane_entry[l].row = s0_row_q;
      lane_entry[l].lane = LANE_W'(l);
      lane_entry[l].hard = s0_metric_q[l].hard;
      lane_entry[l].second = s0_metric_q[l].hard ^ (sym_t'(1) << s0_metric_q[l].weak_bit);
      row_hard[l] = s0_metric_q[l].hard;
    end
  end

  // Start a word only once the array before it has moved on
  // The writer's queue is sized so that this holds in every word sequence that the hard decoder's
  // start spacing allows. Should it not, the new word is not selected and its job expires, rather
  // than the array of the word before it being overwritten.
  assign accept = !pending_q || move;
  assign take   = s0_valid_q && (s0_sop_q ? accept : active_q);

  always_comb begin
    active_d      = active_q;
    pending_d     = pending_q && !move;
    pending_idx_d = pending_idx_q;
    last_row_d    = last_row_q;
    if (s0_valid_q) begin
      active_d = take && !s0_eop_q;
      if (take && s0_eop_q) begin
        pending_d     = 1'b1;
        pending_idx_d = s0_idx_q;
        last_row_d    = s0_row_q;
      end
    end
  end

  brc_sel_sort #(
      .CAPACITY(CAPACITY),
      .KEY_W   (SEL_KEY_W),
      .DATA_W  (SEL_ENTRY_W),
      .WAYS    (LANES)
  ) u_sort (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(take),
      .in_sop_i  (s0_sop_q),
      .in_key_i  (lane_key),
      .in_data_i (lane_entry),
      .valid_o   (array_valid),
      .key_o     (array_key),
      .data_o    (array_entry)
  );

  brc_sel_syn #(
      .SYNDROMES(CAPACITY)
  ) u_syn (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(take),
      .in_sop_i  (s0_sop_q),
      .in_hard_i (row_hard),
      .syn_o     (syn)
  );

  // Move the finished array to the writer, or drop it once the job is known to be dropped
  always_comb begin
    for (int c = 0; c < SEL_CANDS; c++) begin
      cand_drop[c] = cand_decided_q[c] && (!cand_admitted_q[c] || cand_aborted_q[c]);
    end
  end

  assign pend_drop = cand_drop[pending_idx_q];
  assign discard = pending_q && pend_drop;
  assign load = pending_q && !pend_drop && hold_ready;

  `BRC_ASSERT(a_load_filled, !load || array_valid[load_limit-1'b1], clk_i, rst_ni)
  assign move = load || discard;

  // Place the entries by position, now that the row count is known
  always_comb begin
    for (int i = 0; i < CAPACITY; i++) begin
      logic [ROW_W-1:0] rows_below;
      rows_below = last_row_q - array_entry[i].row;
      load_unrel[i].pos = {rows_below, ~array_entry[i].lane};
      load_unrel[i].hard = array_entry[i].hard;
      load_unrel[i].second = array_entry[i].second;
      load_unrel[i].erased = !array_key[i][SEL_KEY_W-1];
    end
  end

  // Write at most 2 rows per pass-2 row until n - k is known, because k >= n - k
  assign rows_twice = {1'b0, last_row_q, 1'b0} + (ROW_W + 2)'(2);
  assign load_limit = (rows_twice > (ROW_W + 2)'(CAPACITY)) ? PAR_W'(CAPACITY) : PAR_W'(rows_twice);

  brc_sel_hold #(
      .PHYS_W    (PHYS_W),
      .CAPACITY  (CAPACITY),
      .STAGE_ROWS(STAGE_ROWS)
  ) u_hold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (load),
      .load_idx_i   (pending_idx_q),
      .load_unrel_i (load_unrel),
      .load_syn_i   (syn),
      .load_limit_i (load_limit),
      .load_ready_o (hold_ready),
      .alloc_ready_i(alloc_ready),
      .alloc_phys_i (alloc_phys),
      .start_o      (hold_start),
      .start_idx_o  (hold_start_idx),
      .decided_i    (cand_decided_q),
      .drop_i       (cand_drop),
      .parity_i     (cand_parity_q),
      .busy_o       (hold_busy),
      .busy_idx_o   (hold_busy_idx),
      .done_o       (hold_done),
      .done_idx_o   (hold_done_idx),
      .skip_o       (hold_skip),
      .skip_idx_o   (hold_skip_idx),
      .wr_valid_o   (wr_valid),
      .wr_phys_o    (wr_phys),
      .wr_row_o     (wr_row),
      .wr_data_o    (wr_data)
  );

  // Commit the oldest candidate once decided and written
  assign head_valid = head_q != tail_q;
  assign head_abort = abort_valid_i && (abort_job_i == cand_job_q[head_idx]);
  assign commit = head_valid && cand_decided_q[head_idx] && cand_done_q[head_idx];
  assign keep = cand_admitted_q[head_idx] && !cand_aborted_q[head_idx] && !cand_lost_q[head_idx]
      && !head_abort;

  brc_sel_store #(
      .ENTRIES  (REC_ENTRIES),
      .SPARES   (SEL_SPARES),
      .BANK_ROWS(CAPACITY / SEL_BANKS),
      .RD_PORTS (RD_PORTS)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_ready_o (alloc_ready),
      .alloc_phys_o  (alloc_phys),
      .alloc_i       (hold_start),
      .wr_valid_i    (wr_valid),
      .wr_phys_i     (wr_phys),
      .wr_row_i      (wr_row),
      .wr_data_i     (wr_data),
      .commit_i      (commit && keep),
      .commit_entry_i(cand_rec_q[head_idx]),
      .commit_phys_i (cand_phys_q[head_idx]),
      .release_i     (commit && !keep && cand_has_phys_q[head_idx]),
      .release_phys_i(cand_phys_q[head_idx]),
      .rd_valid_i    (rec_rd_valid_i),
      .rd_i          (rec_rd_i),
      .rd_data_o     (rec_rd_data_o)
  );

  // Candidate queue updates
  always_comb begin
    cand_valid_d    = cand_valid_q;
    cand_job_d      = cand_job_q;
    cand_decided_d  = cand_decided_q;
    cand_admitted_d = cand_admitted_q;
    cand_rec_d      = cand_rec_q;
    cand_parity_d   = cand_parity_q;
    cand_aborted_d  = cand_aborted_q;
    cand_lost_d     = cand_lost_q;
    cand_done_d     = cand_done_q;
    cand_has_phys_d = cand_has_phys_q;
    cand_phys_d     = cand_phys_q;
    head_d          = head_q;
    tail_d          = tail_q;
    decide_d        = decide_q;

    // Record the admission decision
    if (admit_valid_i) begin
      cand_decided_d[decide_idx]  = 1'b1;
      cand_admitted_d[decide_idx] = admit_i.admitted;
      cand_rec_d[decide_idx]      = admit_i.info.rec;
      cand_parity_d[decide_idx]   = admit_i.info.parity;
      decide_d                    = decide_q + 1'b1;
    end

    // Mark aborted jobs
    if (abort_valid_i) begin
      for (int c = 0; c < SEL_CANDS; c++) begin
        if (cand_valid_q[c] && (cand_job_q[c] == abort_job_i)) begin
          cand_aborted_d[c] = 1'b1;
        end
      end
    end

    // Mark a word that lost its array
    if (s0_valid_q && s0_sop_q && !accept) begin
      cand_lost_d[s0_idx_q] = 1'b1;
    end
    if (s0_valid_q && s0_eop_q && !take) begin
      cand_done_d[s0_idx_q] = 1'b1;
    end

    // Track the array through the writer
    if (discard) begin
      cand_done_d[pending_idx_q] = 1'b1;
    end
    if (hold_start) begin
      cand_has_phys_d[hold_start_idx] = 1'b1;
      cand_phys_d[hold_start_idx]     = alloc_phys;
    end
    if (hold_done) begin
      cand_done_d[hold_done_idx] = 1'b1;
    end
    if (hold_skip) begin
      cand_done_d[hold_skip_idx] = 1'b1;
    end

    // Retire the head
    if (commit) begin
      cand_valid_d[head_idx] = 1'b0;
      head_d                 = head_q + 1'b1;
    end

    // Queue a new candidate
    if (verdict_cand) begin
      cand_valid_d[tail_idx]    = 1'b1;
      cand_job_d[tail_idx]      = verdict_i.job;
      cand_decided_d[tail_idx]  = 1'b0;
      cand_admitted_d[tail_idx] = 1'b0;
      cand_aborted_d[tail_idx]  = 1'b0;
      cand_lost_d[tail_idx]     = 1'b0;
      cand_done_d[tail_idx]     = 1'b0;
      cand_has_phys_d[tail_idx] = 1'b0;
      tail_d                    = tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q     <= '0;
      cand_job_q       <= '0;
      cand_decided_q   <= '0;
      cand_admitted_q  <= '0;
      cand_rec_q       <= '0;
      cand_parity_q    <= '0;
      cand_aborted_q   <= '0;
      cand_lost_q      <= '0;
      cand_done_q      <= '0;
      cand_has_phys_q  <= '0;
      cand_phys_q      <= '0;
      head_q           <= '0;
      tail_q           <= '0;
      decide_q         <= '0;
      sort_q           <= '0;
      active_q         <= 1'b0;
      pending_q        <= 1'b0;
      pending_idx_q    <= '0;
      last_row_q       <= '0;
      rec_done_valid_q <= 1'b0;
      rec_done_job_q   <= '0;
    end else begin
      cand_valid_q     <= cand_valid_d;
      cand_job_q       <= cand_job_d;
      cand_decided_q   <= cand_decided_d;
      cand_admitted_q  <= cand_admitted_d;
      cand_rec_q       <= cand_rec_d;
      cand_parity_q    <= cand_parity_d;
      cand_aborted_q   <= cand_aborted_d;
      cand_lost_q      <= cand_lost_d;
      cand_done_q      <= cand_done_d;
      cand_has_phys_q  <= cand_has_phys_d;
      cand_phys_q      <= cand_phys_d;
      head_q           <= head_d;
      tail_q           <= tail_d;
      decide_q         <= decide_d;
      sort_q           <= sort_d;
      active_q         <= active_d;
      pending_q        <= pending_d;
      pending_idx_q    <= pending_idx_d;
      last_row_q       <= last_row_d;
      rec_done_valid_q <= commit && keep;
      rec_done_job_q   <= cand_job_q[head_idx];
    end
  end

  assign rec_done_valid_o = rec_done_valid_q;
  assign rec_done_job_o   = rec_done_job_q;

  // Candidate queue
  `BRC_ASSERT(a_cand_overflow, !verdict_cand || !cand_full || commit, clk_i, rst_ni)
  `BRC_ASSERT(a_admit_expected, !admit_valid_i || (decide_q != tail_q), clk_i, rst_ni)
  `BRC_ASSERT(a_admit_order, !admit_valid_i || (admit_i.info.job == cand_job_q[decide_idx]), clk_i,
              rst_ni)
  `BRC_ASSERT(a_admit_rec_range,
              !(admit_valid_i && admit_i.admitted) || (int'(admit_i.info.rec) < REC_ENTRIES),
              clk_i, rst_ni)
  `BRC_ASSERT(
      a_admit_parity,
      !(admit_valid_i && admit_i.admitted) || ((admit_i.info.parity >= 2) && (int'(admit_i.info.parity) <= CAPACITY)),
      clk_i, rst_ni)
  `BRC_ASSERT(a_keep_written, !(commit && keep) || cand_has_phys_q[head_idx], clk_i, rst_ni)
  `BRC_ASSERT(a_hold_owner, !hold_busy || cand_valid_q[hold_busy_idx], clk_i, rst_ni)
  `BRC_ASSERT(a_start_owner, !hold_start || cand_valid_q[hold_start_idx], clk_i, rst_ni)
  `BRC_ASSERT(a_skip_owner,
              !hold_skip || (cand_valid_q[hold_skip_idx] && !cand_has_phys_q[hold_skip_idx]),
              clk_i, rst_ni)

  // Every candidate finds the array free
  `BRC_ASSERT(a_array_free, !(s0_valid_q && s0_sop_q) || accept, clk_i, rst_ni)

  // Row framing
  `BRC_ASSERT(a_first_row_sop, !(row_match && !in_word_q) || p2_i.sop, clk_i, rst_ni)
  `BRC_ASSERT(a_no_sop_in_word, !(row_match && in_word_q) || !p2_i.sop, clk_i, rst_ni)
  `BRC_ASSERT(a_word_rows, !(p2_valid_i && in_word_q) || row_match, clk_i, rst_ni)

  // Sorted array order, later arrivals first on equal keys
  for (genvar i = 0; i + 1 < CAPACITY; i++) begin : g_order
    `BRC_ASSERT(a_arrival_order,
                !(array_valid[i+1] && (array_key[i] == array_key[i+1]))
                || ({array_entry[i].row, array_entry[i].lane} >
                    {array_entry[i+1].row, array_entry[i+1].lane}),
                clk_i, rst_ni)
  end

  // No record read while its job is still being written
`ifndef BRC_NO_ASSERT
  for (genvar port = 0; port < RD_PORTS; port++) begin : g_rd_hazard
    logic writing;
    always_comb begin
      writing = 1'b0;
      for (int c = 0; c < SEL_CANDS; c++) begin
        if (cand_valid_q[c] && cand_decided_q[c] && cand_admitted_q[c] && !cand_aborted_q[c]
            && (cand_rec_q[c] == rec_rd_i[port].entry)) begin
          writing = 1'b1;
        end
      end
    end
    `BRC_ASSERT(a_rd_in_writing, !rec_rd_valid_i[port] || !writing, clk_i, rst_ni)
  end
`endif

  // Known handshakes, which the proof tools do not read
`ifndef FORMAL
  `BRC_ASSERT_KNOWN(a_verdict_valid_known, verdict_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_p2_valid_known, p2_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_admit_valid_known, admit_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_abort_valid_known, abort_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rd_valid_known, rec_rd_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rec_done_known, rec_done_valid_o, clk_i, rst_ni)
  `BRC_ASSERT(a_verdict_known, !verdict_valid_i || !$isunknown(verdict_i), clk_i, rst_ni)
  `BRC_ASSERT(a_row_known, !row_match || !$isunknown(p2_i.metric), clk_i, rst_ni)
  `BRC_ASSERT(a_admit_known, !admit_valid_i || !$isunknown(admit_i), clk_i, rst_ni)
`endif

  // Rare paths
  `BRC_COVER(c_discard, discard, clk_i, rst_ni)
  `BRC_COVER(c_hold_drop, hold_busy && cand_drop[hold_busy_idx], clk_i, rst_ni)
  `BRC_COVER(c_commit_abort, commit && head_abort, clk_i, rst_ni)
  `BRC_COVER(c_start_on_last, hold_start && hold_busy, clk_i, rst_ni)
  `BRC_COVER(c_load_queued, load && !hold_start, clk_i, rst_ni)

endmodule : brc_sel
