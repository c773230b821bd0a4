// Interpolators and point buffers

`include "brc_assert.svh"

module brc_interp
  import brc_pkg::*;
  import brc_gf_rom_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int P = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  pt_wr_valid_i,
    input  brc_point_t            pt_wr_i,
    input  logic                  load_done_i,
    input  brc_job_tag_t          load_job_i,
    output logic                  load_free_o,
    input  logic                  start_valid_i,
    output logic                  start_ready_o,
    input  brc_soft_job_t         start_i,
    output logic                  done_valid_o,
    output brc_job_tag_t          done_job_o,
    output logic          [P-1:0] snap_valid_o,
    input  logic          [P-1:0] snap_ready_i,
    output brc_snap_t     [P-1:0] snap_o,
    input  logic          [P-1:0] stop_i,
    input  logic                  abort_valid_i,
    input  brc_job_tag_t          abort_job_i
);

  localparam int INTERPS_LOG2 = $clog2(P);

  if (P != 1 && P != 2 && P != 4 && P != 8) begin : gen_bad_p
    $error("brc_interp: P must be 1, 2, 4 or 8");
  end

  // Load buffer, written by the re-encoder
  sym_t         [PTS_MAX-1:0] load_a_q;
  sym_t         [ETA_MAX-1:0] load_a_inv_q;
  sym_t         [PTS_MAX-1:0] load_hard_q;
  sym_t         [PTS_MAX-1:0] load_second_q;
  logic                       load_full_q;
  brc_job_tag_t               load_job_q;

  // Active buffer of the running job
  sym_t         [PTS_MAX-1:0] active_a_q;
  sym_t         [ETA_MAX-1:0] active_a_inv_q;
  sym_t         [PTS_MAX-1:0] active_hard_q;
  sym_t         [PTS_MAX-1:0] active_second_q;
  brc_job_tag_t               job_q;
  logic         [  PTS_W-1:0] points_q;
  logic         [  ETA_W-1:0] eta_job_q;
  logic                       running_q;
  logic                       done_valid_q;
  brc_job_tag_t               done_job_q;

  logic                       start_fire;
  logic                       abort_running;
  logic                       abort_loaded;
  logic                       abort_starting;
  logic                       abort_finishing;
  logic                       done_fire;
  logic         [      P-1:0] core_idle;
  logic                       core_start;
  logic         [  PTS_W-1:0] core_points;
  logic         [  ETA_W-1:0] core_eta_job;

  assign start_ready_o   = load_full_q && !running_q;
  assign start_fire      = start_valid_i && start_ready_o;
  assign load_free_o     = !load_full_q;

  // Match the abort tag against the running, loaded, starting and finishing jobs
  assign abort_running   = abort_valid_i && running_q && (abort_job_i == job_q);
  assign abort_loaded    = abort_valid_i && load_full_q && (abort_job_i == load_job_q);
  assign abort_starting  = abort_valid_i && (abort_job_i == start_i.job);
  assign abort_finishing = abort_valid_i && (abort_job_i == load_job_i);

  assign done_fire       = running_q && (&core_idle) && !abort_running;

  // Start the interpolators in the transfer cycle. They read the active points from the next cycle on.
  assign core_start      = start_fire && !abort_starting;
  assign core_points     = start_fire ? start_i.points : points_q;
  assign core_eta_job    = start_fire ? start_i.eta_job : eta_job_q;

  // Write points with alpha^pos, and alpha^(-pos) for the ranked ones
  always_ff @(posedge clk_i) begin
    if (pt_wr_valid_i) begin
      load_a_q[pt_wr_i.index]      <= gf_antilog(brc_pkg::SYM_W'(pt_wr_i.pos));
      load_hard_q[pt_wr_i.index]   <= pt_wr_i.y_hard;
      load_second_q[pt_wr_i.index] <= pt_wr_i.y_second;
      if (pt_wr_i.index < PTS_W'(ETA_MAX)) begin
        load_a_inv_q[pt_wr_i.index[ETA_W-1:0]] <=
            gf_antilog(brc_pkg::SYM_W'(brc_gf_pkg::GF_ORDER) - brc_pkg::SYM_W'(pt_wr_i.pos));
      end
    end
  end

  // Move the loaded points into the interpolators at the start transfer
  always_ff @(posedge clk_i) begin
    if (start_fire) begin
      active_a_q      <= load_a_q;
      active_a_inv_q  <= load_a_inv_q;
      active_hard_q   <= load_hard_q;
      active_second_q <= load_second_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_full_q  <= 1'b0;
      load_job_q   <= '0;
      job_q        <= '0;
      points_q     <= '0;
      eta_job_q    <= '0;
      running_q    <= 1'b0;
      done_valid_q <= 1'b0;
      done_job_q   <= '0;
    end else begin
      done_valid_q <= done_fire;
      if (done_fire) begin
        done_job_q <= job_q;
      end

      if (start_fire) begin
        load_full_q <= 1'b0;
      end else if (load_done_i && !abort_finishing) begin
        load_full_q <= 1'b1;
        load_job_q  <= load_job_i;
      end else if (abort_loaded) begin
        load_full_q <= 1'b0;
      end

      if (start_fire) begin
        job_q     <= start_i.job;
        points_q  <= start_i.points;
        eta_job_q <= start_i.eta_job;
        running_q <= !abort_starting;
      end else if (abort_running || done_fire) begin
        running_q <= 1'b0;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_job_o   = done_job_q;

  // Interpolators
  for (genvar g = 0; g < P; g++) begin : gen_core
    brc_interp_core #(
        .INTERP_INDEX(g),
        .INTERPS_LOG2(INTERPS_LOG2)
    ) u_core (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (core_start),
        .job_i         (job_q),
        .points_i      (core_points),
        .eta_job_i     (core_eta_job),
        .kill_i        (abort_running),
        .stop_i        (stop_i[g]),
        .point_a_i     (active_a_q),
        .point_a_inv_i (active_a_inv_q),
        .point_hard_i  (active_hard_q),
        .point_second_i(active_second_q),
        .idle_o        (core_idle[g]),
        .snap_valid_o  (snap_valid_o[g]),
        .snap_ready_i  (snap_ready_i[g]),
        .snap_o        (snap_o[g])
    );
  end

`ifndef BRC_NO_ASSERT
  // Points written since the last start transfer
  logic [PTS_MAX-1:0] written_q;
  logic [PTS_MAX-1:0] needed;
  logic               done_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q   <= '0;
      done_seen_q <= 1'b0;
    end else begin
      if (start_fire) begin
        written_q <= '0;
      end else if (pt_wr_valid_i) begin
        written_q[pt_wr_i.index] <= 1'b1;
      end
      if (start_fire) begin
        done_seen_q <= 1'b0;
      end else if (done_valid_q) begin
        done_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < PTS_MAX; j++) begin
      needed[j] = j < int'(start_i.points);
    end
  end

  `BRC_ASSERT(InterpNoWriteWhileLoaded, pt_wr_valid_i |-> !load_full_q, clk_i, rst_ni)
  `BRC_ASSERT(InterpWriteIndexInRange, pt_wr_valid_i |-> pt_wr_i.index < PTS_W'(PTS_MAX), clk_i,
              rst_ni)
  `BRC_ASSERT(InterpNoLoadDoneWhileLoaded, load_done_i |-> !load_full_q, clk_i, rst_ni)
  `BRC_ASSERT(InterpStartMatchesLoad, start_fire |-> start_i.job == load_job_q, clk_i, rst_ni)
  `BRC_ASSERT(InterpStartPointsWritten, start_fire |-> (needed & ~written_q) == '0, clk_i, rst_ni)
  `BRC_ASSERT(
      InterpStartPointsInRange,
      start_fire |-> start_i.points <= PTS_W'(PTS_MAX) && start_i.points == PTS_W'(start_i.parity - start_i.rho),
      clk_i, rst_ni)
  `BRC_ASSERT(
      InterpStartEtaInRange,
      start_fire |-> start_i.eta_job <= ETA_W'(ETA_MAX) && PTS_W'(start_i.eta_job) <= start_i.points,
      clk_i, rst_ni)
  `BRC_ASSERT(InterpStartHeld,
              start_valid_i && !start_ready_o && !abort_valid_i |=> start_valid_i && $stable
              (start_i), clk_i, rst_ni)
  `BRC_ASSERT(InterpOneDonePerJob, done_valid_q |-> !done_seen_q, clk_i, rst_ni)
  `BRC_ASSERT(InterpNothingAfterAbort, abort_running |=> snap_valid_o == '0 && !done_valid_o,
              clk_i, rst_ni)
  `BRC_ASSERT(InterpSnapOnlyRunning, snap_valid_o != '0 |-> running_q, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(InterpStartReadyKnown, start_ready_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(InterpDoneKnown, done_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(InterpLoadFreeKnown, load_free_o, clk_i, rst_ni)
`endif

endmodule : brc_interp
