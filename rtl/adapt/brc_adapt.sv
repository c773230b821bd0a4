// Erasure threshold controllers

`include "brc_assert.svh"

module brc_adapt
  import brc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Hard verdicts
    input logic           evt_valid_i,
    input brc_adapt_evt_t evt_i,

    // Active configuration and APPLY restarts
    input brc_adapt_cfg_t                 cfg_i        [PROFILES],
    input logic                           restart_i    [PROFILES],
    input logic           [LLR_MAG_W-1:0] restart_tau_i[PROFILES],

    // Threshold and state of each controller
    output logic              [LLR_MAG_W-1:0] tau_o   [PROFILES],
    output brc_adapt_status_t                 status_o[PROFILES],
    output logic                              bound_o [PROFILES]
);

  localparam int WINDOWS_W = (1 << PROBE_W) - 1;
  localparam int PERIOD_W = WINDOWS_W + 1;
  localparam int SUM_W = ((ADAPT_CNT_W > HYST_W) ? ADAPT_CNT_W : HYST_W) + 1;
  localparam logic [LLR_MAG_W-1:0] TAU_RESET = PROFILE_RESET0.erase_thresh;

  // Register the event
  logic           evt_valid_q;
  brc_adapt_evt_t evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q       <= '0;
    end else begin
      evt_valid_q <= evt_valid_i;
      if (evt_valid_i) begin
        evt_q <= evt_i;
      end
    end
  end

  for (genvar p = 0; p < PROFILES; p++) begin : g_ctrl
    logic [  LLR_MAG_W-1:0] tau_q;
    logic [  LLR_MAG_W-1:0] tau_d;
    logic                   dir_up_q;
    logic                   dir_up_d;
    logic                   dir_fresh_q;
    logic [ADAPT_CNT_W-1:0] count_q;
    logic [ADAPT_CNT_W-1:0] count_d;
    logic [ADAPT_CNT_W-1:0] fails_q;
    logic [ADAPT_CNT_W-1:0] fails_d;
    logic [ADAPT_CNT_W-1:0] last_q;
    logic [ADAPT_CNT_W-1:0] last_d;
    logic [ADAPT_CNT_W-1:0] held_q;
    logic [ADAPT_CNT_W-1:0] held_d;
    logic [  WINDOWS_W-1:0] windows_q;
    logic [  WINDOWS_W-1:0] windows_d;
    logic                   probing_q;
    logic                   probing_d;
    logic                   bound_seen_q;
    logic                   bound_seen_d;
    logic                   bound_q;
    logic                   bound_d;

    logic                   dir_up;
    logic                   hit;
    logic                   counted;
    logic [ADAPT_CNT_W-1:0] window_len;
    logic [   PERIOD_W-1:0] probe_len;
    logic [ADAPT_CNT_W-1:0] count_next;
    logic [ADAPT_CNT_W-1:0] fails_next;
    logic [   PERIOD_W-1:0] windows_next;
    logic [      SUM_W-1:0] fails_hyst;
    logic                   window_end;
    logic                   probe_due;
    logic                   kept;
    logic                   at_limit;
    logic [  LLR_MAG_W-1:0] tau_ahead;
    logic [  LLR_MAG_W-1:0] tau_behind;
    logic                   probe_step;
    logic                   step_back;
    logic                   turn_at_limit;
    logic                   lands_on_bound;

    // DIR after a restart depends on TAU_MAX of the configuration that the APPLY made
    // active, which reaches cfg_i only in the next cycle, so it is formed then
    assign dir_up = dir_fresh_q ? (tau_q != cfg_i[p].tau_max) : dir_up_q;

    // Count the event
    assign hit = evt_valid_q && (evt_q.profile == PROF_W'(p));
    assign counted = hit && cfg_i[p].adapt_en && (evt_q.thresh == tau_q);

    // Find the window end and the probe time
    assign window_len = ADAPT_CNT_W'(1) << cfg_i[p].win;
    assign probe_len = PERIOD_W'(1) << cfg_i[p].probe;
    assign count_next = count_q + 1'b1;
    assign fails_next = fails_q + ADAPT_CNT_W'(evt_q.fail);
    assign windows_next = PERIOD_W'(windows_q) + 1'b1;
    assign window_end = counted && (count_next >= window_len);
    assign probe_due = windows_next >= probe_len;

    // Judge a probe step against the last held window
    assign fails_hyst = SUM_W'(fails_next) + SUM_W'(cfg_i[p].hyst);
    assign kept = fails_hyst < SUM_W'(held_q);

    // Form the steps
    assign at_limit = dir_up ? (tau_q >= cfg_i[p].tau_max) : (tau_q <= cfg_i[p].tau_min);
    assign tau_ahead = dir_up ? tau_q + 1'b1 : tau_q - 1'b1;
    assign tau_behind = dir_up ? tau_q - 1'b1 : tau_q + 1'b1;

    // Close the window
    always_comb begin
      tau_d         = tau_q;
      dir_up_d      = dir_up;
      count_d       = count_q;
      fails_d       = fails_q;
      last_d        = last_q;
      held_d        = held_q;
      windows_d     = windows_q;
      probing_d     = probing_q;
      probe_step    = 1'b0;
      step_back     = 1'b0;
      turn_at_limit = 1'b0;

      if (counted && !window_end) begin
        count_d = count_next;
        fails_d = fails_next;
      end else if (window_end) begin
        count_d = '0;
        fails_d = '0;
        last_d  = fails_next;
        if (probing_q) begin
          probing_d = 1'b0;
          windows_d = '0;
          if (kept) begin
            held_d = fails_next;
          end else begin
            step_back = 1'b1;
            tau_d     = tau_behind;
            dir_up_d  = !dir_up;
          end
        end else begin
          held_d    = fails_next;
          windows_d = windows_next[WINDOWS_W-1:0];
          if (probe_due) begin
            windows_d = '0;
            if (fails_next != '0) begin
              if (at_limit) begin
                turn_at_limit = 1'b1;
                dir_up_d      = !dir_up;
              end else begin
                probe_step = 1'b1;
                tau_d      = tau_ahead;
                probing_d  = 1'b1;
              end
            end
          end
        end
      end
    end

    // Raise the bound interrupt once per restart
    assign lands_on_bound = (probe_step || step_back || turn_at_limit)
                            && ((tau_d == cfg_i[p].tau_min) || (tau_d == cfg_i[p].tau_max));
    assign bound_d = lands_on_bound && !bound_seen_q;
    assign bound_seen_d = bound_seen_q || lands_on_bound;

    // Update the state, a restart taking precedence over a window end
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tau_q        <= TAU_RESET;
        dir_up_q     <= 1'b1;
        dir_fresh_q  <= 1'b1;
        count_q      <= '0;
        fails_q      <= '0;
        last_q       <= '0;
        held_q       <= '0;
        windows_q    <= '0;
        probing_q    <= 1'b0;
        bound_seen_q <= 1'b0;
        bound_q      <= 1'b0;
      end else if (restart_i[p]) begin
        tau_q        <= restart_tau_i[p];
        dir_up_q     <= 1'b1;
        dir_fresh_q  <= 1'b1;
        count_q      <= '0;
        fails_q      <= '0;
        last_q       <= '0;
        held_q       <= '0;
        windows_q    <= '0;
        probing_q    <= 1'b0;
        bound_seen_q <= 1'b0;
        bound_q      <= 1'b0;
      end else begin
        tau_q        <= tau_d;
        dir_up_q     <= dir_up_d;
        dir_fresh_q  <= 1'b0;
        count_q      <= count_d;
        fails_q      <= fails_d;
        last_q       <= last_d;
        held_q       <= held_d;
        windows_q    <= windows_d;
        probing_q    <= probing_d;
        bound_seen_q <= bound_seen_d;
        bound_q      <= bound_d;
      end
    end

    // Report
    assign tau_o[p] = tau_q;
    assign bound_o[p] = bound_q;
    assign status_o[p] = '{
            last: last_q,
            fails: fails_q,
            count: count_q,
            bound_seen: bound_seen_q,
            probing: probing_q,
            at_bound: (tau_q == cfg_i[p].tau_min) || (tau_q == cfg_i[p].tau_max),
            dir_up: dir_up,
            tau: tau_q
        };

`ifndef BRC_NO_ASSERT
    // Track what the invariants refer to
    logic probe_last_q;
    logic pulsed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        probe_last_q <= 1'b0;
        pulsed_q     <= 1'b0;
      end else if (restart_i[p]) begin
        probe_last_q <= 1'b0;
        pulsed_q     <= 1'b0;
      end else begin
        if (probe_step) begin
          probe_last_q <= 1'b1;
        end else if (tau_d != tau_q) begin
          probe_last_q <= 1'b0;
        end
        pulsed_q <= pulsed_q || bound_q;
      end
    end

    // Check the invariants
    `BRC_ASSERT(a_tau_in_range,
                cfg_i[p].adapt_en && !restart_i[p] |->
                (tau_q >= cfg_i[p].tau_min) && (tau_q <= cfg_i[p].tau_max),
                clk_i, rst_ni)
    `BRC_ASSERT(a_count_in_window, !restart_i[p] |-> count_q < window_len, clk_i, rst_ni)
    `BRC_ASSERT(a_fails_in_count, fails_q <= count_q, clk_i, rst_ni)
    `BRC_ASSERT(a_windows_in_period, !restart_i[p] |-> PERIOD_W'(windows_q) < probe_len, clk_i,
                rst_ni)
    `BRC_ASSERT(a_probing_after_probe, probing_q |-> probe_last_q, clk_i, rst_ni)
    `BRC_ASSERT(a_bound_once, bound_q |-> !pulsed_q, clk_i, rst_ni)
    `BRC_ASSERT_KNOWN(a_restart_known, restart_i[p], clk_i, rst_ni)

    // Cover the rules
    `BRC_COVER(c_kept, window_end && probing_q && kept && !restart_i[p], clk_i, rst_ni)
    `BRC_COVER(c_step_back, step_back && !restart_i[p], clk_i, rst_ni)
    `BRC_COVER(c_turn_at_max, turn_at_limit && dir_up && !restart_i[p], clk_i, rst_ni)
    `BRC_COVER(c_turn_at_min, turn_at_limit && !dir_up && !restart_i[p], clk_i, rst_ni)
    `BRC_COVER(c_quiet_probe_time,
               window_end && !probing_q && probe_due && (fails_next == '0) && !restart_i[p], clk_i,
               rst_ni)
    `BRC_COVER(c_restart_at_window_end, window_end && restart_i[p], clk_i, rst_ni)
    `BRC_COVER(c_reach_max,
               (probe_step || step_back) && (tau_d == cfg_i[p].tau_max) && !restart_i[p], clk_i,
               rst_ni)
    `BRC_COVER(c_reach_min,
               (probe_step || step_back) && (tau_d == cfg_i[p].tau_min) && !restart_i[p], clk_i,
               rst_ni)
    `BRC_COVER(c_bound_irq, bound_q, clk_i, rst_ni)
    `BRC_COVER(c_win_zero, window_end && (cfg_i[p].win == '0) && !restart_i[p], clk_i, rst_ni)
    `BRC_COVER(c_probe_zero, window_end && !probing_q && (cfg_i[p].probe == '0) && !restart_i[p],
               clk_i, rst_ni)
`endif
  end

  `BRC_ASSERT_KNOWN(a_evt_valid_known, evt_valid_i, clk_i, rst_ni)

endmodule : brc_adapt
