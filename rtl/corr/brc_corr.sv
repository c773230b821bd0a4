// Soft-path corrector

`include "brc_assert.svh"

module brc_corr
  import brc_pkg::*;
  import brc_soft_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Start
    input  logic          start_valid_i,
    output logic          start_ready_o,
    input  brc_soft_job_t start_i,
    input  brc_decision_t dec_i,

    // Record read port
    output logic         rec_rd_valid_o,
    output brc_rec_rd_t  rec_rd_o,
    input  brc_rec_row_t rec_rd_data_i,

    // Checked result
    output logic             result_valid_o,
    output brc_corr_result_t result_o,

    // Commit
    input  logic                         commit_go_i,
    input  brc_job_tag_t                 commit_job_i,
    output logic                         cm_rd_valid_o,
    output logic             [JOB_W-1:0] cm_rd_slot_o,
    output logic             [ROW_W-1:0] cm_rd_row_o,
    input  brc_store_row_t               cm_rd_data_i,
    output logic                         cm_wr_valid_o,
    output brc_store_wr_t                cm_wr_o,
    output logic                         commit_done_valid_o,
    output brc_commit_done_t             commit_done_o,

    // Abort
    input logic         abort_valid_i,
    input brc_job_tag_t abort_job_i
);

  localparam int CORR_MAX = PAR_MAX / 2;
  localparam int CORR_W = $clog2(CORR_MAX + 1);
  localparam int COUNT_W = ERRCNT_W;
  localparam int TERM_PORTS = 2;
  localparam int SOLVE_PORT = 0;
  localparam int CHECK_PORT = 1;

  // Terms a fold of the erasure-decoder core takes at once
  localparam int TERM_BANK = 16;

  typedef enum logic [3:0] {
    CORR_IDLE        = 4'd0,
    CORR_LOAD        = 4'd1,
    CORR_CHIEN       = 4'd2,
    CORR_TERMS       = 4'd3,
    CORR_SOLVE       = 4'd4,
    CORR_CHECK_TERMS = 4'd5,
    CORR_CHECK_WAIT  = 4'd6,
    CORR_HOLD        = 4'd7,
    CORR_COMMIT      = 4'd8
  } corr_state_e;

  // Job
  corr_state_e                                  state_q;
  corr_state_e                                  state_d;
  logic                                         ready_q;
  brc_soft_job_t                                job_q;
  logic                                         pass_q;
  logic             [      TV_W-1:0]            index_q;
  logic             [      TV_W-1:0]            mask_q;
  logic             [     PTS_W-1:0]            limit;
  logic                                         accept;
  logic                                         drop;
  logic                                         held;

  // Unreliable entries
  pos_t             [   PAR_MAX-1:0]            rbar_pos;

  // Record reader
  logic                                         rd_active_q;
  logic             [     PAR_W-1:0]            rd_row_q;
  logic                                         row_valid_q;
  logic             [     PAR_W-1:0]            row_index_q;
  logic                                         rd_idle;

  // Polynomials and Chien search
  sym_t             [     PAR_MAX:0]            v_coef;
  logic                                         vpoly_busy;
  logic                                         chien_start;
  logic                                         chien_busy;
  logic                                         chien_corr_valid;
  pos_t                                         chien_corr_pos;
  sym_t                                         chien_corr_value;
  logic                                         chien_done;
  logic                                         chien_final_q;

  // Change list
  logic             [    CORR_W-1:0]            corr_count;
  logic                                         corr_overflow;
  logic                                         rbar_wr;
  sym_t                                         rbar_change;
  logic             [     PAR_W-1:0]            rbar_avail_q;
  logic             [TERM_PORTS-1:0]            term_rbar;
  logic             [TERM_PORTS-1:0]            term_pad;
  pos_t             [TERM_PORTS-1:0]            feed_pos;
  sym_t             [TERM_PORTS-1:0]            feed_value;
  logic             [TERM_PORTS-1:0][PAR_W-1:0] term_index;
  pos_t             [TERM_PORTS-1:0]            term_pos;
  sym_t             [TERM_PORTS-1:0]            term_value;
  logic             [TERM_PORTS-1:0]            term_valid;
  logic             [TERM_PORTS-1:0]            term_ready;
  logic             [TERM_PORTS-1:0]            term_done;
  logic                                         lookup_valid;
  logic             [     ROW_W-1:0]            lookup_addr;
  sym_t             [     LANES-1:0]            lookup;

  // Erasure-decoder cores, one solving the unreliable set and one checking the syndromes
  logic                                         era_start_q;
  logic                                         era_abort;
  logic                                         solve_go;
  logic                                         solve_busy;
  logic                                         solve_out_valid;
  logic             [     PAR_W-1:0]            solve_out_index;
  sym_t                                         solve_out_value;
  sym_t                                         solve_out_vprime;
  logic                                         solve_done;
  logic                                         check_go;
  logic                                         check_busy;
  logic                                         check_out_valid;
  logic                                         check_done;
  logic                                         check_syn_zero;

  // The check core returns no values, and the solve core no syndrome verdict and only the V(x)
  // it was given
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         solve_syn_zero;
  sym_t             [     PAR_MAX:0]            solve_v_coef;
  logic             [     PAR_W-1:0]            check_out_index;
  sym_t                                         check_out_value;
  sym_t                                         check_out_vprime;
  sym_t             [     PAR_MAX:0]            check_v_coef;
  /* verilator lint_on UNUSEDSIGNAL */

  // Final values of the unreliable set
  logic                                         out_valid;
  logic             [     PAR_W-1:0]            out_index;
  logic                                         out_off_tv;
  logic                                         solve_done_q;
  logic             [   COUNT_W-1:0]            dist_q;
  logic             [   COUNT_W-1:0]            dist_d;
  logic             [   COUNT_W-1:0]            changed_q;
  logic             [   COUNT_W-1:0]            changed_d;
  logic             [   COUNT_W-1:0]            distance;
  logic                                         corr_fit;

  // Result and commit
  logic                                         finish;
  logic                                         finish_ok;
  logic                                         result_valid_q;
  brc_corr_result_t                             result_q;
  logic                                         commit_start;
  logic                                         commit_busy;
  logic                                         commit_done;
  logic                                         commit_ok;
  logic                                         commit_done_valid_q;
  brc_commit_done_t                             commit_done_q;
  logic             [  ROWCNT_W-1:0]            rows;
  logic             [    FILL_W-1:0]            fill;

  assign accept = start_valid_i && start_ready_o;
  assign start_ready_o = ready_q;
  assign held = state_q != CORR_IDLE && state_q != CORR_COMMIT;
  assign drop = abort_valid_i && held && abort_job_i == job_q.job;
  assign limit = job_q.points >> 1;

  // Capture the job and its decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q   <= '0;
      pass_q  <= 1'b0;
      index_q <= '0;
      mask_q  <= '0;
    end else if (accept) begin
      job_q   <= start_i;
      pass_q  <= dec_i.pass;
      index_q <= dec_i.index;
      mask_q  <= gray(dec_i.index);
    end
  end

  // Read the record rows, one a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_row_q    <= '0;
      row_valid_q <= 1'b0;
      row_index_q <= '0;
    end else begin
      if (drop) begin
        rd_active_q <= 1'b0;
      end else if (accept) begin
        rd_active_q <= 1'b1;
        rd_row_q    <= '0;
      end else if (rd_active_q) begin
        rd_row_q <= rd_row_q + 1'b1;
        if (rd_row_q == job_q.parity - 1'b1) begin
          rd_active_q <= 1'b0;
        end
      end
      row_valid_q <= rd_active_q && !drop;
      row_index_q <= rd_row_q;
    end
  end

  assign rec_rd_valid_o = rd_active_q;
  assign rec_rd_o.entry = job_q.rec;
  assign rec_rd_o.row = REC_ROW_W'(rd_row_q);
  assign rd_idle = !rd_active_q && !row_valid_q;

  // Keep the unreliable set and the test vector, and return each final value with them
  brc_corr_unreliable u_unreliable (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (accept),
      .eta_i        (job_q.eta_job),
      .mask_i       (mask_q),
      .row_valid_i  (row_valid_q),
      .row_index_i  (row_index_q),
      .row_i        (rec_rd_data_i.unrel),
      .pos_o        (rbar_pos),
      .value_valid_i(solve_out_valid && state_q == CORR_SOLVE && !drop),
      .value_index_i(solve_out_index),
      .value_i      (solve_out_value),
      .out_valid_o  (out_valid),
      .out_index_o  (out_index),
      .out_change_o (rbar_change),
      .out_off_tv_o (out_off_tv)
  );

  // Build V(x) from the positions as they arrive
  brc_corr_vpoly u_vpoly (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (accept),
      .factor_valid_i(row_valid_q),
      .factor_pos_i  (rec_rd_data_i.unrel.pos),
      .busy_o        (vpoly_busy),
      .coef_o        (v_coef)
  );

  // Serial Chien search
  brc_corr_chien u_chien (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (accept),
      .start_i     (chien_start),
      .abort_i     (drop),
      .n_i         (start_i.n),
      .q0_i        (dec_i.q0),
      .q1_i        (dec_i.q1),
      .v_i         (v_coef),
      .rbar_pos_i  (rbar_pos),
      .rbar_count_i(job_q.parity),
      .busy_o      (chien_busy),
      .corr_valid_o(chien_corr_valid),
      .corr_pos_o  (chien_corr_pos),
      .corr_value_o(chien_corr_value),
      .done_o      (chien_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chien_final_q <= 1'b0;
    end else if (accept) begin
      chien_final_q <= 1'b0;
    end else if (chien_done) begin
      chien_final_q <= 1'b1;
    end
  end

  // Changes of the job
  brc_corr_change #(
      .CORR_MAX  (CORR_MAX),
      .TERM_PORTS(TERM_PORTS)
  ) u_change (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (accept),
      .corr_wr_i      (chien_corr_valid),
      .corr_pos_i     (chien_corr_pos),
      .corr_value_i   (chien_corr_value),
      .corr_count_o   (corr_count),
      .corr_overflow_o(corr_overflow),
      .rbar_wr_i      (rbar_wr),
      .rbar_index_i   (out_index),
      .rbar_value_i   (rbar_change),
      .rbar_pos_i     (rbar_pos),
      .rbar_count_i   (job_q.parity),
      .term_rbar_i    (term_rbar),
      .term_index_i   (term_index),
      .term_pos_o     (term_pos),
      .term_value_o   (term_value),
      .lookup_valid_i (lookup_valid),
      .lookup_addr_i  (lookup_addr),
      .lookup_o       (lookup)
  );

  // Feed the corrections to the solve core as the search finds them
  brc_corr_terms #(
      .WITH_RBAR(1'b0),
      .CORR_MAX (CORR_MAX),
      .BANK     (TERM_BANK)
  ) u_solve_terms (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (chien_start),
      .stop_i      (drop || finish || solve_go),
      .corr_count_i(corr_count),
      .corr_final_i(chien_final_q),
      .rbar_avail_i(rbar_avail_q),
      .parity_i    (job_q.parity),
      .ready_i     (term_ready[SOLVE_PORT]),
      .valid_o     (term_valid[SOLVE_PORT]),
      .pad_o       (term_pad[SOLVE_PORT]),
      .rbar_o      (term_rbar[SOLVE_PORT]),
      .index_o     (term_index[SOLVE_PORT]),
      .done_o      (term_done[SOLVE_PORT])
  );

  // Feed the corrections and then every solved change to the check core
  brc_corr_terms #(
      .WITH_RBAR(1'b1),
      .CORR_MAX (CORR_MAX),
      .BANK     (TERM_BANK)
  ) u_check_terms (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (chien_start),
      .stop_i      (drop || finish || check_go),
      .corr_count_i(corr_count),
      .corr_final_i(chien_final_q),
      .rbar_avail_i(rbar_avail_q),
      .parity_i    (job_q.parity),
      .ready_i     (term_ready[CHECK_PORT]),
      .valid_o     (term_valid[CHECK_PORT]),
      .pad_o       (term_pad[CHECK_PORT]),
      .rbar_o      (term_rbar[CHECK_PORT]),
      .index_o     (term_index[CHECK_PORT]),
      .done_o      (term_done[CHECK_PORT])
  );

  // Padding terms are zero at position 0
  always_comb begin
    for (int port = 0; port < TERM_PORTS; port++) begin
      feed_pos[port]   = term_pad[port] ? '0 : term_pos[port];
      feed_value[port] = term_pad[port] ? '0 : term_value[port];
    end
  end

  // The fold adds every loaded value into the syndromes. The solve core loads the hard symbols,
  // which removes them, and the check core loads zeros and gets every change as a term. The
  // solve core takes V(x) from the record read instead of building it after its folds.
  brc_era_core #(
      .VPOLY_IN(1'b1)
  ) u_solve (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (era_start_q),
      .parity_i    (job_q.parity),
      .check_i     (1'b0),
      .ld_valid_i  (row_valid_q),
      .ld_index_i  (row_index_q),
      .ld_pos_i    (rec_rd_data_i.unrel.pos),
      .ld_value_i  (rec_rd_data_i.unrel.hard),
      .ld_syn_i    (rec_rd_data_i.syndrome),
      .term_valid_i(term_valid[SOLVE_PORT]),
      .term_ready_o(term_ready[SOLVE_PORT]),
      .term_pos_i  (feed_pos[SOLVE_PORT]),
      .term_value_i(feed_value[SOLVE_PORT]),
      .go_i        (solve_go),
      .busy_o      (solve_busy),
      .out_valid_o (solve_out_valid),
      .out_index_o (solve_out_index),
      .out_value_o (solve_out_value),
      .out_vprime_o(solve_out_vprime),
      .done_o      (solve_done),
      .syn_zero_o  (solve_syn_zero),
      .v_coef_o    (solve_v_coef),
      .v_coef_i    (v_coef),
      .abort_i     (era_abort)
  );

  brc_era_core u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (era_start_q),
      .parity_i    (job_q.parity),
      .check_i     (1'b1),
      .ld_valid_i  (row_valid_q),
      .ld_index_i  (row_index_q),
      .ld_pos_i    (rec_rd_data_i.unrel.pos),
      .ld_value_i  ('0),
      .ld_syn_i    (rec_rd_data_i.syndrome),
      .term_valid_i(term_valid[CHECK_PORT]),
      .term_ready_o(term_ready[CHECK_PORT]),
      .term_pos_i  (feed_pos[CHECK_PORT]),
      .term_value_i(feed_value[CHECK_PORT]),
      .go_i        (check_go),
      .busy_o      (check_busy),
      .out_valid_o (check_out_valid),
      .out_index_o (check_out_index),
      .out_value_o (check_out_value),
      .out_vprime_o(check_out_vprime),
      .done_o      (check_done),
      .syn_zero_o  (check_syn_zero),
      .v_coef_o    (check_v_coef),
      .v_coef_i    ('0),
      .abort_i     (era_abort)
  );

  // Clear both cores when the job ends before they do
  assign era_abort = drop || finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      era_start_q <= 1'b0;
    end else begin
      era_start_q <= accept;
    end
  end

  // Align the end of the solve with its last value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_done_q <= 1'b0;
    end else begin
      solve_done_q <= solve_done && state_q == CORR_SOLVE && !drop;
    end
  end

  assign rbar_wr = out_valid;

  // Count the values off the test vector at reliable positions, and the changes
  always_comb begin
    dist_d    = dist_q;
    changed_d = changed_q;
    if (out_valid) begin
      if (out_off_tv) begin
        dist_d = dist_q + 1'b1;
      end
      if (rbar_change != '0) begin
        changed_d = changed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dist_q       <= '0;
      changed_q    <= '0;
      rbar_avail_q <= '0;
    end else if (accept) begin
      dist_q       <= '0;
      changed_q    <= '0;
      rbar_avail_q <= '0;
    end else begin
      dist_q    <= dist_d;
      changed_q <= changed_d;
      if (rbar_wr) begin
        rbar_avail_q <= out_index + 1'b1;
      end
    end
  end

  assign corr_fit = !corr_overflow && (COUNT_W'(corr_count) <= COUNT_W'(limit));
  assign distance = COUNT_W'(corr_count) + dist_d;

  // Sequence the job
  always_comb begin
    state_d      = state_q;
    chien_start  = 1'b0;
    solve_go     = 1'b0;
    check_go     = 1'b0;
    finish       = 1'b0;
    finish_ok    = 1'b0;
    commit_start = 1'b0;

    unique case (state_q)
      CORR_IDLE: begin
        if (accept) begin
          state_d = CORR_LOAD;
        end
      end

      CORR_LOAD: begin
        if (rd_idle && !vpoly_busy) begin
          chien_start = 1'b1;
          state_d     = CORR_CHIEN;
        end
      end

      CORR_CHIEN: begin
        if (chien_done) begin
          state_d = CORR_TERMS;
        end
      end

      // More corrections than the radius fail before the solve
      CORR_TERMS: begin
        if (!corr_fit || !pass_q) begin
          finish  = 1'b1;
          state_d = CORR_IDLE;
        end else if (term_done[SOLVE_PORT]) begin
          solve_go = 1'b1;
          state_d  = CORR_SOLVE;
        end
      end

      CORR_SOLVE: begin
        if (solve_done_q) begin
          if (distance > COUNT_W'(limit)) begin
            finish  = 1'b1;
            state_d = CORR_IDLE;
          end else begin
            state_d = CORR_CHECK_TERMS;
          end
        end
      end

      CORR_CHECK_TERMS: begin
        if (term_done[CHECK_PORT]) begin
          check_go = 1'b1;
          state_d  = CORR_CHECK_WAIT;
        end
      end

      CORR_CHECK_WAIT: begin
        if (check_done) begin
          finish    = 1'b1;
          finish_ok = check_syn_zero;
          state_d   = check_syn_zero ? CORR_HOLD : CORR_IDLE;
        end
      end

      CORR_HOLD: begin
        if (commit_go_i && commit_job_i == job_q.job) begin
          commit_start = 1'b1;
          state_d      = CORR_COMMIT;
        end
      end

      CORR_COMMIT: begin
        if (commit_done) begin
          state_d = CORR_IDLE;
        end
      end

      default: begin
        state_d = CORR_IDLE;
      end
    endcase

    // An abort wins over every step but the commit
    if (drop) begin
      state_d      = CORR_IDLE;
      chien_start  = 1'b0;
      solve_go     = 1'b0;
      check_go     = 1'b0;
      finish       = 1'b0;
      commit_start = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CORR_IDLE;
      ready_q <= 1'b0;
    end else begin
      state_q <= state_d;
      ready_q <= state_d == CORR_IDLE;
    end
  end

  // Report the checked result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      result_valid_q <= finish;
      if (finish) begin
        result_q.job       <= job_q.job;
        result_q.ok        <= finish_ok;
        result_q.err_count <= ERRCNT_W'(corr_count) + changed_q;
        result_q.tv_index  <= index_q;
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;

  // Commit pass
  assign rows           = ROWCNT_W'(({2'b00, job_q.n} + (N_W + 2)'(LANES - 1)) >> 2);
  assign fill           = FILL_W'(-job_q.n);

  brc_corr_commit u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (commit_start),
      .slot_i        (job_q.job.id),
      .rows_i        (rows),
      .fill_i        (fill),
      .parity_i      (job_q.parity),
      .rel_keep_i    (job_q.rel_keep),
      .rel_fix_i     (job_q.rel_fix),
      .lookup_valid_o(lookup_valid),
      .lookup_addr_o (lookup_addr),
      .lookup_i      (lookup),
      .cm_rd_valid_o (cm_rd_valid_o),
      .cm_rd_slot_o  (cm_rd_slot_o),
      .cm_rd_row_o   (cm_rd_row_o),
      .cm_rd_data_i  (cm_rd_data_i),
      .cm_wr_valid_o (cm_wr_valid_o),
      .cm_wr_o       (cm_wr_o),
      .busy_o        (commit_busy),
      .done_o        (commit_done),
      .integrity_ok_o(commit_ok)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_valid_q <= 1'b0;
      commit_done_q       <= '0;
    end else begin
      commit_done_valid_q <= commit_done;
      if (commit_done) begin
        commit_done_q.job          <= job_q.job;
        commit_done_q.integrity_ok <= commit_ok;
      end
    end
  end

  assign commit_done_valid_o = commit_done_valid_q;
  assign commit_done_o       = commit_done_q;

  // Handshakes
  `BRC_ASSERT_KNOWN(a_start_valid_known, start_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_go_known, commit_go_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_abort_known, abort_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_result_known, result_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, commit_done_valid_o, clk_i, rst_ni)
`ifndef BRC_NO_ASSERT
  a_start_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i && !start_ready_o |=> start_valid_i && $stable(
      start_i
  ) && $stable(
      dec_i
  ))
  else $error("%m: a_start_hold");
`endif
  `BRC_ASSERT(
      a_start_legal,
      accept |-> start_i.parity != '0 && start_i.parity <= PAR_W'(PAR_MAX) && start_i.n != '0 && start_i.n <= N_W'(N_MAX),
      clk_i, rst_ni)
  `BRC_ASSERT(a_job_points, held |-> PAR_W'(job_q.points) + job_q.rho == job_q.parity, clk_i,
              rst_ni)

  // One result per start, and only from a held job
`ifndef BRC_NO_ASSERT
  logic job_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (accept) begin
      job_open_q <= 1'b1;
    end else if (finish || drop) begin
      job_open_q <= 1'b0;
    end
  end

  `BRC_ASSERT(a_start_closed, accept |-> !job_open_q, clk_i, rst_ni)
  `BRC_ASSERT(a_one_result, finish |-> job_open_q, clk_i, rst_ni)

  // Count the cycles of a job from the cycle in which its start is accepted. The scheduler
  // grants a commit one cycle after the result, so hold cycles past that one are not counted.
  job_span_t                  corr_elapsed_q;
  logic                       hold_wait_q;
  job_span_t                  corr_bound;
  logic      [JOB_SPAN_W-1:0] commit_allowance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_elapsed_q <= '0;
      hold_wait_q    <= 1'b0;
    end else if (accept) begin
      corr_elapsed_q <= job_span_t'(1);
      hold_wait_q    <= 1'b0;
    end else if (state_q != CORR_IDLE) begin
      if (!(state_q == CORR_HOLD && hold_wait_q && !commit_start)) begin
        corr_elapsed_q <= corr_elapsed_q + 1'b1;
      end
      hold_wait_q <= state_q == CORR_HOLD;
    end
  end

  assign corr_bound       = corr_time(job_q.n, job_q.parity, job_q.rho);
  assign commit_allowance = JOB_SPAN_W'(rows) + JOB_SPAN_W'(16);

  // The result by T_corr less the commit's ceil(n/4) + 16, the end of the commit by T_corr
  `BRC_ASSERT(a_result_time, result_valid_o |-> corr_elapsed_q + commit_allowance <= corr_bound,
              clk_i, rst_ni)
  `BRC_ASSERT(a_commit_time, commit_done_valid_o |-> corr_elapsed_q <= corr_bound, clk_i, rst_ni)
`endif
  `BRC_ASSERT(a_result_held, finish |-> held, clk_i, rst_ni)
  `BRC_ASSERT(a_result_ok_hold, result_valid_o && result_o.ok |-> state_q == CORR_HOLD, clk_i,
              rst_ni)
  `BRC_ASSERT(a_result_fail_free, result_valid_o && !result_o.ok |-> state_q == CORR_IDLE, clk_i,
              rst_ni)

  // The store is touched only by a commit that was granted
  `BRC_ASSERT(a_commit_granted,
              commit_start |-> commit_go_i && commit_job_i == job_q.job && state_q == CORR_HOLD,
              clk_i, rst_ni)
  `BRC_ASSERT(a_store_in_commit, cm_rd_valid_o || cm_wr_valid_o |-> state_q == CORR_COMMIT, clk_i,
              rst_ni)
  `BRC_ASSERT(a_store_slot, cm_wr_valid_o |-> cm_wr_o.slot == job_q.job.id, clk_i, rst_ni)
  `BRC_ASSERT(a_commit_busy, state_q == CORR_COMMIT |-> commit_busy, clk_i, rst_ni)

  // Core and Chien sequencing
  `BRC_ASSERT(a_chien_idle, chien_start |-> !chien_busy, clk_i, rst_ni)
  `BRC_ASSERT(a_corr_in_chien, chien_corr_valid |-> state_q == CORR_CHIEN, clk_i, rst_ni)
  `BRC_ASSERT(a_out_in_range, out_valid |-> out_index < job_q.parity, clk_i, rst_ni)
  `BRC_ASSERT(a_rows_before_out, !(row_valid_q && solve_out_valid && state_q == CORR_SOLVE), clk_i,
              rst_ni)
  `BRC_ASSERT(a_out_order, out_valid |-> out_index == rbar_avail_q, clk_i, rst_ni)

  // The solve core copies V(x) when its last fold ends, which comes after its go and so in
  // CORR_SOLVE. Every row must be read and its factor applied by then.
  `BRC_ASSERT(a_solve_v_ready, state_q == CORR_SOLVE |-> rd_idle && !vpoly_busy, clk_i, rst_ni)
  `BRC_ASSERT(a_solve_vprime, solve_out_valid && state_q == CORR_SOLVE |-> solve_out_vprime != '0,
              clk_i, rst_ni)
  `BRC_ASSERT(a_solve_go_busy, solve_go |-> solve_busy, clk_i, rst_ni)
  `BRC_ASSERT(a_check_go_busy, check_go |-> check_busy, clk_i, rst_ni)
  `BRC_ASSERT(a_check_quiet, !check_out_valid, clk_i, rst_ni)
  `BRC_ASSERT(a_check_after_solve, check_done |-> state_q == CORR_CHECK_WAIT, clk_i, rst_ni)

  `BRC_COVER(c_abort_held, drop, clk_i, rst_ni)
  `BRC_COVER(c_abort_hold, drop && state_q == CORR_HOLD, clk_i, rst_ni)
  `BRC_COVER(c_abort_check, drop && state_q == CORR_CHECK_WAIT, clk_i, rst_ni)

  // The scheduler starts only a passing decision, and the selector passes only a q1 of degree at
  // most half the points, so no more roots than that lie in R and the radius check never fails
  `BRC_ASSERT(a_within_radius, state_q == CORR_TERMS |-> pass_q && corr_fit, clk_i, rst_ni)

  `BRC_COVER(c_fail_distance, finish && state_q == CORR_SOLVE, clk_i, rst_ni)
  `BRC_COVER(c_fail_syndrome, finish && !finish_ok && state_q == CORR_CHECK_WAIT, clk_i, rst_ni)
  `BRC_COVER(c_go_other_tag, commit_go_i && state_q == CORR_HOLD && commit_job_i != job_q.job,
             clk_i, rst_ni)
  `BRC_COVER(c_check_term_stall, term_valid[CHECK_PORT] && !term_ready[CHECK_PORT], clk_i, rst_ni)

endmodule : brc_corr
