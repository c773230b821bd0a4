// Polynomial selection

`include "brc_assert.svh"

module brc_psel
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_psel_pkg::*;
#(
    parameter int P = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  job_start_i,
    input  brc_soft_job_t         job_i,
    input  logic          [P-1:0] snap_valid_i,
    output logic          [P-1:0] snap_ready_o,
    input  brc_snap_t     [P-1:0] snap_i,
    output logic          [P-1:0] stop_o,
    output logic                  dec_valid_o,
    input  logic                  dec_ready_i,
    output brc_decision_t         dec_o,
    input  logic                  abort_valid_i,
    input  brc_job_tag_t          abort_job_i
);

  localparam int INTERP_IDX_W = (P > 1) ? $clog2(P) : 1;

  typedef logic [INTERP_IDX_W-1:0] interp_idx_t;

  // Interpolator g takes part when g < 2^eta_job
  function automatic logic interp_active(input logic [ETA_W-1:0] eta, input logic [TV_W:0] index);
    return index < ((TV_W + 1)'(1) << eta);
  endfunction

  // Job contexts
  psel_job_t     [PSEL_JOBS-1:0]                  ctx_q;
  psel_job_t     [PSEL_JOBS-1:0]                  ctx_d;
  logic          [PSEL_JOBS-1:0][          P-1:0] last_seen_q;
  logic          [PSEL_JOBS-1:0][          P-1:0] last_seen_d;
  logic          [PSEL_JOBS-1:0][          P-1:0] passed_q;
  logic          [PSEL_JOBS-1:0][          P-1:0] passed_d;
  psel_buf_idx_t [PSEL_JOBS-1:0][          P-1:0] pass_buf_q;
  psel_buf_idx_t [PSEL_JOBS-1:0][          P-1:0] pass_buf_d;
  psel_job_idx_t                                  newest_q;
  psel_job_idx_t                                  newest_d;

  // Snapshot buffers
  psel_buf_t     [        P-1:0][  PSEL_BUFS-1:0] buf_q;
  psel_buf_t     [        P-1:0][  PSEL_BUFS-1:0] buf_d;
  psel_entry_t   [        P-1:0][  PSEL_BUFS-1:0] entry_q;

  // Job lookups
  logic          [PSEL_JOBS-1:0]                  abort_hit;
  logic          [PSEL_JOBS-1:0]                  ctx_end;
  logic          [PSEL_JOBS-1:0][          P-1:0] below_pass;
  logic          [PSEL_JOBS-1:0][          P-1:0] pending;
  logic          [PSEL_JOBS-1:0][          P-1:0] ended;
  logic          [PSEL_JOBS-1:0]                  slot_free;
  psel_job_idx_t                                  alloc_slot;
  psel_job_t                                      start_job;
  psel_job_t                                      alloc_job;
  logic                                           alloc;
  logic                                           waiting_drop;
  logic                                           waiting_keep;
  psel_job_t                                      waiting_q;
  psel_job_t                                      waiting_d;
  psel_job_idx_t                                  head;

  // Snapshot intake
  logic          [        P-1:0]                  snap_xfer;
  logic          [        P-1:0]                  snap_match;
  psel_job_idx_t [        P-1:0]                  snap_slot;
  logic          [        P-1:0]                  snap_reject;
  logic          [        P-1:0]                  snap_keep;
  logic          [        P-1:0]                  has_free;
  psel_buf_idx_t [        P-1:0]                  free_buf;

  // Buffer release and counting
  logic          [        P-1:0][  PSEL_BUFS-1:0] free_now;
  logic          [        P-1:0][  PSEL_BUFS-1:0] kill;
  logic          [        P-1:0]                  has_wait;
  logic          [        P-1:0]                  wait_ready;
  psel_buf_idx_t [        P-1:0]                  wait_buf;
  logic          [        P-1:0]                  load;
  logic          [        P-1:0]                  load_ready;
  logic          [        P-1:0]                  near_free;
  sym_t          [        P-1:0][  SNAP_COEF-1:0] load_coef;
  logic          [        P-1:0][        N_W-1:0] load_n;
  logic          [        P-1:0]                  result_valid;
  psel_buf_idx_t [        P-1:0]                  result_buf;
  logic          [        P-1:0][PSEL_ROOT_W-1:0] result_roots;
  logic          [        P-1:0]                  result_take;
  logic          [        P-1:0]                  result_pass;

  // Decision
  logic                                           decided;
  logic                                           decided_pass;
  interp_idx_t                                    decided_interp;
  logic                                           dec_load;
  logic                                           dec_valid_q;
  logic                                           dec_valid_d;
  psel_job_idx_t                                  dec_slot_q;
  brc_job_tag_t                                   dec_job_q;
  logic                                           dec_pass_q;
  interp_idx_t                                    dec_interp_q;
  psel_buf_idx_t                                  dec_buf_q;
  logic                                           dec_take;
  logic                                           open_q;

  assign dec_take = dec_valid_q && dec_ready_i;

  // Find the jobs that end this cycle and the interpolators behind a pass
  always_comb begin
    logic seen;
    for (int j = 0; j < PSEL_JOBS; j++) begin
      abort_hit[j] = abort_valid_i && ctx_q[j].live && (ctx_q[j].job == abort_job_i);
      ctx_end[j]   = abort_hit[j] || (dec_take && (dec_slot_q == psel_job_idx_t'(j)));
      slot_free[j] = !ctx_q[j].live || ctx_end[j];
      seen         = 1'b0;
      for (int g = 0; g < P; g++) begin
        below_pass[j][g] = seen;
        seen             = seen || passed_q[j][g];
      end
    end
  end

  // Find the interpolators that have ended their walk
  always_comb begin
    for (int j = 0; j < PSEL_JOBS; j++) begin
      for (int g = 0; g < P; g++) begin
        pending[j][g] = 1'b0;
        for (int b = 0; b < PSEL_BUFS; b++) begin
          if ((buf_q[g][b].slot == psel_job_idx_t'(j))
              && ((buf_q[g][b].state == PSEL_BUF_WAIT) || (buf_q[g][b].state == PSEL_BUF_COUNT)))
              begin
            pending[j][g] = 1'b1;
          end
        end
        ended[j][g] = !interp_active(ctx_q[j].eta, (TV_W + 1)'(g)) || passed_q[j][g] ||
            (last_seen_q[j][g] && !pending[j][g]);
      end
    end
  end

  // Pick the oldest live job and a slot for the next one. With two slots, the other slot holds
  // the older job whenever it is live.
  always_comb begin
    head       = ctx_q[~newest_q].live ? ~newest_q : newest_q;
    alloc_slot = slot_free[0] ? psel_job_idx_t'(0) : psel_job_idx_t'(1);
  end

  // Park a job that finds both slots held until a decision is taken. The snapshot ports stay
  // closed meanwhile, so the interpolators wait on the first snapshot of the parked job.
  always_comb begin
    start_job      = '0;
    start_job.live = 1'b1;
    start_job.job  = job_i.job;
    start_job.n    = job_i.n;
    start_job.half = DEG_W'(job_i.points >> 1);
    start_job.eta  = job_i.eta_job;
    waiting_drop   = waiting_q.live && abort_valid_i && (waiting_q.job == abort_job_i);
    waiting_keep   = waiting_q.live && !waiting_drop;
    alloc_job      = waiting_keep ? waiting_q : start_job;
    alloc          = (waiting_keep || job_start_i) && (|slot_free);
    waiting_d      = waiting_q;
    if (waiting_drop || (alloc && waiting_keep)) begin
      waiting_d.live = 1'b0;
    end
    if (job_start_i && (waiting_keep || !alloc)) begin
      waiting_d = start_job;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_d;
    end
  end

  // Decide the oldest job at its lowest passing interpolator
  always_comb begin
    logic blocked;
    decided_pass   = 1'b0;
    decided_interp = '0;
    blocked        = 1'b0;
    for (int g = 0; g < P; g++) begin
      if (!decided_pass && !blocked) begin
        if (passed_q[head][g]) begin
          decided_pass   = 1'b1;
          decided_interp = interp_idx_t'(g);
        end else if (!ended[head][g]) begin
          blocked = 1'b1;
        end
      end
    end
    decided  = ctx_q[head].live && !ctx_end[head] && (decided_pass || !blocked);
    dec_load = !dec_valid_q && decided;
  end

  // Classify each snapshot offered
  always_comb begin
    for (int g = 0; g < P; g++) begin
      snap_match[g] = 1'b0;
      snap_slot[g]  = '0;
      for (int j = 0; j < PSEL_JOBS; j++) begin
        if (ctx_q[j].live && (snap_i[g].job == ctx_q[j].job)) begin
          snap_match[g] = 1'b1;
          snap_slot[g]  = psel_job_idx_t'(j);
        end
      end
      snap_xfer[g] = snap_valid_i[g] && snap_ready_o[g];
      snap_reject[g] = snap_i[g].q1_deg > ctx_q[snap_slot[g]].half;
      snap_keep[g] = snap_xfer[g] && snap_match[g] && !ctx_end[snap_slot[g]] && !snap_reject[g]
                  && !passed_q[snap_slot[g]][g] && !below_pass[snap_slot[g]][g];
    end
  end

  // Release buffers of ended jobs, of dropped jobs and behind a pass
  always_comb begin
    for (int g = 0; g < P; g++) begin
      has_free[g] = 1'b0;
      free_buf[g] = '0;
      for (int b = PSEL_BUFS - 1; b >= 0; b--) begin
        psel_job_idx_t slot;
        logic          busy;
        slot = buf_q[g][b].slot;
        busy = (buf_q[g][b].state == PSEL_BUF_WAIT) || (buf_q[g][b].state == PSEL_BUF_COUNT);
        free_now[g][b] = (buf_q[g][b].state != PSEL_BUF_FREE)
                      && ((abort_valid_i && (entry_q[g][b].job == abort_job_i))
                       || ctx_end[slot] || below_pass[slot][g] || (busy && passed_q[slot][g]));
        kill[g][b] = free_now[g][b] && (buf_q[g][b].state == PSEL_BUF_COUNT);
        if (buf_q[g][b].state == PSEL_BUF_FREE) begin
          has_free[g] = 1'b1;
          free_buf[g] = psel_buf_idx_t'(b);
        end
      end
    end
  end

  // Feed the next waiting snapshot to the counter
  always_comb begin
    for (int g = 0; g < P; g++) begin
      has_wait[g]   = 1'b0;
      wait_ready[g] = 1'b0;
      wait_buf[g]   = '0;
      for (int b = 0; b < PSEL_BUFS; b++) begin
        if (buf_q[g][b].state == PSEL_BUF_WAIT) begin
          has_wait[g] = 1'b1;
          if (!free_now[g][b]) begin
            wait_ready[g] = 1'b1;
            wait_buf[g]   = psel_buf_idx_t'(b);
          end
        end
      end
      load[g]      = wait_ready[g] && load_ready[g];
      load_coef[g] = entry_q[g][wait_buf[g]].q1;
      load_n[g]    = ctx_q[buf_q[g][wait_buf[g]].slot].n;
    end
  end

  // Root counters
  for (genvar g = 0; g < P; g++) begin : g_interp
    brc_psel_roots u_roots (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .load_i        (load[g]),
        .load_buf_i    (wait_buf[g]),
        .load_n_i      (load_n[g]),
        .load_coef_i   (load_coef[g]),
        .kill_i        (kill[g]),
        .load_ready_o  (load_ready[g]),
        .near_free_o   (near_free[g]),
        .result_valid_o(result_valid[g]),
        .result_buf_o  (result_buf[g]),
        .result_roots_o(result_roots[g])
    );
  end

  // Check each root count against the degree
  always_comb begin
    for (int g = 0; g < P; g++) begin
      result_take[g] = result_valid[g] && !free_now[g][result_buf[g]]
                    && (buf_q[g][result_buf[g]].state == PSEL_BUF_COUNT);
      result_pass[g] = result_roots[g] == PSEL_ROOT_W'(entry_q[g][result_buf[g]].q1_deg);
    end
  end

  // Advance the buffer states
  always_comb begin
    buf_d = buf_q;
    for (int g = 0; g < P; g++) begin
      for (int b = 0; b < PSEL_BUFS; b++) begin
        if (free_now[g][b]) begin
          buf_d[g][b].state = PSEL_BUF_FREE;
        end else if (result_take[g] && (result_buf[g] == psel_buf_idx_t'(b))) begin
          buf_d[g][b].state = result_pass[g] ? PSEL_BUF_HELD : PSEL_BUF_FREE;
        end else if (load[g] && (wait_buf[g] == psel_buf_idx_t'(b))) begin
          buf_d[g][b].state = PSEL_BUF_COUNT;
        end
        if (snap_keep[g] && (free_buf[g] == psel_buf_idx_t'(b))) begin
          buf_d[g][b].state = PSEL_BUF_WAIT;
          buf_d[g][b].slot  = snap_slot[g];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_q <= '0;
    end else begin
      buf_q <= buf_d;
    end
  end

  // Store kept snapshots
  always_ff @(posedge clk_i) begin
    for (int g = 0; g < P; g++) begin
      for (int b = 0; b < PSEL_BUFS; b++) begin
        if (snap_keep[g] && (free_buf[g] == psel_buf_idx_t'(b))) begin
          entry_q[g][b].job    <= snap_i[g].job;
          entry_q[g][b].index  <= snap_i[g].index;
          entry_q[g][b].q1_deg <= snap_i[g].q1_deg;
          entry_q[g][b].q0     <= snap_i[g].q0;
          entry_q[g][b].q1     <= snap_i[g].q1;
        end
      end
    end
  end

  // Track walks, passes and slots
  always_comb begin
    ctx_d       = ctx_q;
    last_seen_d = last_seen_q;
    passed_d    = passed_q;
    pass_buf_d  = pass_buf_q;
    newest_d    = newest_q;
    for (int j = 0; j < PSEL_JOBS; j++) begin
      if (ctx_end[j]) begin
        ctx_d[j].live = 1'b0;
      end
    end
    for (int g = 0; g < P; g++) begin
      if (snap_xfer[g] && snap_match[g] && snap_i[g].last) begin
        last_seen_d[snap_slot[g]][g] = 1'b1;
      end
      if (result_take[g] && result_pass[g]) begin
        passed_d[buf_q[g][result_buf[g]].slot][g]   = 1'b1;
        pass_buf_d[buf_q[g][result_buf[g]].slot][g] = result_buf[g];
      end
    end
    if (alloc) begin
      ctx_d[alloc_slot]       = alloc_job;
      last_seen_d[alloc_slot] = '0;
      passed_d[alloc_slot]    = '0;
      pass_buf_d[alloc_slot]  = '0;
      newest_d                = alloc_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q       <= '0;
      last_seen_q <= '0;
      passed_q    <= '0;
      pass_buf_q  <= '0;
      newest_q    <= '0;
    end else begin
      ctx_q       <= ctx_d;
      last_seen_q <= last_seen_d;
      passed_q    <= passed_d;
      pass_buf_q  <= pass_buf_d;
      newest_q    <= newest_d;
    end
  end

  // Hold the decision until it is taken or its job is dropped
  always_comb begin
    dec_valid_d = dec_valid_q;
    if (dec_valid_q && ctx_end[dec_slot_q]) begin
      dec_valid_d = 1'b0;
    end else if (dec_load) begin
      dec_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q  <= 1'b0;
      dec_slot_q   <= '0;
      dec_job_q    <= '0;
      dec_pass_q   <= 1'b0;
      dec_interp_q <= '0;
      dec_buf_q    <= '0;
    end else begin
      dec_valid_q <= dec_valid_d;
      if (dec_load) begin
        dec_slot_q   <= head;
        dec_job_q    <= ctx_q[head].job;
        dec_pass_q   <= decided_pass;
        dec_interp_q <= decided_interp;
        dec_buf_q    <= pass_buf_q[head][decided_interp];
      end
    end
  end

  // Read the chosen vector from its buffer
  always_comb begin
    dec_o      = '0;
    dec_o.job  = dec_job_q;
    dec_o.pass = dec_pass_q;
    if (dec_pass_q) begin
      dec_o.index  = entry_q[dec_interp_q][dec_buf_q].index;
      dec_o.q1_deg = entry_q[dec_interp_q][dec_buf_q].q1_deg;
      dec_o.q0     = entry_q[dec_interp_q][dec_buf_q].q0;
      dec_o.q1     = entry_q[dec_interp_q][dec_buf_q].q1;
    end
  end

  // Stop the interpolators of the newest job at and above its lowest pass
  always_comb begin
    for (int g = 0; g < P; g++) begin
      stop_o[g] = ctx_q[newest_q].live && !waiting_q.live
               && (passed_q[newest_q][g] || below_pass[newest_q][g]);
    end
  end

  // Keep the snapshot ports closed in reset and in the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Take a snapshot only when the counter is within a cycle of starting it, so that its count
  // ends at most ceil(n/18) + 6 cycles after the transfer.
  always_comb begin
    for (int g = 0; g < P; g++) begin
      snap_ready_o[g] = open_q && !waiting_q.live && has_free[g] && !has_wait[g] && near_free[g];
    end
  end

  assign dec_valid_o = dec_valid_q;

  // Unused job fields
  logic unused_job_fields;
  assign unused_job_fields = ^{job_i.rec, job_i.parity, job_i.rho, job_i.rel_keep, job_i.rel_fix};

  // Jobs and snapshots
  `BRC_ASSERT(a_start_one_waiting, job_start_i |-> !waiting_q.live || waiting_drop, clk_i, rst_ni)
  `BRC_COVER(c_start_waits, waiting_q.live, clk_i, rst_ni)
  `BRC_ASSERT(a_dec_live, dec_valid_o |-> ctx_q[dec_slot_q].live, clk_i, rst_ni)
  `BRC_ASSERT(a_dec_job, dec_valid_o |-> ctx_q[dec_slot_q].job == dec_o.job, clk_i, rst_ni)
  `BRC_ASSERT(
      a_dec_stable, dec_valid_o && !dec_ready_i && !ctx_end[dec_slot_q] |=> dec_valid_o && $stable
                    (dec_o), clk_i, rst_ni)
  `BRC_ASSERT(a_dec_after_abort,
              abort_valid_i && dec_valid_o && (dec_o.job == abort_job_i) |=> !dec_valid_o, clk_i,
              rst_ni)
  `BRC_ASSERT_KNOWN(a_dec_valid_known, dec_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_snap_ready_known, snap_ready_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_stop_known, stop_o, clk_i, rst_ni)

  for (genvar g = 0; g < P; g++) begin : g_interp_check
    `BRC_ASSERT(a_snap_live, snap_valid_i[g] && snap_ready_o[g] |-> snap_match[g], clk_i, rst_ni)
    `BRC_ASSERT(a_snap_after_last, snap_xfer[g] && snap_match[g] |-> !last_seen_q[snap_slot[g]][g],
                clk_i, rst_ni)
    `BRC_ASSERT(
        a_snap_idle_interp,
        snap_xfer[g] && snap_match[g] |-> interp_active(ctx_q[snap_slot[g]].eta, (TV_W + 1)'(g)),
        clk_i, rst_ni)
    `BRC_ASSERT(a_snap_stable,
                snap_valid_i[g] && !snap_ready_o[g] && !stop_o[g]
                && !(abort_valid_i && (snap_i[g].job == abort_job_i)) |=> snap_valid_i[g]
                && $stable(
                    snap_i[g]
                ),
                clk_i, rst_ni)
    `BRC_ASSERT(a_result_counted,
                result_valid[g] |-> buf_q[g][result_buf[g]].state == PSEL_BUF_COUNT, clk_i, rst_ni)
    `BRC_ASSERT(a_keep_free, snap_keep[g] |-> has_free[g], clk_i, rst_ni)
    for (genvar b = 0; b < PSEL_BUFS; b++) begin : g_buf_check
      `BRC_ASSERT(a_buf_owner,
                  buf_q[g][b].state != PSEL_BUF_FREE |-> ctx_q[buf_q[g][b].slot].live
                  && (ctx_q[buf_q[g][b].slot].job == entry_q[g][b].job),
                  clk_i, rst_ni)
      `BRC_ASSERT(a_buf_no_overwrite,
                  snap_keep[g] && (free_buf[g] == psel_buf_idx_t'(b)) |->
                  buf_q[g][b].state == PSEL_BUF_FREE,
                  clk_i, rst_ni)
      `BRC_COVER(c_buf_held_other_job,
                 (buf_q[g][b].state == PSEL_BUF_HELD) && snap_keep[g]
                 && (snap_slot[g] != buf_q[g][b].slot),
                 clk_i, rst_ni)
    end
  end

`ifndef BRC_NO_ASSERT
  // One decision per job, and none for a dropped job
  logic         [PSEL_JOBS-1:0] presented_q;
  brc_job_tag_t                 aborted_job_q;
  logic                         aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q   <= '0;
      aborted_q     <= 1'b0;
      aborted_job_q <= '0;
    end else begin
      if (dec_load) begin
        presented_q[head] <= 1'b1;
      end
      if (alloc) begin
        presented_q[alloc_slot] <= 1'b0;
      end
      if (abort_valid_i) begin
        aborted_q     <= 1'b1;
        aborted_job_q <= abort_job_i;
      end else if (job_start_i && (job_i.job == aborted_job_q)) begin
        aborted_q <= 1'b0;
      end
    end
  end

  `BRC_ASSERT(a_one_decision, dec_load |-> !presented_q[head], clk_i, rst_ni)
  `BRC_ASSERT(a_no_decision_after_abort, dec_valid_o && aborted_q |-> dec_o.job != aborted_job_q,
              clk_i, rst_ni)
  `BRC_COVER(c_pass_upper_interp, dec_load && decided_pass && (decided_interp != '0), clk_i, rst_ni)
  `BRC_COVER(c_no_pass, dec_load && !decided_pass, clk_i, rst_ni)
  `BRC_COVER(c_abort_held, abort_valid_i && dec_valid_o && (dec_o.job == abort_job_i), clk_i,
             rst_ni)
  `BRC_COVER(c_two_jobs, ctx_q[0].live && ctx_q[1].live, clk_i, rst_ni)
`endif

endmodule : brc_psel
