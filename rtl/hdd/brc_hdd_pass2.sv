// Hard decoder pass 2

`include "brc_assert.svh"

module brc_hdd_pass2
  import brc_pkg::*;
  import brc_hdd_word_pkg::*;
#(
    parameter  bit KEEP_LLR = 1'b1,
    localparam int RING_W   = KEEP_LLR ? RING_LLR_W : RING_HARD_W
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [STAMP_W-1:0] time_i,

    // Words waiting for pass 2
    input  logic      head_valid_i,
    input  hdd_word_t head_i,
    output logic      head_pop_o,

    // Ring reads
    output logic              ring_rd_valid_o,
    output logic [ SEQ_W-1:0] ring_rd_seq_o,
    input  logic [RING_W-1:0] ring_rd_data_i,

    // Error-pattern reads
    output logic                     ep_rd_valid_o,
    output logic                     ep_rd_bank_o,
    output logic         [ROW_W-1:0] ep_rd_row_o,
    output logic                     ep_rd_last_o,
    output brc_job_tag_t             ep_rd_job_o,
    input  logic         [ EP_W-1:0] ep_rd_data_i,

    // Core verdict
    input logic                         core_valid_i,
    input brc_job_tag_t                 core_job_i,
    input logic                         core_ok_i,
    input logic                         core_erasures_i,
    input logic         [ ERRCNT_W-1:0] core_err_count_i,
    input logic         [ERASCNT_W-1:0] core_rho_i,
    input logic         [ MARGIN_W-1:0] core_margin_i,
    input logic                         core_unchecked_i,

    // Verdict to the scheduler
    output logic         verdict_valid_o,
    output brc_verdict_t verdict_o,

    // Verdict event for threshold adaptation
    output logic           adapt_valid_o,
    output brc_adapt_evt_t adapt_evt_o,

    // Codeword store
    output logic          store_wr_valid_o,
    output brc_store_wr_t store_wr_o,

    // Soft path and combining
    output logic         p2_valid_o,
    output brc_p2_beat_t p2_o
);

  localparam int LLR_ROW_W = LANES * SYM_W * LLR_W;

  // Issue rows
  logic                  start;
  logic                  a_active_q;
  logic      [ROW_W-1:0] a_row_q;
  hdd_word_t             a_word_q;
  logic                  a_valid;
  logic      [ROW_W-1:0] a_row;
  hdd_word_t             a_word;
  logic                  a_last;

  assign start = head_valid_i && (head_i.start == time_i);
  assign head_pop_o = start;

  always_comb begin
    a_valid = a_active_q;
    a_row   = a_row_q;
    a_word  = a_word_q;
    if (start) begin
      a_valid = 1'b1;
      a_row   = '0;
      a_word  = head_i;
    end
  end

  assign a_last = (ROWCNT_W'(a_row) + 1'b1) == a_word.rows;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_active_q <= 1'b0;
      a_row_q    <= '0;
    end else if (a_valid) begin
      a_active_q <= !a_last;
      a_row_q    <= a_row + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      a_word_q <= head_i;
    end
  end

  // The stamp is only compared at the head
  logic unused_stamp;

  assign unused_stamp = ^a_word.start;

  // Read the ring row
  assign ring_rd_valid_o = a_valid;
  assign ring_rd_seq_o = a_word.seq;

  // Read the error pattern
  logic                           b_valid_q;
  logic         [      ROW_W-1:0] b_row_q;
  logic                           b_last_q;
  brc_job_tag_t                   b_job_q;
  logic                           b_bank_q;
  logic         [     PROF_W-1:0] b_profile_q;
  logic         [  LLR_MAG_W-1:0] b_thresh_q;
  logic                           b_length_err_q;
  logic                           b_profile_err_q;
  rel_t         [REL_CLASSES-1:0] b_keep_q;
  rel_t         [REL_CLASSES-1:0] b_fix_q;
  rel_t                           b_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid) begin
      b_row_q         <= a_row;
      b_last_q        <= a_last;
      b_job_q         <= a_word.job;
      b_bank_q        <= a_word.bank;
      b_profile_q     <= a_word.profile;
      b_thresh_q      <= a_word.thresh;
      b_length_err_q  <= a_word.length_err;
      b_profile_err_q <= a_word.profile_err;
      b_keep_q        <= a_word.rel_keep;
      b_fix_q         <= a_word.rel_fix;
      b_cap_q         <= a_word.unc_cap;
    end
  end

  assign ep_rd_valid_o = b_valid_q;
  assign ep_rd_bank_o  = b_bank_q;
  assign ep_rd_row_o   = b_row_q;
  assign ep_rd_last_o  = b_last_q;
  assign ep_rd_job_o   = b_job_q;

  // Hold the row for the verdict
  logic                                          c_valid_q;
  logic         [      ROW_W-1:0]                c_row_q;
  logic                                          c_last_q;
  brc_job_tag_t                                  c_job_q;
  logic         [     PROF_W-1:0]                c_profile_q;
  logic         [  LLR_MAG_W-1:0]                c_thresh_q;
  logic                                          c_length_err_q;
  logic                                          c_profile_err_q;
  sym_t         [      LANES-1:0]                c_hard_q;
  logic         [      LANES-1:0]                c_erased_q;
  logic         [      LANES-1:0][LLR_MAG_W-1:0] c_reliability_q;
  rel_t         [REL_CLASSES-1:0]                c_keep_q;
  rel_t         [REL_CLASSES-1:0]                c_fix_q;
  rel_t                                          c_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_row_q         <= b_row_q;
      c_last_q        <= b_last_q;
      c_job_q         <= b_job_q;
      c_profile_q     <= b_profile_q;
      c_thresh_q      <= b_thresh_q;
      c_length_err_q  <= b_length_err_q;
      c_profile_err_q <= b_profile_err_q;
      c_keep_q        <= b_keep_q;
      c_fix_q         <= b_fix_q;
      c_cap_q         <= b_cap_q;
    end
  end

  // Recover the received row
  if (KEEP_LLR) begin : g_llr
    brc_sym_metric_t [LANES-1:0] b_metric;
    sym_llr_t        [LANES-1:0] b_llr;
    logic            [LANES-1:0] b_force;
    brc_sym_metric_t [LANES-1:0] c_metric_q;
    sym_llr_t        [LANES-1:0] c_llr_q;

    assign b_llr   = ring_rd_data_i[LLR_ROW_W-1:0];
    assign b_force = ring_rd_data_i[RING_W-1-:LANES];

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      brc_sym_metric u_metric (
          .llr_i        (b_llr[lane]),
          .thresh_i     (b_thresh_q),
          .force_erase_i(b_force[lane]),
          .metric_o     (b_metric[lane])
      );
    end

    always_ff @(posedge clk_i) begin
      if (b_valid_q) begin
        c_metric_q <= b_metric;
        c_llr_q    <= b_llr;
        for (int lane = 0; lane < LANES; lane++) begin
          c_hard_q[lane]        <= b_metric[lane].hard;
          c_erased_q[lane]      <= b_metric[lane].erased;
          c_reliability_q[lane] <= b_metric[lane].reliability;
        end
      end
    end

    // Send the received metrics with the store write
    always_ff @(posedge clk_i) begin
      if (c_valid_q) begin
        p2_o.job    <= c_job_q;
        p2_o.row    <= c_row_q;
        p2_o.sop    <= c_row_q == '0;
        p2_o.eop    <= c_last_q;
        p2_o.metric <= c_metric_q;
        p2_o.llr    <= c_llr_q;
      end
    end
  end else begin : g_hard
    always_ff @(posedge clk_i) begin
      if (b_valid_q) begin
        c_hard_q        <= ring_rd_data_i[LANES*SYM_W-1:0];
        c_erased_q      <= ring_rd_data_i[LANES*SYM_W+:LANES];
        c_reliability_q <= ring_rd_data_i[RING_W-1-:LANES*REL_W];
      end
    end

    assign p2_o = '0;
  end

  // Form the verdict
  logic c_first;
  logic verdict_ok;
  logic word_ok_q;
  logic word_ok;

  assign c_first    = c_valid_q && (c_row_q == '0);
  assign verdict_ok = core_ok_i && !c_length_err_q && !c_profile_err_q;

  always_comb begin
    verdict_o.job       = c_job_q;
    verdict_o.ok        = verdict_ok;
    verdict_o.err_count = verdict_ok ? core_err_count_i : '0;
    verdict_o.erasures  = core_rho_i;
    verdict_o.margin    = verdict_ok ? core_margin_i : '0;
    if (c_profile_err_q) begin
      verdict_o.reason = REASON_PROFILE;
    end else if (c_length_err_q) begin
      verdict_o.reason = REASON_LENGTH;
    end else if (core_erasures_i) begin
      verdict_o.reason = REASON_ERASURES;
    end else begin
      verdict_o.reason = REASON_NONE;
    end
  end

  assign verdict_valid_o = core_valid_i;

  // Report the verdict with the snapshot it was decoded under. Length and profile words fail the
  // verdict but never count as failures.
  assign adapt_valid_o   = core_valid_i;

  always_comb begin
    adapt_evt_o.profile = c_profile_q;
    adapt_evt_o.thresh  = c_thresh_q;
    adapt_evt_o.fail    = !core_ok_i && !c_length_err_q && !c_profile_err_q;
  end

  // Hold the outcome for the rest of the word. An unchecked word passes with no parity left to
  // confirm it, so its rows take the capped channel reliability like a failed word.
  logic                verdict_decoded;
  logic                word_decoded_q;
  logic                word_decoded;
  logic [MARGIN_W-1:0] word_margin_q;
  logic [MARGIN_W-1:0] word_margin;

  assign verdict_decoded = verdict_ok && !core_unchecked_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_ok_q      <= 1'b0;
      word_decoded_q <= 1'b0;
      word_margin_q  <= '0;
    end else if (c_first) begin
      word_ok_q      <= verdict_ok;
      word_decoded_q <= verdict_decoded;
      word_margin_q  <= verdict_o.margin;
    end
  end

  assign word_ok      = c_first ? verdict_ok : word_ok_q;
  assign word_decoded = c_first ? verdict_decoded : word_decoded_q;
  assign word_margin  = c_first ? verdict_o.margin : word_margin_q;

  // Correct the row or pass the received one, and rate its symbols
  sym_t           [    2*LANES-1:0] ep_pair;
  sym_t           [      LANES-1:0] ep_row;
  logic           [REL_CLASS_W-1:0] word_class;
  rel_t                             keep_value;
  rel_t                             fix_value;
  logic           [      LANES-1:0] changed;
  brc_store_row_t                   store_row;

  assign ep_pair    = ep_rd_data_i;
  assign ep_row     = c_row_q[0] ? ep_pair[2*LANES-1:LANES] : ep_pair[LANES-1:0];
  assign word_class = rel_class(word_margin);
  assign keep_value = c_keep_q[word_class];
  assign fix_value  = c_fix_q[word_class];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      changed[lane] = ep_row[lane] != '0;
      store_row.sym[lane] = word_ok ? (c_hard_q[lane] ^ ep_row[lane]) : c_hard_q[lane];
      if (word_decoded) begin
        store_row.rel[lane] = changed[lane] ? fix_value : keep_value;
      end else begin
        store_row.rel[lane] = rel_capped(c_reliability_q[lane], c_cap_q);
      end
    end
    store_row.erased = word_ok ? '0 : c_erased_q;
  end

  // Register the store write and the fan-out beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wr_valid_o <= 1'b0;
      p2_valid_o       <= 1'b0;
    end else begin
      store_wr_valid_o <= c_valid_q;
      p2_valid_o       <= c_valid_q && KEEP_LLR;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      store_wr_o.slot <= c_job_q.id;
      store_wr_o.row  <= c_row_q;
      store_wr_o.last <= c_last_q;
      store_wr_o.data <= store_row;
    end
  end

  // Pass-2 timing
  `BRC_ASSERT(a_start_idle, start |-> !a_active_q, clk_i, rst_ni)
  `BRC_ASSERT(a_head_in_time,
              head_valid_i |-> STAMP_W'(head_i.start - time_i) < STAMP_W'(1 << (STAMP_W - 1)),
              clk_i, rst_ni)
  `BRC_ASSERT(a_verdict_on_time, core_valid_i == c_first, clk_i, rst_ni)
  `BRC_ASSERT(a_verdict_job, core_valid_i |-> core_job_i == c_job_q, clk_i, rst_ni)
  `BRC_ASSERT(a_erasures_fail, core_valid_i && core_erasures_i |-> !core_ok_i, clk_i, rst_ni)
  `BRC_ASSERT(a_row_range, a_valid |-> ROWCNT_W'(a_row) < a_word.rows, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_verdict_valid_known, verdict_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_store_valid_known, store_wr_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_p2_valid_known, p2_valid_o, clk_i, rst_ni)
  `BRC_ASSERT(a_verdict_known, verdict_valid_o |-> !$isunknown(verdict_o), clk_i, rst_ni)
  `BRC_ASSERT(a_adapt_known, adapt_valid_o |-> !$isunknown(adapt_evt_o), clk_i, rst_ni)
  `BRC_ASSERT(
      a_adapt_fail_reason,
      adapt_valid_o |-> adapt_evt_o.fail == (!verdict_o.ok && ((verdict_o.reason == REASON_NONE) || (verdict_o.reason == REASON_ERASURES))),
      clk_i, rst_ni)

  `BRC_COVER(c_adjacent_words, start && b_valid_q, clk_i, rst_ni)
  `BRC_COVER(c_failed_word, core_valid_i && !verdict_ok, clk_i, rst_ni)
  `BRC_COVER(c_adapt_fail, adapt_valid_o && adapt_evt_o.fail, clk_i, rst_ni)
  `BRC_COVER(c_adapt_flag_word, adapt_valid_o && !verdict_o.ok && !adapt_evt_o.fail, clk_i, rst_ni)

  // Margin and reliability
  `BRC_ASSERT(a_margin_fail_zero, verdict_valid_o && !verdict_o.ok |-> verdict_o.margin == '0,
              clk_i, rst_ni)
  `BRC_ASSERT(a_unchecked_passes, core_valid_i && core_unchecked_i |-> core_ok_i, clk_i, rst_ni)
  `BRC_ASSERT(a_decoded_passes, c_valid_q && word_decoded |-> word_ok, clk_i, rst_ni)
  `BRC_COVER(c_unchecked_word, core_valid_i && verdict_ok && core_unchecked_i, clk_i, rst_ni)

  `BRC_COVER(c_class_0, c_first && verdict_decoded && (word_class == REL_CLASS_W'(0)), clk_i,
             rst_ni)
  `BRC_COVER(c_class_1, c_first && verdict_decoded && (word_class == REL_CLASS_W'(1)), clk_i,
             rst_ni)
  `BRC_COVER(c_class_2, c_first && verdict_decoded && (word_class == REL_CLASS_W'(2)), clk_i,
             rst_ni)
  `BRC_COVER(c_class_3, c_first && verdict_decoded && (word_class == REL_CLASS_W'(3)), clk_i,
             rst_ni)

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rel_check
    `BRC_ASSERT(a_rel_decoded,
                c_valid_q && word_decoded |-> (store_row.rel[lane] == fix_value) || (store_row.rel[lane] == keep_value),
                clk_i, rst_ni)
    `BRC_ASSERT(a_rel_capped,
                c_valid_q && !word_decoded |-> (store_row.rel[lane] <= c_cap_q) && (store_row.rel[lane] <= rel_t'(c_reliability_q[lane])),
                clk_i, rst_ni)
    `BRC_COVER(c_changed, c_valid_q && word_decoded && changed[lane], clk_i, rst_ni)
    `BRC_COVER(c_unchanged, c_valid_q && word_decoded && !changed[lane], clk_i, rst_ni)
    `BRC_COVER(c_capped_above,
               c_valid_q && !word_decoded && (rel_t'(c_reliability_q[lane]) > c_cap_q), clk_i,
               rst_ni)
    `BRC_COVER(c_capped_below,
               c_valid_q && !word_decoded && (rel_t'(c_reliability_q[lane]) < c_cap_q), clk_i,
               rst_ni)
  end

endmodule : brc_hdd_pass2
