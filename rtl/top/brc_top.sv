// Boracite-RS codec top level

`include "brc_assert.svh"

module brc_top
  import brc_pkg::*;
#(
    parameter int P          = 8,
    parameter int OBUF_SLOTS = 64,
    parameter bit SOFT_EN    = 1'b1,
    parameter bit COMBINE_EN = 1'b1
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

  // Reset and time
  logic                          rst_n;
  time_t                         time_now;

  // Handshakes before the reset gate
  logic                          dec_in_ready;
  logic                          dec_out_valid;
  logic                          apb_ready;
  logic                          irq;

  // Active profiles
  brc_profile_t   [PROFILES-1:0] profiles;
  logic                          dec_boundary;

  // Slot allocation
  logic                          slot_avail;
  brc_job_tag_t                  slot_tag;
  logic                          slot_take;
  brc_word_desc_t                slot_desc;

  // Word end
  logic                          word_end;
  brc_job_tag_t                  word_end_job;
  time_t                         word_end_time;

  // Ingest to hard decoder
  brc_geom_t                     hdd_start_geom;
  logic                          hdd_start_ready;
  logic                          beat_valid;
  brc_beat_t                     beat;
  brc_word_desc_t                beat_desc;
  brc_word_err_t                 beat_err;

  // Hard decoder results
  logic                          verdict_valid;
  brc_verdict_t                  verdict;
  logic                          store_wr_valid;
  brc_store_wr_t                 store_wr;
  logic                          p2_valid;
  brc_p2_beat_t                  p2_beat;

  // Release and output
  logic                          rel_valid;
  logic                          rel_ready;
  brc_release_t                  rel;
  logic                          out_done;
  logic           [   JOB_W-1:0] out_done_slot;

  // Records and counters
  logic                          record_valid;
  brc_record_t                   record;
  brc_final_evt_t                final_evt;

  // Release every unit from reset on a clock edge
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
      .beat_err_o       (beat_err)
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
      .store_wr_valid_o(store_wr_valid),
      .store_wr_o      (store_wr),
      .p2_valid_o      (p2_valid),
      .p2_o            (p2_beat)
  );

  brc_sched #(
      .OBUF_SLOTS(OBUF_SLOTS),
      .SOFT_EN   (SOFT_EN)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .time_i         (time_now),
      .slot_avail_o   (slot_avail),
      .slot_tag_o     (slot_tag),
      .slot_take_i    (slot_take),
      .slot_desc_i    (slot_desc),
      .word_end_i     (word_end),
      .word_end_job_i (word_end_job),
      .word_end_time_i(word_end_time),
      .verdict_valid_i(verdict_valid),
      .verdict_i      (verdict),
      .rel_valid_o    (rel_valid),
      .rel_ready_i    (rel_ready),
      .rel_o          (rel),
      .out_done_i     (out_done),
      .out_done_slot_i(out_done_slot),
      .record_valid_o (record_valid),
      .record_o       (record),
      .final_evt_o    (final_evt)
  );

  brc_obuf #(
      .OBUF_SLOTS(OBUF_SLOTS)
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
      .m_tvalid_o      (dec_out_valid),
      .m_tready_i      (m_dec_tready_i),
      .m_tdata_o       (m_dec_tdata_o),
      .m_tuser_o       (m_dec_tuser_o),
      .m_tlast_o       (m_dec_tlast_o)
  );

  brc_csr #(
      .P         (P),
      .OBUF_SLOTS(OBUF_SLOTS),
      .SOFT_EN   (SOFT_EN),
      .COMBINE_EN(COMBINE_EN)
  ) u_csr (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (apb_ready),
      .pslverr_o     (pslverr_o),
      .profiles_o    (profiles),
      .time_o        (time_now),
      .dec_boundary_i(dec_boundary),
      .enc_boundary_i(1'b1),
      .record_valid_i(record_valid),
      .record_i      (record),
      .final_evt_i   (final_evt),
      .irq_o         (irq)
  );

  // Gate the handshakes with the synchronized reset. A unit whose reset saw no edge in
  // simulation holds its start-up state until the first clock, and the gate keeps its port shut.
  assign s_dec_tready_o = dec_in_ready && rst_n;
  assign m_dec_tvalid_o = dec_out_valid && rst_n;
  assign pready_o       = apb_ready && rst_n;
  assign irq_o          = irq && rst_n;

  // Encoder ports stay idle until the encoder is instantiated
  assign s_enc_tready_o = 1'b0;
  assign m_enc_tvalid_o = 1'b0;
  assign m_enc_tdata_o  = '0;
  assign m_enc_tuser_o  = '0;
  assign m_enc_tlast_o  = 1'b0;

  // Check output handshake
  `BRC_ASSERT(a_dec_out_hold, m_dec_tvalid_o && !m_dec_tready_i |=> m_dec_tvalid_o && $stable
                              (m_dec_tdata_o) && $stable(m_dec_tuser_o) && $stable(m_dec_tlast_o),
              clk_i, rst_n)

  // Ports stay closed until the units leave reset
  `BRC_ASSERT(a_closed_in_reset, !rst_n |-> !s_dec_tready_o && !m_dec_tvalid_o && !pready_o, clk_i,
              rst_ni)

endmodule : brc_top
