// Hard-decision decoder unit

`include "brc_assert.svh"

module brc_hdd
  import brc_pkg::*;
  import brc_hdd_word_pkg::*;
#(
    parameter bit KEEP_LLR = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Word start
    input  brc_geom_t start_geom_i,
    output logic      start_ready_o,

    // Rows from ingest
    input logic           beat_valid_i,
    input brc_beat_t      beat_i,
    input brc_word_desc_t desc_i,
    input brc_word_err_t  err_i,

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

  localparam int RING_W = KEEP_LLR ? RING_LLR_W : RING_HARD_W;

  // Algebraic core
  logic                         core_start_ready;
  logic                         ep_valid;
  brc_job_tag_t                 ep_job;
  logic         [    ROW_W-1:0] ep_row;
  sym_t         [  2*LANES-1:0] ep_sym;
  logic                         core_verdict_valid;
  brc_job_tag_t                 core_verdict_job;
  logic                         core_verdict_ok;
  logic                         core_verdict_erasures;
  logic         [ ERRCNT_W-1:0] core_verdict_err_count;
  logic         [ERASCNT_W-1:0] core_verdict_rho;
  logic         [ MARGIN_W-1:0] core_verdict_margin;
  logic                         core_verdict_unchecked;

  brc_hdd_core u_core (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_geom_i       (start_geom_i),
      .start_ready_o      (core_start_ready),
      .in_valid_i         (beat_valid_i),
      .in_sop_i           (beat_i.sop),
      .in_eop_i           (beat_i.eop),
      .in_hard_i          (beat_i.hard),
      .in_erased_i        (beat_i.erased),
      .in_geom_i          (desc_i.geom),
      .in_job_i           (desc_i.job),
      .ep_valid_o         (ep_valid),
      .ep_job_o           (ep_job),
      .ep_row_o           (ep_row),
      .ep_sym_o           (ep_sym),
      .verdict_valid_o    (core_verdict_valid),
      .verdict_job_o      (core_verdict_job),
      .verdict_ok_o       (core_verdict_ok),
      .verdict_erasures_o (core_verdict_erasures),
      .verdict_err_count_o(core_verdict_err_count),
      .verdict_rho_o      (core_verdict_rho),
      .verdict_margin_o   (core_verdict_margin),
      .verdict_unchecked_o(core_verdict_unchecked)
  );

  // Free-running time for pass-2 start stamps
  logic [STAMP_W-1:0] time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // Track the open word
  logic                           sop;
  logic                           eop;
  logic                           word_open_q;
  logic         [   ROWCNT_W-1:0] row_count_q;
  logic         [      SEQ_W-1:0] seq_q;
  logic                           bank_q;
  brc_job_tag_t                   open_job_q;
  brc_geom_t                      open_geom_q;
  logic         [     PROF_W-1:0] open_profile_q;
  logic         [  LLR_MAG_W-1:0] open_thresh_q;
  rel_t         [REL_CLASSES-1:0] open_keep_q;
  rel_t         [REL_CLASSES-1:0] open_fix_q;
  rel_t                           open_cap_q;

  assign sop = beat_valid_i && beat_i.sop;
  assign eop = beat_valid_i && beat_i.eop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_open_q <= 1'b0;
      row_count_q <= '0;
      seq_q       <= '0;
      bank_q      <= 1'b0;
    end else if (beat_valid_i) begin
      word_open_q <= !beat_i.eop;
      row_count_q <= beat_i.eop ? '0 : ((beat_i.sop ? '0 : row_count_q) + 1'b1);
      if (beat_i.eop) begin
        seq_q  <= seq_q + 1'b1;
        bank_q <= !bank_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sop) begin
      open_job_q     <= desc_i.job;
      open_geom_q    <= desc_i.geom;
      open_profile_q <= desc_i.profile_id;
      open_thresh_q  <= desc_i.profile.erase_thresh;
      open_keep_q    <= desc_i.profile.rel.keep;
      open_fix_q     <= desc_i.profile.rel.fix;
      open_cap_q     <= desc_i.profile.rel.unc_cap;
    end
  end

  // Describe the finished word. Pass 2 starts two cycles ahead of the core's verdict, so that the
  // ring and error-pattern reads are done when row 0 meets the verdict.
  brc_geom_t             eop_geom;
  logic      [LAT_W-1:0] eop_lat;
  hdd_word_t             eop_word;

  assign eop_geom = beat_i.sop ? desc_i.geom : open_geom_q;
  assign eop_lat  = LAT_W'(brc_hdd_pkg::hdd_verdict_latency(eop_geom));

  always_comb begin
    eop_word.job         = beat_i.sop ? desc_i.job : open_job_q;
    eop_word.rows        = eop_geom.rows;
    eop_word.profile     = beat_i.sop ? desc_i.profile_id : open_profile_q;
    eop_word.thresh      = beat_i.sop ? desc_i.profile.erase_thresh : open_thresh_q;
    eop_word.rel_keep    = beat_i.sop ? desc_i.profile.rel.keep : open_keep_q;
    eop_word.rel_fix     = beat_i.sop ? desc_i.profile.rel.fix : open_fix_q;
    eop_word.unc_cap     = beat_i.sop ? desc_i.profile.rel.unc_cap : open_cap_q;
    eop_word.length_err  = err_i.length_err;
    eop_word.profile_err = err_i.profile_err;
    eop_word.bank        = bank_q;
    eop_word.seq         = seq_q;
    eop_word.start       = time_q + STAMP_W'(eop_lat) - STAMP_W'(2);
  end

  // Words waiting for pass 2
  logic                      pending_full;
  logic                      pending_empty;
  logic      [PENDING_W-1:0] pending_count;
  logic                      pending_pop;
  hdd_word_t                 pending_head;

  brc_fifo #(
      .WIDTH(HDD_WORD_W),
      .DEPTH(WORDS_PENDING)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (eop),
      .data_i (eop_word),
      .full_o (pending_full),
      .pop_i  (pending_pop),
      .data_o (pending_head),
      .empty_o(pending_empty),
      .count_o(pending_count)
  );

  // Admit the next word
  logic [RING_USED_W-1:0] ring_used;

  brc_hdd_spacing u_spacing (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_geom_i (start_geom_i),
      .core_ready_i (core_start_ready),
      .word_open_i  (word_open_q),
      .next_bank_i  (bank_q),
      .start_ready_o(start_ready_o),
      .ring_used_i  (ring_used),
      .pending_i    (pending_count),
      .eop_i        (eop),
      .eop_bank_i   (bank_q),
      .eop_lat_i    (eop_lat),
      .eop_rows_i   (eop_geom.rows)
  );

  // Keep each row until pass 2
  logic [RING_W-1:0] ring_wr_data;
  logic              ring_rd_valid;
  logic [ SEQ_W-1:0] ring_rd_seq;
  logic [RING_W-1:0] ring_rd_data;

  if (KEEP_LLR) begin : g_ring_llr
    logic unused_reliability;

    assign ring_wr_data       = {beat_i.force_erase, beat_i.llr};
    assign unused_reliability = ^beat_i.reliability;
  end else begin : g_ring_hard
    logic unused_llr;

    assign ring_wr_data = {beat_i.reliability, beat_i.erased, beat_i.hard};
    assign unused_llr   = ^beat_i.llr;
  end

  brc_hdd_ring #(
      .WIDTH(RING_W)
  ) u_ring (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(beat_valid_i),
      .wr_data_i (ring_wr_data),
      .wr_seq_i  (seq_q),
      .rd_valid_i(ring_rd_valid),
      .rd_seq_i  (ring_rd_seq),
      .rd_data_o (ring_rd_data),
      .used_o    (ring_used)
  );

  // Error patterns between pass 1 and pass 2
  logic                     ep_rd_valid;
  logic                     ep_rd_bank;
  logic         [ROW_W-1:0] ep_rd_row;
  logic                     ep_rd_last;
  brc_job_tag_t             ep_rd_job;
  logic         [ EP_W-1:0] ep_rd_data;

  brc_hdd_epbuf u_epbuf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ep_valid_i(ep_valid),
      .ep_job_i  (ep_job),
      .ep_row_i  (ep_row),
      .ep_sym_i  (ep_sym),
      .rd_valid_i(ep_rd_valid),
      .rd_bank_i (ep_rd_bank),
      .rd_row_i  (ep_rd_row),
      .rd_last_i (ep_rd_last),
      .rd_job_i  (ep_rd_job),
      .rd_data_o (ep_rd_data)
  );

  // Stream the word out
  brc_hdd_pass2 #(
      .KEEP_LLR(KEEP_LLR)
  ) u_pass2 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_q),
      .head_valid_i    (!pending_empty),
      .head_i          (pending_head),
      .head_pop_o      (pending_pop),
      .ring_rd_valid_o (ring_rd_valid),
      .ring_rd_seq_o   (ring_rd_seq),
      .ring_rd_data_i  (ring_rd_data),
      .ep_rd_valid_o   (ep_rd_valid),
      .ep_rd_bank_o    (ep_rd_bank),
      .ep_rd_row_o     (ep_rd_row),
      .ep_rd_last_o    (ep_rd_last),
      .ep_rd_job_o     (ep_rd_job),
      .ep_rd_data_i    (ep_rd_data),
      .core_valid_i    (core_verdict_valid),
      .core_job_i      (core_verdict_job),
      .core_ok_i       (core_verdict_ok),
      .core_erasures_i (core_verdict_erasures),
      .core_err_count_i(core_verdict_err_count),
      .core_rho_i      (core_verdict_rho),
      .core_margin_i   (core_verdict_margin),
      .core_unchecked_i(core_verdict_unchecked),
      .verdict_valid_o (verdict_valid_o),
      .verdict_o       (verdict_o),
      .adapt_valid_o   (adapt_valid_o),
      .adapt_evt_o     (adapt_evt_o),
      .store_wr_valid_o(store_wr_valid_o),
      .store_wr_o      (store_wr_o),
      .p2_valid_o      (p2_valid_o),
      .p2_o            (p2_o)
  );

  // Unused fields
  logic unused_desc;

  assign unused_desc = ^{desc_i.stream, desc_i.tag, desc_i.combined,
                         desc_i.profile.enable, desc_i.profile.soft_en, desc_i.profile.retain,
                         desc_i.profile.out_parity, desc_i.profile.n, desc_i.profile.k,
                         desc_i.profile.eta, desc_i.profile.deadline, desc_i.profile.expire_guard,
                         desc_i.profile.soft_budget, desc_i.profile.rel.soft_keep,
                         desc_i.profile.rel.soft_fix, pending_full, open_geom_q.n, open_geom_q.k,
                         open_geom_q.parity, open_geom_q.fill, desc_i.geom.n, desc_i.geom.k,
                         desc_i.geom.parity, desc_i.geom.fill};

  // Input handshake
  `BRC_ASSERT(a_sop_when_ready, sop |-> start_ready_o, clk_i, rst_ni)
  `BRC_ASSERT(a_sop_opens, beat_valid_i |-> (beat_i.sop == !word_open_q), clk_i, rst_ni)
  `BRC_ASSERT(a_eop_at_rows,
              eop |-> (beat_i.sop ? ROWCNT_W'(1) : row_count_q + 1'b1) == eop_geom.rows, clk_i,
              rst_ni)
  `BRC_ASSERT(
      a_rows_before_eop,
      beat_valid_i && !beat_i.eop |-> (beat_i.sop ? ROWCNT_W'(1) : row_count_q + 1'b1) < eop_geom.rows,
      clk_i, rst_ni)
  `BRC_ASSERT(a_pending_room, eop |-> !pending_full, clk_i, rst_ni)
  `BRC_ASSERT(a_erased_has_force, beat_valid_i |-> (beat_i.force_erase & ~beat_i.erased) == '0,
              clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_beat_valid_known, beat_valid_i, clk_i, rst_ni)
  `BRC_ASSERT(a_beat_known, beat_valid_i |-> !$isunknown({beat_i.sop, beat_i.eop}), clk_i, rst_ni)
  `BRC_ASSERT(a_desc_known, sop |-> !$isunknown(desc_i), clk_i, rst_ni)
  `BRC_ASSERT(a_err_known, eop |-> !$isunknown(err_i), clk_i, rst_ni)

  `BRC_COVER(c_single_row_word, sop && beat_i.eop, clk_i, rst_ni)
  `BRC_COVER(c_back_to_back, sop && $past(eop), clk_i, rst_ni)

endmodule : brc_hdd
