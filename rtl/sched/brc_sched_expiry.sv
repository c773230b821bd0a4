// Soft job expiry tests

`include "brc_assert.svh"

module brc_sched_expiry
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS   = 64,
    parameter int SOFT_ENGINES = 2,
    parameter int ENTRIES      = soft_entries(SOFT_ENGINES)
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Guarded urgency of every stream
    input time_t ug_i[STREAMS],

    // Job table
    input logic         [ ENTRIES-1:0] alloc_i,
    input logic         [ ENTRIES-1:0] pending_i,
    input logic         [ ENTRIES-1:0] waiting_i,
    input logic         [ ENTRIES-1:0] oldest_i,
    input logic         [ ENTRIES-1:0] dispatch_try_i,
    input logic         [STREAM_W-1:0] stream_i      [ENTRIES],
    input soft_engine_t                engine_i      [ENTRIES],
    input logic         [BUDGET_W-1:0] budget_i      [ENTRIES],
    input job_span_t                   corr_i        [ENTRIES],
    input brc_job_tag_t                job_i         [ENTRIES],

    // Output beats ahead of each entry's stream
    input backlog_t backlog_i[ENTRIES],

    // Load of each engine
    input logic  [SOFT_ENGINES-1:0] interp_busy_i,
    input time_t                    corr_free_i  [SOFT_ENGINES],

    // Store level
    input logic             reserve_low_i,
    input logic             slot_freed_i,
    input logic [JOB_W-1:0] slot_freed_slot_i,

    // Total backlog over its limit while the test is on
    input logic drain_i,

    // Jobs to expire now
    output logic [ENTRIES-1:0] expire_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);

  // The tests register their result a cycle after they read the clock
  localparam time_t LEAD = time_t'(REACH_LEAD + 1);

  typedef logic [ENTRIES-1:0] mask_t;

  // -------------------------------------------------------------------------
  // Tests
  //
  // X1 looks up the guarded urgency of each job's stream, X2 takes off the
  // output backlog ahead of the stream and tests the result against the clock,
  // less the budget and the correction time, X3 tests whether the job can still
  // finish, behind its engine's corrector backlog too. A new entry is tested
  // only once its own values have passed all three stages.

  time_t       ug_job_q    [     ENTRIES];
  time_t       ug_reach    [     ENTRIES];
  time_t       ug_budget_q [     ENTRIES];
  time_t       ug_corr_q   [     ENTRIES];
  mask_t       reached_q;
  mask_t       hopeless_q;
  logic  [1:0] settle_q    [     ENTRIES];
  mask_t       settled;
  time_t       time_lead;
  time_t       corr_lead   [SOFT_ENGINES];
  time_t       entry_lead  [     ENTRIES];
  mask_t       interp_idle;

  assign time_lead = time_i + LEAD;

  // Gather each entry's engine load
  always_comb begin
    for (int k = 0; k < SOFT_ENGINES; k++) begin
      corr_lead[k] = corr_free_i[k] + time_t'(REACH_LEAD);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      entry_lead[e]  = corr_lead[0];
      interp_idle[e] = !interp_busy_i[0];
      for (int k = 1; k < SOFT_ENGINES; k++) begin
        if (engine_i[e] == soft_engine_t'(k)) begin
          entry_lead[e]  = corr_lead[k];
          interp_idle[e] = !interp_busy_i[k];
        end
      end
      ug_reach[e] = ug_job_q[e] - time_t'(backlog_i[e]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      ug_job_q[e]    <= ug_i[stream_i[e]];
      ug_budget_q[e] <= ug_reach[e] - time_t'(budget_i[e]);
      ug_corr_q[e]   <= ug_reach[e] - time_t'(corr_i[e]);
      reached_q[e]   <= !earlier(time_lead, ug_reach[e]);
      hopeless_q[e]  <= earlier(ug_budget_q[e], time_lead) || earlier(ug_corr_q[e], entry_lead[e]);
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      settled[e] = (settle_q[e] == 2'd3);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        settle_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (alloc_i[e]) begin
          settle_q[e] <= '0;
        end else if (settle_q[e] != 2'd3) begin
          settle_q[e] <= settle_q[e] + 1'b1;
        end
      end
    end
  end

  // A job is not drained in its first cycle, in which the units have only just been told of
  // its admission, so a drain that starts then ends it a cycle later
  mask_t fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= alloc_i;
    end
  end

  // Reserve expiry fires once while the store is at its reserve, and again only after the
  // word it expired has left or the store has recovered
  logic                      reserve_low_q;
  logic                      reserve_armed_q;
  logic         [SLOT_W-1:0] reserve_slot_q;
  mask_t                     expire_reach;
  mask_t                     expire_hopeless;
  mask_t                     expire_reserve;
  mask_t                     expire_drain;
  logic                      reserve_fire;
  brc_job_tag_t              reserve_job;

  always_comb begin
    expire_reach = pending_i & settled & reached_q;
    expire_hopeless = waiting_i & settled & hopeless_q & (interp_idle | dispatch_try_i);
    expire_reserve = pending_i & oldest_i & {ENTRIES{reserve_low_q && reserve_armed_q}};
    reserve_fire = (expire_reserve != '0);
    expire_drain = pending_i & ~fresh_q & {ENTRIES{drain_i}};

    reserve_job = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (expire_reserve[e]) begin
        reserve_job = reserve_job | job_i[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_low_q   <= 1'b0;
      reserve_armed_q <= 1'b1;
      reserve_slot_q  <= '0;
    end else begin
      reserve_low_q <= reserve_low_i;
      if (reserve_fire) begin
        reserve_armed_q <= 1'b0;
        reserve_slot_q  <= reserve_job.id[SLOT_W-1:0];
      end else if (!reserve_low_q
                   || (slot_freed_i && (slot_freed_slot_i[SLOT_W-1:0] == reserve_slot_q))) begin
        reserve_armed_q <= 1'b1;
      end
    end
  end

  assign expire_o = expire_reach | expire_hopeless | expire_reserve | expire_drain;

  logic unused_reserve_job;
  assign unused_reserve_job = ^reserve_job.gen;

  if (SLOT_W < JOB_W) begin : g_narrow_slots
    logic unused_slot_bits;
    assign unused_slot_bits = ^slot_freed_slot_i[JOB_W-1:SLOT_W];
  end

  // -------------------------------------------------------------------------
  // Checks

`ifndef BRC_NO_ASSERT
  // Jobs refused by the corrector backlog alone
  mask_t backlog_only_q;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < ENTRIES; e++) begin
      backlog_only_q[e] <= earlier(ug_corr_q[e], entry_lead[e]) &&
          !earlier(ug_budget_q[e], time_lead);
    end
  end

  `BRC_ASSERT(a_reserve_one, ((expire_reserve & (expire_reserve - 1'b1)) == '0), clk_i, rst_ni)

  `BRC_COVER(c_expire_reach, expire_reach != '0, clk_i, rst_ni)
  `BRC_COVER(c_expire_hopeless, expire_hopeless != '0, clk_i, rst_ni)
  `BRC_COVER(c_expire_reserve, reserve_fire, clk_i, rst_ni)
  `BRC_COVER(c_expire_drain, expire_drain != '0, clk_i, rst_ni)
  `BRC_COVER(c_expire_drain_only,
             (expire_drain & ~(expire_reach | expire_hopeless | expire_reserve)) != '0, clk_i,
             rst_ni)
  `BRC_COVER(c_hopeless_backlog, (expire_hopeless & backlog_only_q) != '0, clk_i, rst_ni)
`endif

endmodule : brc_sched_expiry
