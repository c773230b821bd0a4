// Soft engine handoffs

`include "brc_assert.svh"

module brc_sched_engine
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int ENTRIES = 8
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Job table, with the entries bound to this engine
    input logic          [ENTRIES-1:0] own_i,
    input logic          [ENTRIES-1:0] queued_i,
    input logic          [ENTRIES-1:0] reenc_i,
    input logic          [ENTRIES-1:0] ready_i,
    input logic          [ENTRIES-1:0] interp_i,
    input logic          [ENTRIES-1:0] corr_i,
    input logic          [ENTRIES-1:0] commit_i,
    input logic          [ENTRIES-1:0] final_i,
    input logic          [ENTRIES-1:0] rec_done_i,
    input logic          [ENTRIES-1:0] expire_i,
    input logic          [ENTRIES-1:0] age_i      [ENTRIES],
    input brc_soft_job_t               info_i     [ENTRIES],
    input job_span_t                   charge_i   [ENTRIES],
    input job_span_t                   decide_i   [ENTRIES],
    input job_span_t                   corr_span_i[ENTRIES],
    input time_t                       prep_end_i [ENTRIES],

    // Job of this engine retiring with an abort
    input logic         abort_i,
    input brc_job_tag_t abort_job_i,

    // Re-encoder
    output logic          reenc_start_valid_o,
    output brc_soft_job_t reenc_start_o,
    input  logic          reenc_start_ready_i,
    input  logic          reenc_done_valid_i,
    input  brc_job_tag_t  reenc_done_job_i,

    // Interpolators
    input  logic          interp_load_free_i,
    output logic          interp_start_valid_o,
    output brc_soft_job_t interp_start_o,
    input  logic          interp_start_ready_i,
    input  logic          interp_done_valid_i,
    input  brc_job_tag_t  interp_done_job_i,

    // Polynomial selection
    input  logic          dec_valid_i,
    input  brc_decision_t dec_i,
    output logic          dec_ready_o,

    // Corrector and commit
    output logic             corr_start_valid_o,
    output brc_soft_job_t    corr_start_o,
    input  logic             corr_start_ready_i,
    input  logic             corr_result_valid_i,
    input  brc_corr_result_t corr_result_i,
    output logic             commit_go_o,
    output brc_job_tag_t     commit_job_o,
    input  logic             commit_done_valid_i,
    input  brc_commit_done_t commit_done_i,

    // Entry moves, and the final outcome of a job that completes
    output logic           [ENTRIES-1:0] move_o,
    output brc_job_state_e               move_state_o  [ENTRIES],
    output brc_outcome_e                 move_outcome_o[ENTRIES],
    output brc_reason_e                  move_reason_o [ENTRIES],
    output logic           [ENTRIES-1:0] commit_take_o,
    output logic           [ENTRIES-1:0] dispatch_try_o,

    // Load seen by the admission test and the dispatch test
    output logic                             interp_busy_o,
    output time_t                            start_base_o,
    output time_t                            start_hold_o,
    output logic      [JOB_SPAN_W+REC_W-1:0] waiting_charge_o,
    output logic      [      JOB_SPAN_W-1:0] decide_max_o,
    output job_span_t                        corr_max_o,
    output job_span_t                        charge_min_o,
    output time_t                            corr_free_o
);

  localparam int COUNT_W = REC_W + 1;

  typedef logic [ENTRIES-1:0] mask_t;

  function automatic logic [COUNT_W-1:0] popcount(input mask_t mask);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      count = count + COUNT_W'(mask[e]);
    end
    return count;
  endfunction

  // Set when any entry of a state mask is older than the entry
  function automatic mask_t older_any(input mask_t states, input mask_t age[ENTRIES]);
    mask_t found;
    for (int e = 0; e < ENTRIES; e++) begin
      found[e] = ((states & age[e]) != '0);
    end
    return found;
  endfunction

  function automatic brc_soft_job_t pick_info(input mask_t pick,
                                              input brc_soft_job_t info[ENTRIES]);
    brc_soft_job_t value;
    value = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (pick[e]) begin
        value = value | info[e];
      end
    end
    return value;
  endfunction

  // Restrict the states to this engine
  mask_t queued;
  mask_t reenc;
  mask_t ready;
  mask_t interp;
  mask_t corr;
  mask_t commit;
  mask_t waiting;
  mask_t started;

  assign queued  = queued_i & own_i;
  assign reenc   = reenc_i & own_i;
  assign ready   = ready_i & own_i;
  assign interp  = interp_i & own_i;
  assign corr    = corr_i & own_i;
  assign commit  = commit_i & own_i;
  assign waiting = queued | reenc | ready;
  assign started = interp | corr | commit;

  // Queue head of this cycle, and a cycle behind
  mask_t queue_head;
  mask_t queue_head_q;

  assign queue_head = queued & ~older_any(queued, age_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q <= '0;
    end else begin
      queue_head_q <= queue_head;
    end
  end

  // The interpolators take a job only while brc_psel can hold one more decision
  logic interp_room;

  assign interp_room = (popcount(interp) < COUNT_W'(2));

  // -------------------------------------------------------------------------
  // Handoffs

  mask_t match_reenc;
  mask_t match_dec;
  mask_t match_result;
  mask_t match_commit;
  mask_t reenc_pick;
  mask_t interp_pick;
  logic  reenc_go;
  logic  interp_go;
  logic  dec_hit;
  logic  corr_go;
  logic  commit_grant;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match_reenc[e]  = reenc_done_valid_i && reenc[e] && (info_i[e].job == reenc_done_job_i);
      match_dec[e]    = dec_valid_i && interp[e] && (info_i[e].job == dec_i.job);
      match_result[e] = corr_result_valid_i && corr[e] && (info_i[e].job == corr_result_i.job);
      match_commit[e] = commit_done_valid_i && commit[e] && (info_i[e].job == commit_done_i.job);
    end

    // Oldest queued job whose record is written, one job in REENC or READY at a time
    reenc_pick = queue_head_q & queued & rec_done_i & ~expire_i;
    reenc_go    = (reenc_pick != '0) && ((reenc | ready) == '0) && interp_load_free_i
                  && reenc_start_ready_i;

    // Ready job that passed the dispatch test, while brc_psel has room for its decision
    interp_pick = ready & ~expire_i;
    interp_go = (interp_pick != '0) && interp_start_ready_i && interp_room;

    // A passing decision moves on together with the corrector start
    dec_hit = (match_dec != '0);
    corr_go     = dec_hit && dec_i.pass && ((match_dec & expire_i) == '0) && corr_start_ready_i
                  && ((corr | commit) == '0);

    // Commit only a result that is still in time
    commit_grant = ((match_result & ~expire_i) != '0) && corr_result_i.ok;
  end

  assign reenc_start_valid_o  = reenc_go;
  assign reenc_start_o        = pick_info(reenc_pick, info_i);
  assign interp_start_valid_o = interp_go;
  assign interp_start_o       = pick_info(interp_pick, info_i);
  assign corr_start_valid_o   = corr_go;
  assign corr_start_o         = pick_info(match_dec, info_i);

  // A failing decision is taken at once. A stale one is left for the abort to clear, so
  // that a passing decision is only ever taken with the corrector start.
  assign dec_ready_o          = dec_hit && (!dec_i.pass || corr_go);

  assign commit_take_o        = match_result & {ENTRIES{commit_grant}};
  assign dispatch_try_o       = ready & {ENTRIES{interp_start_ready_i && interp_room}};

  // -------------------------------------------------------------------------
  // Entry moves
  //
  // Each match is limited to one state, so at most one move applies to an entry. The job
  // table applies an expiry ahead of any of them.

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      move_o[e]         = 1'b1;
      move_state_o[e]   = JOB_FINAL;
      move_outcome_o[e] = OUTCOME_UNCORRECTABLE;
      move_reason_o[e]  = REASON_SOFT_FAILED;
      if (reenc_go && reenc_pick[e]) begin
        move_state_o[e] = JOB_REENC;
      end else if (match_reenc[e]) begin
        move_state_o[e] = JOB_READY;
      end else if (interp_go && interp_pick[e]) begin
        move_state_o[e] = JOB_INTERP;
      end else if (match_dec[e] && !dec_i.pass) begin
        move_state_o[e] = JOB_FINAL;
      end else if (match_dec[e] && corr_go) begin
        move_state_o[e] = JOB_CORR;
      end else if (match_result[e] && !corr_result_i.ok) begin
        move_state_o[e] = JOB_FINAL;
      end else if (match_result[e]) begin
        move_state_o[e] = JOB_COMMIT;
      end else if (match_commit[e]) begin
        move_outcome_o[e] = commit_done_i.integrity_ok ? OUTCOME_CORRECTED : OUTCOME_UNCORRECTABLE;
        move_reason_o[e]  = commit_done_i.integrity_ok ? REASON_NONE : REASON_INTEGRITY;
      end else begin
        move_o[e] = 1'b0;
      end
    end
  end

  // Register the commit grant
  logic         commit_go_q;
  brc_job_tag_t commit_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_go_q <= 1'b0;
    end else begin
      commit_go_q <= commit_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_grant) begin
      commit_job_q <= corr_result_i.job;
    end
  end

  assign commit_go_o  = commit_go_q;
  assign commit_job_o = commit_job_q;

  // The decision's polynomials go to the corrector, and the job table keeps the result's counts
  logic unused_fields;
  assign unused_fields = ^{dec_i.index, dec_i.q1_deg, dec_i.q0, dec_i.q1, corr_result_i.err_count,
                           corr_result_i.tv_index};

  // -------------------------------------------------------------------------
  // Load
  //
  // The load takes the READY entry as the job that starts. There is at most one, and a start
  // always takes it, so the expiry stays off the path to the interpolator end sum.

  brc_sched_load #(
      .ENTRIES(ENTRIES)
  ) u_load (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .time_i             (time_i),
      .waiting_i          (waiting),
      .queued_i           (queued),
      .reenc_i            (reenc),
      .ready_i            (ready),
      .interp_i           (interp),
      .started_i          (started),
      .queue_head_i       (queue_head),
      .charge_i           (charge_i),
      .decide_i           (decide_i),
      .corr_i             (corr_span_i),
      .prep_end_i         (prep_end_i),
      .interp_go_i        (interp_go),
      .interp_pick_i      (ready),
      .interp_job_i       (interp_start_o.job),
      .interp_done_valid_i(interp_done_valid_i),
      .interp_done_job_i  (interp_done_job_i),
      .interp_abort_i     (abort_i),
      .interp_abort_job_i (abort_job_i),
      .corr_go_i          (corr_go),
      .corr_pick_i        (match_dec),
      .interp_busy_o      (interp_busy_o),
      .start_base_o       (start_base_o),
      .start_hold_o       (start_hold_o),
      .waiting_charge_o   (waiting_charge_o),
      .decide_max_o       (decide_max_o),
      .corr_max_o         (corr_max_o),
      .charge_min_o       (charge_min_o),
      .corr_free_o        (corr_free_o)
  );

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  function automatic logic older_in(input mask_t pick, input mask_t states,
                                    input mask_t age[ENTRIES]);
    return ((pick & older_any(states, age)) != '0);
  endfunction

  function automatic logic one_hot(input mask_t mask);
    return (mask != '0) && ((mask & (mask - 1'b1)) == '0);
  endfunction

  function automatic logic tag_in(input brc_job_tag_t tag, input mask_t states,
                                  input brc_soft_job_t info[ENTRIES]);
    logic found;
    found = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (states[e] && (info[e].job == tag)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Starts and decisions in admission order
  `BRC_ASSERT(a_reenc_order, !reenc_go || !older_in(reenc_pick, queued, age_i), clk_i, rst_ni)
  `BRC_ASSERT(a_start_order, !interp_go || !older_in(interp_pick, waiting, age_i), clk_i, rst_ni)
  `BRC_ASSERT(a_dec_order, !dec_hit || !older_in(match_dec, interp, age_i), clk_i, rst_ni)

  // One queue head, and one entry named by every start
  `BRC_ASSERT(a_head_one, (queue_head_q & (queue_head_q - 1'b1)) == '0, clk_i, rst_ni)
  `BRC_ASSERT(a_reenc_pick_one, !reenc_go || one_hot(reenc_pick), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_pick_one, !interp_go || one_hot(interp_pick), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_pick_ready, !interp_go || (interp_pick == ready), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_pick_one, !corr_go || one_hot(match_dec), clk_i, rst_ni)

  // Stage occupancy
  `BRC_ASSERT(a_reenc_one, popcount(reenc | ready) <= COUNT_W'(1), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_two, popcount(interp) <= COUNT_W'(2), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_one, popcount(corr | commit) <= COUNT_W'(1), clk_i, rst_ni)
  `BRC_ASSERT(a_one_match, popcount(match_dec) <= COUNT_W'(1), clk_i, rst_ni)

  // Each start leaves its job in the new state a cycle later. The starts are registered here
  // rather than checked with |=> and $past, because the proof flow reads no next-cycle
  // implication in these assertions.
  mask_t        reenc_go_q;
  mask_t        interp_go_q;
  mask_t        corr_go_q;
  brc_job_tag_t reenc_job_q;
  brc_job_tag_t interp_job_q;
  brc_job_tag_t corr_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reenc_go_q   <= '0;
      interp_go_q  <= '0;
      corr_go_q    <= '0;
      reenc_job_q  <= '0;
      interp_job_q <= '0;
      corr_job_q   <= '0;
    end else begin
      reenc_go_q   <= reenc_pick & {ENTRIES{reenc_go}};
      interp_go_q  <= interp_pick & {ENTRIES{interp_go}};
      corr_go_q    <= match_dec & {ENTRIES{corr_go}};
      reenc_job_q  <= reenc_start_o.job;
      interp_job_q <= interp_start_o.job;
      corr_job_q   <= corr_start_o.job;
    end
  end

  `BRC_ASSERT(a_reenc_started, (reenc_go_q == '0) || tag_in(reenc_job_q, reenc_go_q & reenc, info_i
              ), clk_i, rst_ni)
  `BRC_ASSERT(a_interp_started, (interp_go_q == '0) || tag_in(interp_job_q, interp_go_q & interp,
                                                              info_i), clk_i, rst_ni)
  `BRC_ASSERT(a_corr_started, (corr_go_q == '0) || tag_in(corr_job_q, corr_go_q & corr, info_i),
              clk_i, rst_ni)
  `BRC_ASSERT(a_commit_live, !commit_go_o || tag_in(commit_job_o, commit, info_i), clk_i, rst_ni)

  // Messages name a job in the stage that sends them, or one that has just expired. The abort
  // leaves a cycle after the retirement, and a message of its job may come a cycle later still.
  logic         abort_out_q;
  logic         abort_last_q;
  brc_job_tag_t abort_out_job_q;
  brc_job_tag_t abort_last_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_out_q      <= 1'b0;
      abort_last_q     <= 1'b0;
      abort_out_job_q  <= '0;
      abort_last_job_q <= '0;
    end else begin
      abort_out_q      <= abort_i;
      abort_last_q     <= abort_out_q;
      abort_out_job_q  <= abort_job_i;
      abort_last_job_q <= abort_out_job_q;
    end
  end

  // Every value reaches the function as an argument, so that the assertions sample it as they do
  // their other operands
  function automatic logic known_tag(input brc_job_tag_t tag, input mask_t states,
                                     input brc_soft_job_t info[ENTRIES], input logic out_valid,
                                     input brc_job_tag_t out_job, input logic last_valid,
                                     input brc_job_tag_t last_job);
    return tag_in(tag, states, info) || (out_valid && (out_job == tag)) ||
        (last_valid && (last_job == tag));
  endfunction

  mask_t reenc_known;
  mask_t interp_known;
  mask_t corr_known;

  assign reenc_known  = reenc | (final_i & own_i);
  assign interp_known = interp | (final_i & own_i);
  assign corr_known   = corr | (final_i & own_i);

  `BRC_ASSERT(a_reenc_done_tag, !reenc_done_valid_i || known_tag(
              reenc_done_job_i, reenc_known, info_i, abort_out_q, abort_out_job_q, abort_last_q,
              abort_last_job_q), clk_i, rst_ni)
  `BRC_ASSERT(a_dec_tag, !dec_valid_i || known_tag(dec_i.job, interp_known, info_i, abort_out_q,
                                                   abort_out_job_q, abort_last_q, abort_last_job_q
              ), clk_i, rst_ni)
  `BRC_ASSERT(a_result_tag, !corr_result_valid_i || known_tag(
              corr_result_i.job, corr_known, info_i, abort_out_q, abort_out_job_q, abort_last_q,
              abort_last_job_q), clk_i, rst_ni)
  `BRC_ASSERT(a_commit_tag, !commit_done_valid_i || tag_in(commit_done_i.job, commit, info_i),
              clk_i, rst_ni)

  `BRC_COVER(c_interp_two, popcount(interp) == COUNT_W'(2), clk_i, rst_ni)
  `BRC_COVER(c_full, (popcount(interp) == COUNT_W'(2)) && ((corr | commit) != '0) && (ready != '0),
             clk_i, rst_ni)
`endif

endmodule : brc_sched_engine
