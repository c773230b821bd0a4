// Soft-decision engine

`include "brc_assert.svh"

module brc_soft_engine
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int P = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Re-encoder
    input  logic          reenc_start_valid_i,
    output logic          reenc_start_ready_o,
    input  brc_soft_job_t reenc_start_i,
    output logic          reenc_done_valid_o,
    output brc_job_tag_t  reenc_done_job_o,

    // Interpolators
    output logic          interp_load_free_o,
    input  logic          interp_start_valid_i,
    output logic          interp_start_ready_o,
    input  brc_soft_job_t interp_start_i,
    output logic          interp_done_valid_o,
    output brc_job_tag_t  interp_done_job_o,

    // Polynomial selection
    output logic          dec_valid_o,
    output brc_decision_t dec_o,
    input  logic          dec_ready_i,

    // Corrector
    input  logic             corr_start_valid_i,
    output logic             corr_start_ready_o,
    input  brc_soft_job_t    corr_start_i,
    output logic             corr_result_valid_o,
    output brc_corr_result_t corr_result_o,

    // Commit
    input  logic             commit_go_i,
    input  brc_job_tag_t     commit_job_i,
    output logic             commit_done_valid_o,
    output brc_commit_done_t commit_done_o,

    // Abort of a job that this engine holds
    input logic         abort_valid_i,
    input brc_job_tag_t abort_job_i,

    // Record reads, the re-encoder on port 0 and the corrector on port 1
    output logic         [1:0] rec_rd_valid_o,
    output brc_rec_rd_t  [1:0] rec_rd_o,
    input  brc_rec_row_t [1:0] rec_rd_data_i,

    // Codeword store commit port
    output logic                       cm_rd_valid_o,
    output logic           [JOB_W-1:0] cm_rd_slot_o,
    output logic           [ROW_W-1:0] cm_rd_row_o,
    input  brc_store_row_t             cm_rd_data_i,
    output logic                       cm_wr_valid_o,
    output brc_store_wr_t              cm_wr_o
);

  localparam int REC_PORT_REENC = 0;
  localparam int REC_PORT_CORR = 1;

  logic               pt_wr_valid;
  brc_point_t         pt_wr;
  logic       [P-1:0] snap_valid;
  logic       [P-1:0] snap_ready;
  brc_snap_t  [P-1:0] snap;
  logic       [P-1:0] stop;
  logic               interp_start_fire;

  assign interp_start_fire = interp_start_valid_i && interp_start_ready_o;

  brc_reenc u_reenc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_valid_i (reenc_start_valid_i),
      .start_ready_o (reenc_start_ready_o),
      .start_i       (reenc_start_i),
      .rec_rd_valid_o(rec_rd_valid_o[REC_PORT_REENC]),
      .rec_rd_o      (rec_rd_o[REC_PORT_REENC]),
      .rec_rd_data_i (rec_rd_data_i[REC_PORT_REENC]),
      .pt_wr_valid_o (pt_wr_valid),
      .pt_wr_o       (pt_wr),
      .done_valid_o  (reenc_done_valid_o),
      .done_job_o    (reenc_done_job_o),
      .abort_valid_i (abort_valid_i),
      .abort_job_i   (abort_job_i)
  );

  // The re-encoder's done loads the points into the interpolators' second buffer
  brc_interp #(
      .P(P)
  ) u_interp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pt_wr_valid_i(pt_wr_valid),
      .pt_wr_i      (pt_wr),
      .load_done_i  (reenc_done_valid_o),
      .load_job_i   (reenc_done_job_o),
      .load_free_o  (interp_load_free_o),
      .start_valid_i(interp_start_valid_i),
      .start_ready_o(interp_start_ready_o),
      .start_i      (interp_start_i),
      .done_valid_o (interp_done_valid_o),
      .done_job_o   (interp_done_job_o),
      .snap_valid_o (snap_valid),
      .snap_ready_i (snap_ready),
      .snap_o       (snap),
      .stop_i       (stop),
      .abort_valid_i(abort_valid_i),
      .abort_job_i  (abort_job_i)
  );

  // The root counter opens a job in the cycle that the interpolators take it
  brc_psel #(
      .P(P)
  ) u_psel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (interp_start_fire),
      .job_i        (interp_start_i),
      .snap_valid_i (snap_valid),
      .snap_ready_o (snap_ready),
      .snap_i       (snap),
      .stop_o       (stop),
      .dec_valid_o  (dec_valid_o),
      .dec_ready_i  (dec_ready_i),
      .dec_o        (dec_o),
      .abort_valid_i(abort_valid_i),
      .abort_job_i  (abort_job_i)
  );

  // The corrector takes the decision on offer with its start
  brc_corr u_corr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_valid_i      (corr_start_valid_i),
      .start_ready_o      (corr_start_ready_o),
      .start_i            (corr_start_i),
      .dec_i              (dec_o),
      .rec_rd_valid_o     (rec_rd_valid_o[REC_PORT_CORR]),
      .rec_rd_o           (rec_rd_o[REC_PORT_CORR]),
      .rec_rd_data_i      (rec_rd_data_i[REC_PORT_CORR]),
      .result_valid_o     (corr_result_valid_o),
      .result_o           (corr_result_o),
      .commit_go_i        (commit_go_i),
      .commit_job_i       (commit_job_i),
      .cm_rd_valid_o      (cm_rd_valid_o),
      .cm_rd_slot_o       (cm_rd_slot_o),
      .cm_rd_row_o        (cm_rd_row_o),
      .cm_rd_data_i       (cm_rd_data_i),
      .cm_wr_valid_o      (cm_wr_valid_o),
      .cm_wr_o            (cm_wr_o),
      .commit_done_valid_o(commit_done_valid_o),
      .commit_done_o      (commit_done_o),
      .abort_valid_i      (abort_valid_i),
      .abort_job_i        (abort_job_i)
  );

  // Known handshakes
  `BRC_ASSERT_KNOWN(a_reenc_start_known, reenc_start_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_interp_start_known, interp_start_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_dec_ready_known, dec_ready_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_corr_start_known, corr_start_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_commit_go_known, commit_go_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_abort_known, abort_valid_i, clk_i, rst_ni)

  // A decision leaves only with a start of this corrector or as a failed search
  `BRC_ASSERT(
      a_dec_taken,
      dec_valid_o && dec_ready_i && dec_o.pass |-> corr_start_valid_i && corr_start_ready_o && (corr_start_i.job == dec_o.job),
      clk_i, rst_ni)
  `BRC_ASSERT(
      a_corr_start_dec,
      corr_start_valid_i && corr_start_ready_o |-> dec_valid_o && dec_ready_i && dec_o.pass && (dec_o.job == corr_start_i.job),
      clk_i, rst_ni)

`ifndef BRC_NO_ASSERT
  // Jobs last taken by each unit, so that every message names a job of this engine
  brc_job_tag_t reenc_job_q;
  brc_job_tag_t interp_job_q;
  brc_job_tag_t interp_prev_job_q;
  logic         interp_open_q;
  brc_job_tag_t corr_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_job_q       <= '0;
      interp_job_q      <= '0;
      interp_prev_job_q <= '0;
      interp_open_q     <= 1'b0;
      corr_job_q        <= '0;
    end else begin
      if (reenc_start_valid_i && reenc_start_ready_o) begin
        reenc_job_q <= reenc_start_i.job;
      end
      if (interp_start_fire) begin
        interp_job_q      <= interp_start_i.job;
        interp_prev_job_q <= interp_job_q;
        interp_open_q     <= 1'b1;
      end else if (interp_done_valid_o || (abort_valid_i && (abort_job_i == interp_job_q))) begin
        interp_open_q <= 1'b0;
      end
      if (corr_start_valid_i && corr_start_ready_o) begin
        corr_job_q <= corr_start_i.job;
      end
    end
  end

  `BRC_ASSERT(a_reenc_done_job, reenc_done_valid_o |-> reenc_done_job_o == reenc_job_q, clk_i,
              rst_ni)
  `BRC_ASSERT(a_interp_start_job, interp_start_fire |-> interp_start_i.job == reenc_job_q, clk_i,
              rst_ni)
  `BRC_ASSERT(a_interp_done_job, interp_done_valid_o |-> interp_done_job_o == interp_job_q, clk_i,
              rst_ni)

  // At most two jobs sit between the interpolators' start and the decision
  `BRC_ASSERT(a_dec_job,
              dec_valid_o |-> (dec_o.job == interp_job_q) || (dec_o.job == interp_prev_job_q),
              clk_i, rst_ni)
  `BRC_ASSERT(a_result_job, corr_result_valid_o |-> corr_result_o.job == corr_job_q, clk_i, rst_ni)
  `BRC_ASSERT(a_commit_go_job, commit_go_i |-> commit_job_i == corr_job_q, clk_i, rst_ni)
  `BRC_ASSERT(a_commit_done_job, commit_done_valid_o |-> commit_done_o.job == corr_job_q, clk_i,
              rst_ni)

  // Overlap of the stages
  `BRC_COVER(c_reenc_under_interp, pt_wr_valid && interp_open_q, clk_i, rst_ni)
  `BRC_COVER(c_commit_under_interp, cm_wr_valid_o && interp_open_q, clk_i, rst_ni)
`endif

endmodule : brc_soft_engine
