// Scheduler soft candidate

`include "brc_assert.svh"

module brc_sched_candidate
  import brc_pkg::*;
#(
    parameter int OBUF_SLOTS = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Soft fields of the profile at allocation
    input logic                  slot_take_i,
    input logic                  take_soft_en_i,
    input logic [     ETA_W-1:0] take_eta_i,
    input logic [  BUDGET_W-1:0] take_budget_i,
    input logic [DEADLINE_W-1:0] take_deadline_i,
    input logic [   GUARD_W-1:0] take_guard_i,
    input rel_t                  take_rel_keep_i,
    input rel_t                  take_rel_fix_i,

    // Slot taken in the last cycle
    input logic                          take_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] take_slot_i,

    // Hard verdict with the word data of its slot
    input logic                                  verdict_valid_i,
    input logic                                  verdict_candidate_i,
    input brc_verdict_t                          verdict_i,
    input logic         [$clog2(OBUF_SLOTS)-1:0] verdict_slot_i,
    input logic         [          STREAM_W-1:0] verdict_stream_i,
    input brc_geom_t                             verdict_geom_i,

    // Guarded deadline of every slot, as a gap below the deadline
    output time_t guard_gap_o[OBUF_SLOTS],

    // Candidate for the admission pipeline
    output logic                         cand_valid_o,
    output brc_job_tag_t                 cand_job_o,
    output logic         [ STREAM_W-1:0] cand_stream_o,
    output brc_geom_t                    cand_geom_o,
    output logic         [ERASCNT_W-1:0] cand_rho_o,
    output logic                         cand_soft_en_o,
    output logic         [    ETA_W-1:0] cand_eta_o,
    output logic         [ BUDGET_W-1:0] cand_budget_o,
    output rel_t                         cand_rel_keep_o,
    output rel_t                         cand_rel_fix_o,

    // Verdict that needs no admission decision, with the candidate's job
    output logic pass_valid_o
);

  // Soft fields of each word's profile
  logic         [OBUF_SLOTS-1:0] soft_en_q;
  logic         [     ETA_W-1:0] eta_q            [OBUF_SLOTS];
  logic         [  BUDGET_W-1:0] budget_q         [OBUF_SLOTS];
  time_t                         guard_gap_q      [OBUF_SLOTS];
  rel_t                          rel_keep_q       [OBUF_SLOTS];
  rel_t                          rel_fix_q        [OBUF_SLOTS];
  logic                          take_soft_en_q;
  logic         [     ETA_W-1:0] take_eta_q;
  logic         [  BUDGET_W-1:0] take_budget_q;
  time_t                         take_guard_gap_q;
  rel_t                          take_rel_keep_q;
  rel_t                          take_rel_fix_q;

  // Candidate handed to the admission pipeline
  logic                          cand_valid_q;
  logic                          pass_valid_q;
  brc_job_tag_t                  cand_job_q;
  logic         [  STREAM_W-1:0] cand_stream_q;
  brc_geom_t                     cand_geom_q;
  logic         [ ERASCNT_W-1:0] cand_rho_q;
  logic                          cand_soft_en_q;
  logic         [     ETA_W-1:0] cand_eta_q;
  logic         [  BUDGET_W-1:0] cand_budget_q;
  rel_t                          cand_rel_keep_q;
  rel_t                          cand_rel_fix_q;

  always_ff @(posedge clk_i) begin
    if (slot_take_i) begin
      take_soft_en_q <= take_soft_en_i;
      take_eta_q <= take_eta_i;
      take_budget_q <= take_budget_i;
      take_guard_gap_q <= time_t'(take_deadline_i) - time_t'(take_guard_i);
      take_rel_keep_q <= take_rel_keep_i;
      take_rel_fix_q <= take_rel_fix_i;
    end
    if (take_valid_i) begin
      soft_en_q[take_slot_i]   <= take_soft_en_q;
      eta_q[take_slot_i]       <= take_eta_q;
      budget_q[take_slot_i]    <= take_budget_q;
      guard_gap_q[take_slot_i] <= take_guard_gap_q;
      rel_keep_q[take_slot_i]  <= take_rel_keep_q;
      rel_fix_q[take_slot_i]   <= take_rel_fix_q;
    end
  end

  assign guard_gap_o = guard_gap_q;

  // Register the verdict with its word data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      pass_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= verdict_valid_i && verdict_candidate_i;
      pass_valid_q <= verdict_valid_i && !verdict_candidate_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verdict_valid_i) begin
      cand_job_q      <= verdict_i.job;
      cand_stream_q   <= verdict_stream_i;
      cand_geom_q     <= verdict_geom_i;
      cand_rho_q      <= verdict_i.erasures;
      cand_soft_en_q  <= soft_en_q[verdict_slot_i];
      cand_eta_q      <= eta_q[verdict_slot_i];
      cand_budget_q   <= budget_q[verdict_slot_i];
      cand_rel_keep_q <= rel_keep_q[verdict_slot_i];
      cand_rel_fix_q  <= rel_fix_q[verdict_slot_i];
    end
  end

  assign cand_valid_o    = cand_valid_q;
  assign cand_job_o      = cand_job_q;
  assign cand_stream_o   = cand_stream_q;
  assign cand_geom_o     = cand_geom_q;
  assign cand_rho_o      = cand_rho_q;
  assign cand_soft_en_o  = cand_soft_en_q;
  assign cand_eta_o      = cand_eta_q;
  assign cand_budget_o   = cand_budget_q;
  assign cand_rel_keep_o = cand_rel_keep_q;
  assign cand_rel_fix_o  = cand_rel_fix_q;
  assign pass_valid_o    = pass_valid_q;

  // The rest of the verdict goes to the job table
  logic unused_verdict;
  assign unused_verdict = ^{verdict_i.ok, verdict_i.reason, verdict_i.err_count, verdict_i.margin};

  // Checks
  `BRC_ASSERT(a_cand_or_pass, !(cand_valid_q && pass_valid_q), clk_i, rst_ni)

endmodule : brc_sched_candidate
