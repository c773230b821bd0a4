// Boracite-RS codec top level

`include "brc_assert.svh"

module brc_top
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_combine_pkg::*;
#(
    parameter int P            = 8,
    parameter int OBUF_SLOTS   = 64,
    parameter bit SOFT_EN      = 1'b1,
    parameter bit COMBINE_EN   = 1'b1,
    parameter int SOFT_ENGINES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Decoder input
    input  logic                   s_dec_tvalid_i,
    output logic                   s_dec_tready_o,
    input  logic [   DEC_IN_W-1:0] s_dec_tdata_i,
    input  logic [DEC_TUSER_W-1:0] s_dec_tuser_i,
    input  logic                   s_dec_tlast_i,

    // Decoder output
    output logic                       m_dec_tvalid_o,
    input  logic                       m_dec_tready_i,
    output logic [      DEC_OUT_W-1:0] m_dec_tdata_o,
    output logic [DEC_OUT_TUSER_W-1:0] m_dec_tuser_o,
    output logic                       m_dec_tlast_o,

    // Encoder input
    input  logic              s_enc_tvalid_i,
    output logic              s_enc_tready_o,
    input  logic [ ENC_W-1:0] s_enc_tdata_i,
    input  logic [PROF_W-1:0] s_enc_tuser_i,
    input  logic              s_enc_tlast_i,

    // Encoder output
    output logic             m_enc_tvalid_o,
    input  logic             m_enc_tready_i,
    output logic [ENC_W-1:0] m_enc_tdata_o,
    output logic [LANES-1:0] m_enc_tuser_o,
    output logic             m_enc_tlast_o,

    // Register interface
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,

    output logic irq_o
);

  // Record entries and read ports for the engines, and a commit port each
  localparam int REC_ENTRIES = soft_entries(SOFT_ENGINES);
  localparam int REC_RD_PORTS = 2 * SOFT_ENGINES;
  localparam int COMMIT_PORTS = SOFT_EN ? SOFT_ENGINES : 1;

  if (SOFT_ENGINES < 1 || SOFT_ENGINES > SOFT_ENGINES_MAX) begin : g_bad_engines
    $error("SOFT_ENGINES must be 1 or 2");
  end

  // Reset and time
  logic                                                rst_n;
  time_t                                               time_now;

  // Handshakes before the reset gate
  logic                                                dec_in_ready;
  logic                                                dec_out_valid;
  logic                                                apb_ready;
  logic                                                irq;

  // Active profiles
  brc_profile_t      [        PROFILES-1:0]            profiles;
  logic                                                dec_boundary;

  // Total backlog test
  logic              [      DEADLINE_W-1:0]            dl_min;
  backlog_t                                            backlog_limit;
  logic                                                backlog_wait;
  logic                                                backlog_fits;

  // Slot allocation
  logic                                                slot_avail;
  brc_job_tag_t                                        slot_tag;
  logic                                                slot_take;
  brc_word_desc_t                                      slot_desc;

  // Word end
  logic                                                word_end;
  brc_job_tag_t                                        word_end_job;
  time_t                                               word_end_time;

  // Ingest to hard decoder
  brc_geom_t                                           hdd_start_geom;
  logic                                                hdd_start_ready;
  logic                                                beat_valid;
  brc_beat_t                                           beat;
  brc_word_desc_t                                      beat_desc;
  brc_word_err_t                                       beat_err;

  // Hard decoder results
  logic                                                verdict_valid;
  brc_verdict_t                                        verdict;
  logic                                                store_wr_valid;
  brc_store_wr_t                                       store_wr;
  logic                                                p2_valid;
  brc_p2_beat_t                                        p2_beat;

  // Threshold adaptation
  logic                                                adapt_valid;
  brc_adapt_evt_t                                      adapt_evt;
  brc_adapt_cfg_t                                      adapt_cfg            [PROFILES];
  logic                                                adapt_restart        [PROFILES];
  logic              [       LLR_MAG_W-1:0]            adapt_restart_tau    [PROFILES];
  logic              [       LLR_MAG_W-1:0]            adapt_tau            [PROFILES];
  brc_adapt_status_t                                   adapt_status         [PROFILES];
  logic                                                adapt_bound          [PROFILES];

  // Release and output
  logic                                                rel_valid;
  logic                                                rel_ready;
  brc_release_t                                        rel;
  logic                                                out_done;
  logic              [           JOB_W-1:0]            out_done_slot;

  // Soft admission
  logic                                                admit_valid;
  brc_admit_t                                          admit;
  logic                                                rec_done_valid;
  brc_job_tag_t                                        rec_done_job;
  logic              [SOFT_ENGINES_MAX-1:0]            engine_busy;

  // Soft engines, one element each
  logic              [    SOFT_ENGINES-1:0]            reenc_start_valid;
  logic              [    SOFT_ENGINES-1:0]            reenc_start_ready;
  brc_soft_job_t     [    SOFT_ENGINES-1:0]            reenc_start;
  logic              [    SOFT_ENGINES-1:0]            reenc_done_valid;
  brc_job_tag_t      [    SOFT_ENGINES-1:0]            reenc_done_job;
  logic              [    SOFT_ENGINES-1:0]            interp_load_free;
  logic              [    SOFT_ENGINES-1:0]            interp_start_valid;
  logic              [    SOFT_ENGINES-1:0]            interp_start_ready;
  brc_soft_job_t     [    SOFT_ENGINES-1:0]            interp_start;
  logic              [    SOFT_ENGINES-1:0]            interp_done_valid;
  brc_job_tag_t      [    SOFT_ENGINES-1:0]            interp_done_job;
  logic              [    SOFT_ENGINES-1:0]            dec_valid;
  logic              [    SOFT_ENGINES-1:0]            dec_ready;
  brc_decision_t     [    SOFT_ENGINES-1:0]            dec;
  logic              [    SOFT_ENGINES-1:0]            corr_start_valid;
  logic              [    SOFT_ENGINES-1:0]            corr_start_ready;
  brc_soft_job_t     [    SOFT_ENGINES-1:0]            corr_start;
  logic              [    SOFT_ENGINES-1:0]            corr_result_valid;
  brc_corr_result_t  [    SOFT_ENGINES-1:0]            corr_result;
  logic              [    SOFT_ENGINES-1:0]            commit_go;
  brc_job_tag_t      [    SOFT_ENGINES-1:0]            commit_job;
  logic              [    SOFT_ENGINES-1:0]            commit_done_valid;
  brc_commit_done_t  [    SOFT_ENGINES-1:0]            commit_done;
  logic              [    SOFT_ENGINES-1:0]            abort_valid;
  brc_job_tag_t      [    SOFT_ENGINES-1:0]            abort_job;

  // Store commit ports
  logic              [    COMMIT_PORTS-1:0]            cm_rd_valid;
  logic              [    COMMIT_PORTS-1:0][JOB_W-1:0] cm_rd_slot;
  logic              [    COMMIT_PORTS-1:0][ROW_W-1:0] cm_rd_row;
  brc_store_row_t    [    COMMIT_PORTS-1:0]            cm_rd_data;
  logic              [    COMMIT_PORTS-1:0]            cm_wr_valid;
  brc_store_wr_t     [    COMMIT_PORTS-1:0]            cm_wr;

  // Combining
  brc_comb_word_t                                      comb_word;
  logic                                                comb_hit;
  logic                                                comb_rd_valid;
  logic              [           ROW_W-1:0]            comb_rd_row;
  brc_llr_row_t                                        comb_rd_data;
  logic                                                comb_done;
  logic                                                retain_valid;
  brc_job_tag_t                                        retain_job;
  logic              [        RETAIN_W-1:0]            retain_slot;
  logic                                                soft_final_valid;
  brc_job_tag_t                                        soft_final_job;
  logic                                                soft_final_corrected;
  brc_slot_cmd_t                                       slot_cmd;
  brc_slot_status_t  [   COMBINE_SLOTS-1:0]            slot_status;
  logic                                                combine_mismatch;

  // Encoder
  logic                                                enc_in_ready;
  logic                                                enc_out_valid;
  logic                                                enc_boundary;

  // Records and counters
  logic                                                record_valid;
  brc_record_t                                         record;
  brc_final_evt_t                                      final_evt;

  // Synchronize reset release
  brc_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  brc_ingest #(
      .COMBINE_EN(COMBINE_EN)
  ) u_ingest (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .time_i           (time_now),
      .s_tvalid_i       (s_dec_tvalid_i),
      .s_tready_o       (dec_in_ready),
      .s_tdata_i        (s_dec_tdata_i),
      .s_tuser_i        (s_dec_tuser_i),
      .s_tlast_i        (s_dec_tlast_i),
      .profiles_i       (profiles),
      .boundary_o       (dec_boundary),
      .slot_avail_i     (slot_avail),
      .slot_tag_i       (slot_tag),
      .slot_take_o      (slot_take),
      .slot_desc_o      (slot_desc),
      .word_end_o       (word_end),
      .word_end_job_o   (word_end_job),
      .word_end_time_o  (word_end_time),
      .hdd_start_geom_o (hdd_start_geom),
      .hdd_start_ready_i(hdd_start_ready),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .beat_desc_o      (beat_desc),
      .beat_err_o       (beat_err),
      .comb_word_o      (comb_word),
      .comb_hit_i       (comb_hit),
      .comb_rd_valid_o  (comb_rd_valid),
      .comb_rd_row_o    (comb_rd_row),
      .comb_rd_data_i   (comb_rd_data),
      .comb_done_o      (comb_done)
  );

  brc_hdd #(
      .KEEP_LLR(SOFT_EN || COMBINE_EN)
  ) u_hdd (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_geom_i    (hdd_start_geom),
      .start_ready_o   (hdd_start_ready),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .desc_i          (beat_desc),
      .err_i           (beat_err),
      .verdict_valid_o (verdict_valid),
      .verdict_o       (verdict),
      .adapt_valid_o   (adapt_valid),
      .adapt_evt_o     (adapt_evt),
      .store_wr_valid_o(store_wr_valid),
      .store_wr_o      (store_wr),
      .p2_valid_o      (p2_valid),
      .p2_o            (p2_beat)
  );

  brc_adapt u_adapt (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .evt_valid_i  (adapt_valid),
      .evt_i        (adapt_evt),
      .cfg_i        (adapt_cfg),
      .restart_i    (adapt_restart),
      .restart_tau_i(adapt_restart_tau),
      .tau_o        (adapt_tau),
      .status_o     (adapt_status),
      .bound_o      (adapt_bound)
  );

  brc_sched #(
      .P           (P),
      .OBUF_SLOTS  (OBUF_SLOTS),
      .SOFT_EN     (SOFT_EN),
      .SOFT_ENGINES(SOFT_ENGINES)
  ) u_sched (
      .clk_i                 (clk_i),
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
      .retain_valid_i        (retain_valid),
      .retain_job_i          (retain_job),
      .retain_slot_i         (retain_slot),
      .soft_final_valid_o    (soft_final_valid),
      .soft_final_job_o      (soft_final_job),
      .soft_final_corrected_o(soft_final_corrected),
      .admit_valid_o         (admit_valid),
      .admit_o               (admit),
      .rec_done_valid_i      (rec_done_valid),
      .rec_done_job_i        (rec_done_job),
      .reenc_start_valid_o   (reenc_start_valid),
      .reenc_start_o         (reenc_start),
      .reenc_start_ready_i   (reenc_start_ready),
      .reenc_done_valid_i    (reenc_done_valid),
      .reenc_done_job_i      (reenc_done_job),
      .interp_load_free_i    (interp_load_free),
      .interp_start_valid_o  (interp_start_valid),
      .interp_start_o        (interp_start),
      .interp_start_ready_i  (interp_start_ready),
      .interp_done_valid_i   (interp_done_valid),
      .interp_done_job_i     (interp_done_job),
      .dec_valid_i           (dec_valid),
      .dec_i                 (dec),
      .dec_ready_o           (dec_ready),
      .corr_start_valid_o    (corr_start_valid),
      .corr_start_o          (corr_start),
      .corr_start_ready_i    (corr_start_ready),
      .corr_result_valid_i   (corr_result_valid),
      .corr_result_i         (corr_result),
      .commit_go_o           (commit_go),
      .commit_job_o          (commit_job),
      .commit_done_valid_i   (commit_done_valid),
      .commit_done_i         (commit_done),
      .abort_valid_o         (abort_valid),
      .abort_job_o           (abort_job),
      .engine_busy_o         (engine_busy),
      .record_valid_o        (record_valid),
      .record_o              (record),
      .final_evt_o           (final_evt),
      .dl_min_i              (dl_min),
      .backlog_limit_i       (backlog_limit),
      .backlog_wait_i        (backlog_wait),
      .backlog_fits_o        (backlog_fits)
  );

  brc_obuf #(
      .OBUF_SLOTS  (OBUF_SLOTS),
      .COMMIT_PORTS(COMMIT_PORTS)
  ) u_obuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .store_wr_valid_i(store_wr_valid),
      .store_wr_i      (store_wr),
      .rel_valid_i     (rel_valid),
      .rel_ready_o     (rel_ready),
      .rel_i           (rel),
      .out_done_o      (out_done),
      .out_done_slot_o (out_done_slot),
      .cm_rd_valid_i   (cm_rd_valid),
      .cm_rd_slot_i    (cm_rd_slot),
      .cm_rd_row_i     (cm_rd_row),
      .cm_rd_data_o    (cm_rd_data),
      .cm_wr_valid_i   (cm_wr_valid),
      .cm_wr_i         (cm_wr),
      .m_tvalid_o      (dec_out_valid),
      .m_tready_i      (m_dec_tready_i),
      .m_tdata_o       (m_dec_tdata_o),
      .m_tuser_o       (m_dec_tuser_o),
      .m_tlast_o       (m_dec_tlast_o)
  );

  // Soft-decision path
  if (SOFT_EN) begin : g_soft
    logic         [REC_RD_PORTS-1:0] rec_rd_valid;
    brc_rec_rd_t  [REC_RD_PORTS-1:0] rec_rd;
    brc_rec_row_t [REC_RD_PORTS-1:0] rec_rd_data;
    logic                            abort_any;
    brc_job_tag_t                    abort_any_job;

    // Merge the engines' aborts for the selector
    always_comb begin
      abort_any     = |abort_valid;
      abort_any_job = '0;
      for (int e = 0; e < SOFT_ENGINES; e++) begin
        if (abort_valid[e]) begin
          abort_any_job = abort_job[e];
        end
      end
    end

    `BRC_ASSERT(a_abort_one_engine, $onehot0(abort_valid), clk_i, rst_n)

    brc_sel #(
        .REC_ENTRIES(REC_ENTRIES),
        .RD_PORTS   (REC_RD_PORTS)
    ) u_sel (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .verdict_valid_i (verdict_valid),
        .verdict_i       (verdict),
        .p2_valid_i      (p2_valid),
        .p2_i            (p2_beat),
        .admit_valid_i   (admit_valid),
        .admit_i         (admit),
        .rec_done_valid_o(rec_done_valid),
        .rec_done_job_o  (rec_done_job),
        .rec_rd_valid_i  (rec_rd_valid),
        .rec_rd_i        (rec_rd),
        .rec_rd_data_o   (rec_rd_data),
        .abort_valid_i   (abort_any),
        .abort_job_i     (abort_any_job)
    );

    // Engine e reads records on ports 2e (re-encoder) and 2e + 1 (corrector)
    for (genvar e = 0; e < SOFT_ENGINES; e++) begin : g_engine
      brc_soft_engine #(
          .P(P)
      ) u_engine (
          .clk_i               (clk_i),
          .rst_ni              (rst_n),
          .reenc_start_valid_i (reenc_start_valid[e]),
          .reenc_start_ready_o (reenc_start_ready[e]),
          .reenc_start_i       (reenc_start[e]),
          .reenc_done_valid_o  (reenc_done_valid[e]),
          .reenc_done_job_o    (reenc_done_job[e]),
          .interp_load_free_o  (interp_load_free[e]),
          .interp_start_valid_i(interp_start_valid[e]),
          .interp_start_ready_o(interp_start_ready[e]),
          .interp_start_i      (interp_start[e]),
          .interp_done_valid_o (interp_done_valid[e]),
          .interp_done_job_o   (interp_done_job[e]),
          .dec_valid_o         (dec_valid[e]),
          .dec_o               (dec[e]),
          .dec_ready_i         (dec_ready[e]),
          .corr_start_valid_i  (corr_start_valid[e]),
          .corr_start_ready_o  (corr_start_ready[e]),
          .corr_start_i        (corr_start[e]),
          .corr_result_valid_o (corr_result_valid[e]),
          .corr_result_o       (corr_result[e]),
          .commit_go_i         (commit_go[e]),
          .commit_job_i        (commit_job[e]),
          .commit_done_valid_o (commit_done_valid[e]),
          .commit_done_o       (commit_done[e]),
          .abort_valid_i       (abort_valid[e]),
          .abort_job_i         (abort_job[e]),
          .rec_rd_valid_o      (rec_rd_valid[2*e+:2]),
          .rec_rd_o            (rec_rd[2*e+:2]),
          .rec_rd_data_i       (rec_rd_data[2*e+:2]),
          .cm_rd_valid_o       (cm_rd_valid[e]),
          .cm_rd_slot_o        (cm_rd_slot[e]),
          .cm_rd_row_o         (cm_rd_row[e]),
          .cm_rd_data_i        (cm_rd_data[e]),
          .cm_wr_valid_o       (cm_wr_valid[e]),
          .cm_wr_o             (cm_wr[e])
      );
    end
  end else begin : g_no_soft
    // Tie off soft-path returns
    assign rec_done_valid     = 1'b0;
    assign rec_done_job       = '0;
    assign reenc_start_ready  = '0;
    assign reenc_done_valid   = '0;
    assign reenc_done_job     = '0;
    assign interp_load_free   = '0;
    assign interp_start_ready = '0;
    assign interp_done_valid  = '0;
    assign interp_done_job    = '0;
    assign dec_valid          = '0;
    assign dec                = '0;
    assign corr_start_ready   = '0;
    assign corr_result_valid  = '0;
    assign corr_result        = '0;
    assign commit_done_valid  = '0;
    assign commit_done        = '0;
    assign cm_rd_valid        = '0;
    assign cm_rd_slot         = '0;
    assign cm_rd_row          = '0;
    assign cm_wr_valid        = '0;
    assign cm_wr              = '0;

    // Unused soft requests
    logic unused_soft;
    assign unused_soft = ^{admit_valid, admit, reenc_start_valid, reenc_start, interp_start_valid,
                           interp_start, dec_ready, corr_start_valid, corr_start, commit_go,
                           commit_job, abort_valid, abort_job, cm_rd_data};
  end

  brc_csr #(
      .P           (P),
      .OBUF_SLOTS  (OBUF_SLOTS),
      .SOFT_EN     (SOFT_EN),
      .COMBINE_EN  (COMBINE_EN),
      .SOFT_ENGINES(SOFT_ENGINES)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (apb_ready),
      .pslverr_o          (pslverr_o),
      .profiles_o         (profiles),
      .time_o             (time_now),
      .dec_boundary_i     (dec_boundary),
      .enc_boundary_i     (enc_boundary),
      .record_valid_i     (record_valid),
      .record_i           (record),
      .final_evt_i        (final_evt),
      .engine_busy_i      (engine_busy),
      .slot_status_i      (slot_status),
      .slot_cmd_o         (slot_cmd),
      .combine_mismatch_i (combine_mismatch),
      .adapt_cfg_o        (adapt_cfg),
      .adapt_restart_o    (adapt_restart),
      .adapt_restart_tau_o(adapt_restart_tau),
      .adapt_tau_i        (adapt_tau),
      .adapt_status_i     (adapt_status),
      .adapt_bound_i      (adapt_bound),
      .dl_min_o           (dl_min),
      .backlog_limit_o    (backlog_limit),
      .backlog_wait_o     (backlog_wait),
      .backlog_fits_i     (backlog_fits),
      .irq_o              (irq)
  );

  // LLR retention and combining
  if (COMBINE_EN) begin : g_combine
    brc_combine #(
        .SOFT_EN(SOFT_EN)
    ) u_combine (
        .clk_i                 (clk_i),
        .rst_ni                (rst_n),
        .take_i                (slot_take),
        .word_i                (comb_word),
        .hit_o                 (comb_hit),
        .rd_valid_i            (comb_rd_valid),
        .rd_row_i              (comb_rd_row),
        .rd_data_o             (comb_rd_data),
        .done_i                (comb_done),
        .verdict_valid_i       (verdict_valid),
        .verdict_i             (verdict),
        .p2_valid_i            (p2_valid),
        .p2_i                  (p2_beat),
        .admit_valid_i         (admit_valid),
        .admit_i               (admit),
        .soft_final_valid_i    (soft_final_valid),
        .soft_final_job_i      (soft_final_job),
        .soft_final_corrected_i(soft_final_corrected),
        .retain_valid_o        (retain_valid),
        .retain_job_o          (retain_job),
        .retain_slot_o         (retain_slot),
        .cmd_i                 (slot_cmd),
        .status_o              (slot_status),
        .mismatch_o            (combine_mismatch)
    );
  end else begin : g_no_combine
    logic unused_combine;

    assign comb_hit = 1'b0;
    assign comb_rd_data = '0;
    assign retain_valid = 1'b0;
    assign retain_job = '0;
    assign retain_slot = '0;
    assign slot_status = '0;
    assign combine_mismatch = 1'b0;
    assign unused_combine   = ^{comb_word, comb_rd_valid, comb_rd_row, comb_done, slot_cmd,
                                soft_final_valid, soft_final_job, soft_final_corrected};
  end

  brc_enc u_enc (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .profiles_i(profiles),
      .boundary_o(enc_boundary),
      .s_tvalid_i(s_enc_tvalid_i),
      .s_tready_o(enc_in_ready),
      .s_tdata_i (s_enc_tdata_i),
      .s_tuser_i (s_enc_tuser_i),
      .s_tlast_i (s_enc_tlast_i),
      .m_tvalid_o(enc_out_valid),
      .m_tready_i(m_enc_tready_i),
      .m_tdata_o (m_enc_tdata_o),
      .m_tuser_o (m_enc_tuser_o),
      .m_tlast_o (m_enc_tlast_o)
  );

  // Gate the handshakes with the synchronized reset. A unit whose reset saw no edge in
  // simulation holds its start-up state until the first clock, and the gate keeps its port shut.
  assign s_dec_tready_o = dec_in_ready && rst_n;
  assign m_dec_tvalid_o = dec_out_valid && rst_n;
  assign pready_o       = apb_ready && rst_n;
  assign irq_o          = irq && rst_n;
  assign s_enc_tready_o = enc_in_ready && rst_n;
  assign m_enc_tvalid_o = enc_out_valid && rst_n;

  // Check output handshake
  `BRC_ASSERT(a_dec_out_hold, m_dec_tvalid_o && !m_dec_tready_i |=> m_dec_tvalid_o && $stable
                              (m_dec_tdata_o) && $stable(m_dec_tuser_o) && $stable(m_dec_tlast_o),
              clk_i, rst_n)

  // Keep ports closed in reset
  `BRC_ASSERT(
      a_closed_in_reset,
      !rst_n |-> !s_dec_tready_o && !m_dec_tvalid_o && !pready_o && !s_enc_tready_o && !m_enc_tvalid_o,
      clk_i, rst_ni)

endmodule : brc_top
