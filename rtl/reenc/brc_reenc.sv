// Re-encoder with coordinate transform

`include "brc_assert.svh"

module brc_reenc
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_soft_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          start_valid_i,
    output logic          start_ready_o,
    input  brc_soft_job_t start_i,
    output logic          rec_rd_valid_o,
    output brc_rec_rd_t   rec_rd_o,
    input  brc_rec_row_t  rec_rd_data_i,
    output logic          pt_wr_valid_o,
    output brc_point_t    pt_wr_o,
    output logic          done_valid_o,
    output brc_job_tag_t  done_job_o,
    input  logic          abort_valid_i,
    input  brc_job_tag_t  abort_job_i
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_SOLVE,
    ST_DRAIN
  } state_e;

  // Transform pipeline stages
  typedef struct packed {
    logic last;
    sym_t vprime;
    sym_t error;
  } solve_t;

  typedef struct packed {
    logic last;
    logic erased;
    pos_t pos;
    sym_t hard;
    sym_t second;
    sym_t point;
    sym_t vprime;
  } scale_t;

  typedef struct packed {
    logic last;
    logic erased;
    pos_t pos;
    sym_t hard;
    sym_t second;
    sym_t factor;
  } weight_t;

  state_e                    state_q;
  state_e                    state_d;
  brc_soft_job_t             job_q;
  brc_soft_job_t             job_d;
  logic                      rd_valid_q;
  logic                      rd_valid_d;
  logic          [PAR_W-1:0] rd_row_q;
  logic          [PAR_W-1:0] rd_row_d;
  logic          [PAR_W-1:0] issue_row_q;
  logic          [PAR_W-1:0] issue_row_d;
  logic                      era_start_q;
  logic                      era_start_d;
  logic                      era_abort_q;
  logic                      era_abort_d;
  logic                      solve_valid_q;
  logic                      solve_valid_d;
  logic                      scale_valid_q;
  logic                      scale_valid_d;
  logic                      weight_valid_q;
  logic                      weight_valid_d;
  solve_t                    solve_q;
  solve_t                    solve_d;
  scale_t                    scale_q;
  scale_t                    scale_d;
  weight_t                   weight_q;
  weight_t                   weight_d;
  logic                      pt_valid_q;
  logic                      pt_valid_d;
  logic                      pt_last_q;
  logic                      pt_last_d;
  brc_point_t                pt_q;
  brc_point_t                pt_d;
  logic          [PTS_W-1:0] pt_count_q;
  logic          [PTS_W-1:0] pt_count_d;
  logic                      done_q;
  logic                      done_d;

  logic                      start_fire;
  logic                      abort_hit;
  logic                      issue_last;
  logic                      ld_valid;
  logic                      go;
  logic                      era_busy;
  logic                      era_out_valid;
  logic          [PAR_W-1:0] era_out_index;
  sym_t                      era_out_value;
  sym_t                      era_out_vprime;
  logic                      era_done;
  logic                      era_syn_zero;
  sym_t          [PAR_MAX:0] era_v_coef;
  logic                      era_term_ready;

  assign start_ready_o = (state_q == ST_IDLE);
  assign start_fire = start_valid_i && start_ready_o;
  assign abort_hit = abort_valid_i && (state_q != ST_IDLE) && (abort_job_i == job_q.job);
  assign issue_last = (issue_row_q == job_q.parity - 1'b1);

  // Record reads
  // Rows are read in order while the core loads, and read again, one for each core output, so no
  // copy of the record is kept.
  always_comb begin
    rec_rd_valid_o = 1'b0;
    rec_rd_o.entry = job_q.rec;
    rec_rd_o.row   = '0;
    if (state_q == ST_LOAD) begin
      rec_rd_valid_o = 1'b1;
      rec_rd_o.row   = REC_ROW_W'(issue_row_q);
    end else if (state_q == ST_SOLVE && era_out_valid) begin
      rec_rd_valid_o = 1'b1;
      rec_rd_o.row   = REC_ROW_W'(era_out_index);
    end
  end

  // Load the core one cycle after each read, with go on the last row
  assign ld_valid = rd_valid_q && (state_q != ST_IDLE);
  assign go = ld_valid && (rd_row_q == job_q.parity - 1'b1);

  brc_era_core u_era_core (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (era_start_q),
      .parity_i    (job_q.parity),
      .check_i     (1'b0),
      .ld_valid_i  (ld_valid),
      .ld_index_i  (rd_row_q),
      .ld_pos_i    (rec_rd_data_i.unrel.pos),
      .ld_value_i  (rec_rd_data_i.unrel.hard),
      .ld_syn_i    (rec_rd_data_i.syndrome),
      .term_valid_i(1'b0),
      .term_ready_o(era_term_ready),
      .term_pos_i  ('0),
      .term_value_i('0),
      .go_i        (go),
      .busy_o      (era_busy),
      .out_valid_o (era_out_valid),
      .out_index_o (era_out_index),
      .out_value_o (era_out_value),
      .out_vprime_o(era_out_vprime),
      .done_o      (era_done),
      .syn_zero_o  (era_syn_zero),
      .v_coef_o    (era_v_coef),
      .v_coef_i    ('0),
      .abort_i     (era_abort_q)
  );

  always_comb begin
    state_d     = state_q;
    job_d       = job_q;
    rd_valid_d  = 1'b0;
    rd_row_d    = rd_row_q;
    issue_row_d = issue_row_q;
    era_start_d = 1'b0;
    era_abort_d = 1'b0;
    pt_count_d  = pt_count_q;
    done_d      = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (start_fire) begin
          state_d     = ST_LOAD;
          job_d       = start_i;
          issue_row_d = '0;
          era_start_d = 1'b1;
          pt_count_d  = '0;
        end
      end

      ST_LOAD: begin
        rd_valid_d  = 1'b1;
        rd_row_d    = issue_row_q;
        issue_row_d = issue_row_q + 1'b1;
        if (issue_last) begin
          state_d = ST_SOLVE;
        end
      end

      ST_SOLVE: begin
        if (era_out_valid && (era_out_index == job_q.parity - 1'b1)) begin
          state_d = ST_DRAIN;
        end
      end

      // Report the job once its last point is out
      ST_DRAIN: begin
        if (pt_last_q) begin
          state_d = ST_IDLE;
          done_d  = 1'b1;
        end
      end

      default: ;
    endcase

    if (pt_valid_d) begin
      pt_count_d = pt_count_q + 1'b1;
    end

    // Drop the job and free the core
    if (abort_hit) begin
      state_d     = ST_IDLE;
      rd_valid_d  = 1'b0;
      era_abort_d = 1'b1;
      done_d      = 1'b0;
    end
  end

  // Point pipeline
  always_comb begin
    solve_d         = '0;
    solve_valid_d   = era_out_valid && (state_q == ST_SOLVE);
    solve_d.last    = (era_out_index == job_q.parity - 1'b1);
    solve_d.vprime  = era_out_vprime;
    solve_d.error   = era_out_value;

    scale_d         = '0;
    scale_valid_d   = solve_valid_q;
    scale_d.last    = solve_q.last;
    scale_d.erased  = rec_rd_data_i.unrel.erased;
    scale_d.pos     = rec_rd_data_i.unrel.pos;
    scale_d.hard    = rec_rd_data_i.unrel.hard ^ solve_q.error;
    scale_d.second  = rec_rd_data_i.unrel.second ^ solve_q.error;
    scale_d.point   = brc_gf_rom_pkg::gf_antilog({1'b0, rec_rd_data_i.unrel.pos});
    scale_d.vprime  = solve_q.vprime;

    weight_d        = '0;
    weight_valid_d  = scale_valid_q;
    weight_d.last   = scale_q.last;
    weight_d.erased = scale_q.erased;
    weight_d.pos    = scale_q.pos;
    weight_d.hard   = scale_q.hard;
    weight_d.second = scale_q.second;
    weight_d.factor = gf_mul(scale_q.point, scale_q.vprime);

    pt_valid_d      = weight_valid_q && !weight_q.erased;
    pt_last_d       = weight_valid_q && weight_q.last;
    pt_d.index      = pt_count_q;
    pt_d.pos        = weight_q.pos;
    pt_d.y_hard     = gf_mul(weight_q.hard, weight_q.factor);
    pt_d.y_second   = gf_mul(weight_q.second, weight_q.factor);

    if (abort_hit || state_q == ST_IDLE) begin
      solve_valid_d  = 1'b0;
      scale_valid_d  = 1'b0;
      weight_valid_d = 1'b0;
      pt_valid_d     = 1'b0;
      pt_last_d      = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      job_q          <= '0;
      rd_valid_q     <= 1'b0;
      rd_row_q       <= '0;
      issue_row_q    <= '0;
      era_start_q    <= 1'b0;
      era_abort_q    <= 1'b0;
      solve_valid_q  <= 1'b0;
      scale_valid_q  <= 1'b0;
      weight_valid_q <= 1'b0;
      pt_valid_q     <= 1'b0;
      pt_last_q      <= 1'b0;
      pt_count_q     <= '0;
      done_q         <= 1'b0;
    end else begin
      state_q        <= state_d;
      job_q          <= job_d;
      rd_valid_q     <= rd_valid_d;
      rd_row_q       <= rd_row_d;
      issue_row_q    <= issue_row_d;
      era_start_q    <= era_start_d;
      era_abort_q    <= era_abort_d;
      solve_valid_q  <= solve_valid_d;
      scale_valid_q  <= scale_valid_d;
      weight_valid_q <= weight_valid_d;
      pt_valid_q     <= pt_valid_d;
      pt_last_q      <= pt_last_d;
      pt_count_q     <= pt_count_d;
      done_q         <= done_d;
    end
  end

  // Pipeline data
  always_ff @(posedge clk_i) begin
    solve_q  <= solve_d;
    scale_q  <= scale_d;
    weight_q <= weight_d;
    pt_q     <= pt_d;
  end

  // Core results that the re-encoder does not use
  logic unused_era;
  assign unused_era    = ^{era_syn_zero, era_v_coef, era_term_ready};

  assign pt_wr_valid_o = pt_valid_q;
  assign pt_wr_o       = pt_q;
  assign done_valid_o  = done_q;
  assign done_job_o    = job_q.job;

  // Protocol checks
`ifndef BRC_NO_ASSERT
  logic job_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (start_fire) begin
      job_open_q <= 1'b1;
    end else if (abort_hit || done_valid_o) begin
      job_open_q <= 1'b0;
    end
  end

  `BRC_ASSERT(a_done_once, done_valid_o |-> job_open_q, clk_i, rst_ni)
`endif

  `BRC_ASSERT(a_start_hold, start_valid_i && !start_ready_o |=> start_valid_i, clk_i, rst_ni)
  `BRC_ASSERT(a_parity_legal,
              start_fire |-> (start_i.parity >= PAR_W'(2)) && (start_i.parity <= PAR_W'(PAR_MAX)),
              clk_i, rst_ni)
  `BRC_ASSERT(a_points_legal,
              start_fire |-> (PAR_W'(start_i.points) + start_i.rho) == start_i.parity, clk_i,
              rst_ni)
  `BRC_ASSERT(a_row_bound, ld_valid |-> rd_row_q < job_q.parity, clk_i, rst_ni)
  `BRC_ASSERT(a_core_idle_at_start, era_start_q |-> !era_busy, clk_i, rst_ni)
  `BRC_ASSERT(a_point_bound, pt_wr_valid_o |-> pt_wr_o.index < job_q.points, clk_i, rst_ni)
  `BRC_ASSERT(a_point_count, done_valid_o |-> pt_count_q == job_q.points, clk_i, rst_ni)
  `BRC_ASSERT(a_core_done_first, done_valid_o |-> !era_busy, clk_i, rst_ni)
  `BRC_ASSERT(a_points_before_done, done_valid_o |-> !pt_wr_valid_o, clk_i, rst_ni)
  `BRC_ASSERT(a_core_done_drain, era_done |-> (state_q == ST_DRAIN) || era_abort_q, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_start_ready_known, start_ready_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rd_valid_known, rec_rd_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_pt_valid_known, pt_wr_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, done_valid_o, clk_i, rst_ni)
  `BRC_COVER(c_abort_busy, abort_hit && state_q == ST_SOLVE, clk_i, rst_ni)
  `BRC_COVER(c_start_after_done, start_fire && $past(done_valid_o), clk_i, rst_ni)

endmodule : brc_reenc
