// Profile registers and APPLY

`include "brc_assert.svh"

module brc_csr_profiles
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_csr_pkg::*;
#(
    parameter bit SOFT_EN        = 1'b1,
    parameter bit COMBINE_EN     = 1'b1,
    parameter int BACKLOG_SETTLE = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            shadow_write_i,
    input  logic                            apply_write_i,
    input  logic                            active_sel_i,
    input  logic           [    PROF_W-1:0] profile_i,
    input  logic           [PROF_REG_W-1:0] index_i,
    input  logic           [APB_DATA_W-1:0] wdata_i,
    output logic           [APB_DATA_W-1:0] rdata_o,
    output logic                            apply_pending_o,
    output logic                            apply_fire_o,
    output logic                            refused_o,
    input  logic                            dec_boundary_i,
    input  logic                            enc_boundary_i,
    output brc_profile_t   [  PROFILES-1:0] profiles_o,
    output logic           [DEADLINE_W-1:0] dl_min_o,
    output backlog_t                        backlog_limit_o,
    output logic                            backlog_wait_o,
    input  logic                            backlog_fits_i,
    output brc_adapt_cfg_t                  adapt_cfg_o        [PROFILES],
    output logic                            adapt_restart_o    [PROFILES],
    output logic           [ LLR_MAG_W-1:0] adapt_restart_tau_o[PROFILES],
    input  logic           [ LLR_MAG_W-1:0] adapt_tau_i        [PROFILES]
);

  localparam int FIGURE_STAGES = DL_STAGES;
  localparam int AGE_W = $clog2(FIGURE_STAGES + 1);
  localparam int SETTLE_W = $clog2(BACKLOG_SETTLE + 1);
  localparam dl_set_t RESET_SET = dl_reset_set();
  localparam dl_figures_t RESET_FIGURES = dl_figures(RESET_SET);

  // Clear the bits the build cannot use
  function automatic brc_profile_t build_mask(input brc_profile_t profile);
    brc_profile_t masked;
    masked = profile;
    if (!SOFT_EN) masked.soft_en = 1'b0;
    if (!COMBINE_EN) masked.retain = 1'b0;
    return masked;
  endfunction

  // Active copy as stored. The controller holds the active threshold, so the stored copy keeps
  // zero in its place.
  function automatic brc_profile_t active_store(input brc_profile_t profile);
    brc_profile_t stored;
    stored = build_mask(profile);
    stored.erase_thresh = '0;
    return stored;
  endfunction

  brc_profile_t [  PROFILES-1:0]                 shadow_q;
  brc_profile_t [  PROFILES-1:0]                 shadow_d;
  brc_profile_t [  PROFILES-1:0]                 active_q;
  brc_profile_t [  PROFILES-1:0]                 active;
  brc_profile_t [  PROFILES-1:0]                 candidate;
  brc_profile_t [  PROFILES-1:0]                 applied;
  logic         [  PROFILES-1:0]                 legal;
  logic         [  PROFILES-1:0]                 legal_q;
  logic         [  PROFILES-1:0]                 refused;
  logic         [  PROFILES-1:0]                 mark_q;
  logic         [  PROFILES-1:0]                 mark_d;
  logic         [  PROFILES-1:0]                 mark_set;
  logic         [  PROFILES-1:0]                 restart;
  logic                                          apply_pending_q;
  logic                                          apply_fire;
  logic                                          apply_go;
  logic                                          refused_q;

  // Shortest deadline of the active set and of the set an APPLY would copy
  dl_set_t                                       applied_terms;
  logic         [DEADLINE_W-1:0]                 next_dl_min;
  backlog_t                                      next_limit;
  logic         [  PROFILES-1:0][DEADLINE_W-1:0] next_window;
  logic         [     AGE_W-1:0]                 next_age_q;
  logic                                          next_formed;
  logic                                          lowers;
  logic         [DEADLINE_W-1:0]                 dl_min_q;
  backlog_t                                      limit_q;
  backlog_t                                      limit_d;
  logic         [  PROFILES-1:0][DEADLINE_W-1:0] window_q;
  dl_set_t                                       active_terms;
  dl_figures_t                                   active_figures;

  // Backlog wait
  logic                                          wait_q;
  logic                                          wait_d;
  backlog_t                                      backlog_limit_q;
  backlog_t                                      backlog_limit_d;
  logic         [  SETTLE_W-1:0]                 settle_q;
  logic                                          settled;

  // Take the shadow threshold of a marked profile and the controller's of the others
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      candidate[p] = shadow_q[p];
      if (!mark_q[p]) candidate[p].erase_thresh = adapt_tau_i[p];
      legal[p] = profile_legal(candidate[p]);
    end
  end

  // Keep the old fields of an illegal profile and clear ENABLE to hold n and k legal
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      if (legal[p]) begin
        applied[p] = active_store(candidate[p]);
      end else begin
        applied[p] = active_q[p];
        applied[p].enable = 1'b0;
      end
      applied_terms[p] = '{
          enable: applied[p].enable,
          deadline: applied[p].deadline,
          expire_guard: applied[p].expire_guard,
          out_beats: out_beats(applied[p].n, applied[p].k, applied[p].out_parity)
      };
    end
  end

  assign refused = apply_fire ? ~legal : '0;
  assign restart = apply_fire ? (legal & mark_q) : '0;

  always_comb begin
    shadow_d = shadow_q;
    if (shadow_write_i) shadow_d[profile_i] = profile_write(shadow_q[profile_i], index_i, wdata_i);
  end

  // Mark a profile whose threshold or adaptation fields are written. An APPLY clears the marks of
  // the profiles it accepts, and a write in the APPLY cycle marks for the next APPLY.
  always_comb begin
    mark_set = '0;
    if (shadow_write_i && ((index_i == PREG_SOFT) || (index_i == PREG_ADAPT))) begin
      mark_set[profile_i] = 1'b1;
    end
  end

  assign mark_d = (apply_fire ? (mark_q & ~legal) : mark_q) | mark_set;

  // Form the figures of the set an APPLY would copy
  brc_csr_deadline u_next (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .set_i   (applied_terms),
      .dl_min_o(next_dl_min),
      .limit_o (next_limit),
      .window_o(next_window)
  );

  // Count the cycles until the figures are formed from the present set. Shadow writes and APPLY
  // change the set at the clock edge. A controller step changes it only through the legality of
  // a profile, which is seen in the same cycle, so that cycle counts as one of the stages.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      legal_q    <= '1;
      next_age_q <= '0;
    end else begin
      legal_q <= legal;
      if (shadow_write_i || apply_fire) begin
        next_age_q <= AGE_W'(FIGURE_STAGES);
      end else if (legal != legal_q) begin
        next_age_q <= AGE_W'(FIGURE_STAGES - 1);
      end else if (next_age_q != '0) begin
        next_age_q <= next_age_q - 1'b1;
      end
    end
  end

  assign next_formed = (next_age_q == '0) && (legal == legal_q);
  assign lowers = next_dl_min < dl_min_q;

  // Wait for the backlog while the pending set lowers DL_min. The limit that the scheduler tests
  // changes only with a formed set, and a new limit or a new wait restarts the settle count.
  assign wait_d = apply_pending_q && !apply_fire && (next_formed ? lowers : wait_q);
  assign limit_d = apply_fire ? next_limit : limit_q;

  always_comb begin
    backlog_limit_d = limit_d;
    if (wait_d) backlog_limit_d = next_formed ? next_limit : backlog_limit_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q          <= 1'b0;
      backlog_limit_q <= dl_limit(RESET_FIGURES);
      settle_q        <= '0;
    end else begin
      wait_q          <= wait_d;
      backlog_limit_q <= backlog_limit_d;
      if ((backlog_limit_d != backlog_limit_q) || (wait_d && !wait_q)) begin
        settle_q <= '0;
      end else if (settle_q != SETTLE_W'(BACKLOG_SETTLE)) begin
        settle_q <= settle_q + 1'b1;
      end
    end
  end

  assign settled = (settle_q == SETTLE_W'(BACKLOG_SETTLE)) && (backlog_limit_q == next_limit);

  // Apply shadows at a word boundary of both inputs, once the figures are formed. An APPLY that
  // lowers DL_min goes only from the wait, once the backlog fits the new limit.
  assign apply_go = next_formed && (wait_q ? (lowers && settled && backlog_fits_i) : !lowers);
  assign apply_fire = apply_pending_q && dec_boundary_i && enc_boundary_i && apply_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PROFILES; p++) begin
        shadow_q[p] <= (p == 0) ? PROFILE_RESET0 : PROFILE_RESET_OFF;
        active_q[p] <= active_store((p == 0) ? PROFILE_RESET0 : PROFILE_RESET_OFF);
        window_q[p] <= dl_window(RESET_SET[p].enable, RESET_SET[p].deadline, RESET_FIGURES.dl_min);
      end
      mark_q          <= '0;
      apply_pending_q <= 1'b0;
      refused_q       <= 1'b0;
      dl_min_q        <= RESET_FIGURES.dl_min;
      limit_q         <= dl_limit(RESET_FIGURES);
    end else begin
      shadow_q <= shadow_d;
      mark_q <= mark_d;
      apply_pending_q <= (apply_pending_q && !apply_fire) || apply_write_i;
      limit_q <= limit_d;
      if (apply_fire) begin
        active_q  <= applied;
        refused_q <= |refused;
        dl_min_q  <= next_dl_min;
        window_q  <= next_window;
      end
    end
  end

  // Active profiles with the controllers' thresholds, and the windows on the port
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      active[p] = active_q[p];
      active[p].erase_thresh = adapt_tau_i[p];
      profiles_o[p] = active[p];
      profiles_o[p].deadline = window_q[p];
    end
  end

  assign dl_min_o = dl_min_q;
  assign backlog_limit_o = backlog_limit_q;
  assign backlog_wait_o = wait_q;
  assign apply_pending_o = apply_pending_q;
  assign apply_fire_o = apply_fire;
  assign refused_o = refused_q;

  // Read a profile register
  assign rdata_o = active_sel_i ? profile_read(
      active[profile_i], index_i
  ) : profile_read(
      shadow_q[profile_i], index_i
  );

  // Restart the controllers of marked, accepted profiles
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      adapt_restart_o[p] = restart[p];
      adapt_restart_tau_o[p] = shadow_q[p].erase_thresh;
      adapt_cfg_o[p] = active_q[p].adapt;
    end
  end

  // Terms of the active set, for the checks
  always_comb begin
    for (int p = 0; p < PROFILES; p++) begin
      active_terms[p] = '{
          enable: active_q[p].enable,
          deadline: active_q[p].deadline,
          expire_guard: active_q[p].expire_guard,
          out_beats: out_beats(active_q[p].n, active_q[p].k, active_q[p].out_parity)
      };
    end
  end

  assign active_figures = dl_figures(active_terms);

  // The controllers hold the active thresholds
  logic unused_active_thresh;
  assign unused_active_thresh = ^{active_q[0].erase_thresh, active_q[1].erase_thresh,
                                  active_q[2].erase_thresh, active_q[3].erase_thresh};

  `BRC_ASSERT(a_apply_needs_pending, apply_fire |-> apply_pending_q, clk_i, rst_ni)

  // Shortest deadline, limit and wait
  `BRC_ASSERT(a_limit_below_dl_min, DEADLINE_W'(backlog_limit_o) <= dl_min_o, clk_i, rst_ni)
  `BRC_ASSERT(a_wait_pending, backlog_wait_o |-> apply_pending_q, clk_i, rst_ni)
  `BRC_ASSERT(a_wait_fits, apply_fire && wait_q |-> backlog_fits_i, clk_i, rst_ni)
  `BRC_ASSERT(a_fire_formed, apply_fire |-> next_formed, clk_i, rst_ni)
  `BRC_ASSERT(a_dl_min_active, dl_min_o == active_figures.dl_min, clk_i, rst_ni)
  `BRC_ASSERT(a_limit_active, limit_q == dl_limit(active_figures), clk_i, rst_ni)
  `BRC_ASSERT(a_limit_out, !backlog_wait_o |-> backlog_limit_o == limit_q, clk_i, rst_ni)
  `BRC_ASSERT(a_lowering_waits, apply_fire |-> !lowers || wait_q, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_fits_known, backlog_fits_i, clk_i, rst_ni)
  `BRC_COVER(c_apply_waits, wait_d && !wait_q, clk_i, rst_ni)
  `BRC_COVER(c_wait_fire, apply_fire && wait_q, clk_i, rst_ni)
  `BRC_COVER(c_wait_held, wait_q && settled && !backlog_fits_i, clk_i, rst_ni)
  `BRC_COVER(c_wait_dropped, wait_q && !wait_d && !apply_fire, clk_i, rst_ni)
  `BRC_COVER(c_limit_moves_in_wait, wait_q && wait_d && (backlog_limit_d != backlog_limit_q),
             clk_i, rst_ni)

  for (genvar p = 0; p < PROFILES; p++) begin : g_profile_check
    `BRC_ASSERT(a_active_legal, profile_legal(active[p]), clk_i, rst_ni)
    `BRC_ASSERT(a_window, profiles_o[p].deadline == dl_window(
                active_q[p].enable, active_q[p].deadline, dl_min_o), clk_i, rst_ni)

    // Reliability tables move only with APPLY, and only from a legal shadow
    `BRC_ASSERT(a_rel_applied,
                apply_fire && !refused[p] |=> active_q[p].rel == $past(shadow_q[p].rel), clk_i,
                rst_ni)
    `BRC_ASSERT(a_rel_held, !apply_fire || refused[p] |=> $stable(active_q[p].rel), clk_i, rst_ni)
    `BRC_ASSERT_KNOWN(a_rel_known, profiles_o[p].rel, clk_i, rst_ni)
    `BRC_COVER(c_rel_applied, apply_fire && !refused[p] && shadow_q[p].rel != active_q[p].rel,
               clk_i, rst_ni)

    // Controllers restart only for marked and accepted profiles, and take the shadow threshold
    `BRC_ASSERT(a_restart_marked, adapt_restart_o[p] |-> apply_fire && mark_q[p] && !refused[p],
                clk_i, rst_ni)
    `BRC_ASSERT(a_restart_tau,
                adapt_restart_o[p] |=> adapt_tau_i[p] == $past(shadow_q[p].erase_thresh), clk_i,
                rst_ni)
    `BRC_ASSERT(a_marks_cleared, apply_fire && !refused[p] && !mark_set[p] |=> !mark_q[p], clk_i,
                rst_ni)
    `BRC_ASSERT(a_refused_marked, apply_fire && refused[p] && mark_q[p] |=> mark_q[p], clk_i,
                rst_ni)
    `BRC_COVER(c_apply_unmarked, apply_fire && !mark_q[p] && !refused[p], clk_i, rst_ni)
    `BRC_COVER(c_apply_restart, adapt_restart_o[p], clk_i, rst_ni)
    `BRC_COVER(c_mark_in_apply, apply_fire && mark_set[p], clk_i, rst_ni)
  end

  `BRC_COVER(c_apply_fire, apply_fire, clk_i, rst_ni)
  `BRC_COVER(c_apply_refused, apply_fire && (refused != '0), clk_i, rst_ni)

endmodule : brc_csr_profiles
