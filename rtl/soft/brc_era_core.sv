// Erasure decoder core

`include "brc_assert.svh"

module brc_era_core
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_soft_pkg::*;
  import brc_era_pkg::*;
#(
    parameter bit VPOLY_IN = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [PAR_W-1:0] parity_i,
    input  logic             check_i,
    input  logic             ld_valid_i,
    input  logic [PAR_W-1:0] ld_index_i,
    input  pos_t             ld_pos_i,
    input  sym_t             ld_value_i,
    input  sym_t             ld_syn_i,
    input  logic             term_valid_i,
    output logic             term_ready_o,
    input  pos_t             term_pos_i,
    input  sym_t             term_value_i,
    input  logic             go_i,
    output logic             busy_o,
    output logic             out_valid_o,
    output logic [PAR_W-1:0] out_index_o,
    output sym_t             out_value_o,
    output sym_t             out_vprime_o,
    output logic             done_o,
    output logic             syn_zero_o,
    output sym_t [PAR_MAX:0] v_coef_o,
    input  sym_t [PAR_MAX:0] v_coef_i,
    input  logic             abort_i
);

  localparam int BANK_W = LANE_W + 1;
  localparam int SIGNED_W = PAR_W + 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FOLD,
    ST_CHECK,
    ST_LOCATOR,
    ST_EVALUATOR,
    ST_FORNEY
  } state_e;

  // Control state
  state_e                      state_q;
  state_e                      state_d;
  logic        [    PAR_W-1:0] parity_q;
  logic        [    PAR_W-1:0] parity_d;
  logic                        check_q;
  logic                        check_d;
  logic                        go_seen_q;
  logic                        go_seen_d;
  logic        [    PAR_W-1:0] loaded_q;
  logic        [    PAR_W-1:0] loaded_d;
  logic        [  CHUNK_W-1:0] fold_group_q;
  logic        [  CHUNK_W-1:0] fold_group_d;
  logic                        fold_run_q;
  logic                        fold_run_d;
  logic        [    PAR_W-1:0] fold_step_q;
  logic        [    PAR_W-1:0] fold_step_d;
  logic        [   BANK_W-1:0] bank_count_q;
  logic        [   BANK_W-1:0] bank_count_d;
  logic                        loc_issue_q;
  logic                        loc_issue_d;
  logic        [    PAR_W-1:0] loc_factor_q;
  logic        [    PAR_W-1:0] loc_factor_d;
  logic        [  CHUNK_W-1:0] loc_issue_chunk_q;
  logic        [  CHUNK_W-1:0] loc_issue_chunk_d;
  logic                        loc_valid_q;
  logic                        loc_valid_d;
  logic                        loc_last_q;
  logic                        loc_last_d;
  logic        [  CHUNK_W-1:0] loc_chunk_q;
  logic        [  CHUNK_W-1:0] loc_chunk_d;
  logic                        eval_load_q;
  logic                        eval_load_d;
  logic        [  CHUNK_W-1:0] eval_chunk_q;
  logic        [  CHUNK_W-1:0] eval_chunk_d;
  logic        [    PAR_W-1:0] eval_step_q;
  logic        [    PAR_W-1:0] eval_step_d;
  era_token_t  [ERA_LANES-1:0] token_q;
  era_token_t  [ERA_LANES-1:0] token_d;
  logic        [ERA_LANES-1:0] active_q;
  logic        [ERA_LANES-1:0] active_d;
  logic                        out_valid_q;
  logic                        out_valid_d;
  logic        [    PAR_W-1:0] out_index_q;
  logic        [    PAR_W-1:0] out_index_d;
  logic        [    PAR_W-1:0] out_count_q;
  logic        [    PAR_W-1:0] out_count_d;
  logic                        done_q;
  logic                        done_d;
  logic                        syn_zero_q;
  logic                        syn_zero_d;

  // Word, syndrome and polynomial arrays
  sym_t        [  PAR_MAX-1:0] point_q;
  sym_t        [  PAR_MAX-1:0] point_d;
  sym_t        [  PAR_MAX-1:0] value_q;
  sym_t        [  PAR_MAX-1:0] value_d;
  sym_t        [  PAR_MAX-1:0] syn_q;
  sym_t        [  PAR_MAX-1:0] syn_d;
  sym_t        [    PAR_MAX:0] vpoly_q;
  sym_t        [    PAR_MAX:0] vpoly_d;
  sym_t        [  PAR_MAX-1:0] omega_q;
  sym_t        [  PAR_MAX-1:0] omega_d;
  sym_t        [ERA_LANES-1:0] bank_point_q;
  sym_t        [ERA_LANES-1:0] bank_point_d;
  sym_t        [ERA_LANES-1:0] bank_value_q;
  sym_t        [ERA_LANES-1:0] bank_value_d;

  // Lane registers
  sym_t        [ERA_LANES-1:0] lane_x_q;
  sym_t        [ERA_LANES-1:0] lane_x_d;
  sym_t        [ERA_LANES-1:0] lane_y_q;
  sym_t        [ERA_LANES-1:0] lane_y_d;
  sym_t        [ERA_LANES-1:0] lane_acc_q;
  sym_t        [ERA_LANES-1:0] lane_acc_d;
  sym_t        [ERA_LANES-1:0] lane_vp_q;
  sym_t        [ERA_LANES-1:0] lane_vp_d;
  sym_t                        bcast_q;
  sym_t                        bcast_d;
  sym_t                        x_start;
  sym_t                        denom_q;
  sym_t                        denom_d;
  sym_t                        inv_q;
  sym_t                        out_value_q;
  sym_t                        out_value_d;
  sym_t                        out_vprime_q;
  sym_t                        out_vprime_d;

  // Shared multipliers
  sym_t        [ERA_LANES-1:0] mul_a;
  sym_t        [ERA_LANES-1:0] mul_b;
  sym_t        [ERA_LANES-1:0] product;

  logic                        clear;
  logic                        ld_fire;
  logic                        term_fire;
  sym_t                        entry_point;
  logic        [    CHUNK_W:0] groups;
  logic        [    PAR_W-1:0] group_end;
  logic                        fold_last;
  logic                        fold_free;
  logic                        group_ready;
  logic                        bank_ready;
  logic                        fold_start_load;
  logic                        fold_start_bank;
  logic                        fold_done;
  sym_t                        fold_sum;
  logic                        loc_factor_last;
  logic        [    PAR_W-1:0] eval_step_last;
  logic                        eval_chunk_last;
  logic signed [ SIGNED_W-1:0] eval_tindex;
  logic signed [ SIGNED_W-1:0] eval_vindex;
  logic        [    PAR_W-1:0] fs_top;
  logic                        forney_begin;
  era_token_t                  token_emit;
  logic                        syn_all_zero;
  logic        [ERA_LANES-1:0] final_hit;
  sym_t                        final_value;
  sym_t                        final_vprime;

  assign clear = start_i || abort_i;
  assign ld_fire = ld_valid_i && (state_q == ST_FOLD);
  assign term_fire = term_valid_i && term_ready_o;

  // Map a position to its locator point
  assign entry_point = brc_gf_rom_pkg::gf_antilog(
      ld_valid_i ? {1'b0, ld_pos_i} : {1'b0, term_pos_i}
  );

  // Fold scheduling
  assign groups = (CHUNK_W + 1)'((parity_q + PAR_W'(ERA_LANES - 1)) >> LANE_W);
  assign group_end = PAR_W'({fold_group_q, {LANE_W{1'b0}}}) + PAR_W'(ERA_LANES);
  assign fold_last = fold_run_q && (fold_step_q == parity_q);
  assign fold_free = !fold_run_q || fold_last;
  assign group_ready = ((CHUNK_W + 1)'(fold_group_q) < groups) &&
                       ((loaded_q >= group_end) || (loaded_q == parity_q));
  assign bank_ready = ((CHUNK_W + 1)'(fold_group_q) == groups) && (bank_count_q != '0) &&
                      ((bank_count_q == BANK_W'(ERA_LANES)) || go_seen_q);
  assign fold_start_load = (state_q == ST_FOLD) && fold_free && group_ready;
  assign fold_start_bank = (state_q == ST_FOLD) && fold_free && !group_ready && bank_ready;
  assign fold_done = (state_q == ST_FOLD) && go_seen_q && fold_free &&
                     ((CHUNK_W + 1)'(fold_group_q) == groups) && (bank_count_q == '0);

  assign term_ready_o = (state_q == ST_FOLD) && !go_seen_q && (bank_count_q != BANK_W'(ERA_LANES));

  always_comb begin
    fold_sum = '0;
    for (int t = 0; t < ERA_LANES; t++) begin
      fold_sum ^= product[t];
    end
  end

  // Locator and evaluator bounds
  assign loc_factor_last = (loc_factor_q == parity_q - 1'b1);
  assign eval_chunk_last = ((CHUNK_W + 1)'(eval_chunk_q) == groups - 1'b1);
  assign eval_step_last = eval_chunk_last ? parity_q - 1'b1 :
                                            PAR_W'({eval_chunk_q, {LANE_W{1'b1}}});
  assign eval_tindex = SIGNED_W'({eval_chunk_q, {LANE_W{1'b0}}}) - SIGNED_W'(1) -
                       SIGNED_W'(eval_step_q);
  assign eval_vindex = eval_load_q ? SIGNED_W'(parity_q) :
                                     SIGNED_W'(parity_q) - SIGNED_W'(1) - SIGNED_W'(eval_step_q);

  // Start the lane schedule after the last evaluator step
  assign forney_begin = (state_q == ST_EVALUATOR) && !eval_load_q
                        && (eval_step_q == eval_step_last) && eval_chunk_last;

  brc_era_forney u_forney (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .begin_i  (forney_begin),
      .run_i    (state_q == ST_FORNEY),
      .clear_i  (clear),
      .parity_i (parity_q),
      .groups_i (groups),
      .point_i  (point_q),
      .omega_i  (omega_q),
      .vpoly_i  (vpoly_q),
      .token_o  (token_emit),
      .x_start_o(x_start),
      .top_o    (fs_top)
  );

  // Multiplier operands
  always_comb begin
    for (int t = 0; t < ERA_LANES; t++) begin
      mul_a[t] = '0;
      mul_b[t] = '0;
      unique case (state_q)
        ST_FOLD: begin
          mul_a[t] = lane_acc_q[t];
          mul_b[t] = lane_x_q[t];
        end
        ST_LOCATOR: begin
          mul_a[t] = bcast_q;
          mul_b[t] = read_coef(vpoly_q, lane_entry(loc_chunk_q, t));
        end
        ST_EVALUATOR: begin
          mul_a[t] = bcast_q;
          mul_b[t] = lane_acc_q[t];
        end
        ST_FORNEY: begin
          unique case (token_q[t].kind)
            TOKEN_OMEGA, TOKEN_FINAL: begin
              mul_a[t] = lane_acc_q[t];
              mul_b[t] = (token_q[t].kind == TOKEN_FINAL) ? inv_q : lane_x_q[t];
            end
            TOKEN_VPRIME: begin
              mul_a[t] = lane_vp_q[t];
              mul_b[t] = lane_y_q[t];
            end
            TOKEN_DENOM: begin
              mul_a[t] = lane_vp_q[t];
              mul_b[t] = lane_x_q[t];
            end
            default: ;
          endcase
        end
        default: ;
      endcase
      product[t] = gf_mul(mul_a[t], mul_b[t]);
    end
  end

  // Next state
  always_comb begin
    state_d           = state_q;
    parity_d          = parity_q;
    check_d           = check_q;
    go_seen_d         = go_seen_q;
    loaded_d          = loaded_q;
    fold_group_d      = fold_group_q;
    fold_run_d        = fold_run_q;
    fold_step_d       = fold_step_q;
    bank_count_d      = bank_count_q;
    loc_issue_d       = 1'b0;
    loc_factor_d      = loc_factor_q;
    loc_issue_chunk_d = loc_issue_chunk_q;
    loc_valid_d       = 1'b0;
    loc_last_d        = 1'b0;
    loc_chunk_d       = loc_chunk_q;
    eval_load_d       = 1'b0;
    eval_chunk_d      = eval_chunk_q;
    eval_step_d       = eval_step_q;
    token_d           = {token_q[ERA_LANES-2:0], token_emit};
    active_d          = active_q;
    out_valid_d       = 1'b0;
    out_index_d       = out_index_q;
    out_count_d       = out_count_q;
    done_d            = 1'b0;
    syn_zero_d        = syn_zero_q;

    point_d           = point_q;
    value_d           = value_q;
    syn_d             = syn_q;
    vpoly_d           = vpoly_q;
    omega_d           = omega_q;
    bank_point_d      = bank_point_q;
    bank_value_d      = bank_value_q;
    lane_x_d          = lane_x_q;
    lane_y_d          = lane_y_q;
    lane_acc_d        = lane_acc_q;
    lane_vp_d         = lane_vp_q;
    bcast_d           = bcast_q;
    denom_d           = '0;
    out_value_d       = out_value_q;
    out_vprime_d      = out_vprime_q;

    unique case (state_q)
      // Loads, terms and the fold of every group of sixteen entries
      ST_FOLD: begin
        if (go_i) begin
          go_seen_d = 1'b1;
        end
        if (ld_fire) begin
          point_d[ld_index_i] = entry_point;
          value_d[ld_index_i] = ld_value_i;
          syn_d[ld_index_i] = ld_syn_i ^ read_entry(syn_d, ld_index_i);
          loaded_d = loaded_q + 1'b1;
        end
        if (term_fire) begin
          bank_point_d[bank_count_q[LANE_W-1:0]] = entry_point;
          bank_value_d[bank_count_q[LANE_W-1:0]] = term_value_i;
          bank_count_d                           = bank_count_q + 1'b1;
        end

        if (fold_run_q) begin
          syn_d[fold_step_q-1'b1] = fold_sum ^ read_entry(syn_d, fold_step_q - 1'b1);
          lane_acc_d = product;
          fold_step_d = fold_step_q + 1'b1;
          if (fold_last) begin
            fold_run_d = 1'b0;
          end
        end

        // The new group's lanes load in the last step of the group before
        if (fold_start_load) begin
          for (int t = 0; t < ERA_LANES; t++) begin
            lane_x_d[t] = read_entry(point_q, lane_entry(fold_group_q, t));
            lane_acc_d[t] = (lane_entry(fold_group_q, t) >= parity_q) ? '0 :
                read_entry(value_q, lane_entry(fold_group_q, t));
          end
          fold_group_d = fold_group_q + 1'b1;
        end else if (fold_start_bank) begin
          for (int t = 0; t < ERA_LANES; t++) begin
            lane_x_d[t]   = bank_point_q[t];
            lane_acc_d[t] = (BANK_W'(t) < bank_count_q) ? bank_value_q[t] : '0;
          end
          bank_count_d = '0;
        end
        if (fold_start_load || fold_start_bank) begin
          fold_run_d  = 1'b1;
          fold_step_d = PAR_W'(1);
        end

        // Leave the folds for the check, the evaluator or the locator
        if (fold_done) begin
          if (check_q) begin
            state_d = ST_CHECK;
          end else if (VPOLY_IN) begin
            state_d      = ST_EVALUATOR;
            vpoly_d      = v_coef_i;
            eval_load_d  = 1'b1;
            eval_chunk_d = '0;
          end else begin
            state_d           = ST_LOCATOR;
            vpoly_d           = '0;
            vpoly_d[0]        = sym_t'(1);
            loc_issue_d       = 1'b1;
            loc_factor_d      = '0;
            loc_issue_chunk_d = '0;
          end
        end
      end

      ST_CHECK: begin
        syn_zero_d = syn_all_zero;
        done_d     = 1'b1;
        state_d    = ST_IDLE;
      end

      // Multiply V(x) by (x + X_m) a chunk at a time. The top chunk goes first, so every chunk still
      // reads the old coefficients below it.
      ST_LOCATOR: begin
        if (loc_issue_q) begin
          bcast_d     = read_entry(point_q, loc_factor_q);
          loc_chunk_d = loc_issue_chunk_q;
          loc_valid_d = 1'b1;
          loc_issue_d = 1'b1;
          if (loc_issue_chunk_q != '0) begin
            loc_issue_chunk_d = loc_issue_chunk_q - 1'b1;
          end else if (loc_factor_last) begin
            loc_issue_d = 1'b0;
            loc_last_d  = 1'b1;
          end else begin
            loc_factor_d      = loc_factor_q + 1'b1;
            loc_issue_chunk_d = CHUNK_W'((loc_factor_q + PAR_W'(2)) >> LANE_W);
          end
        end
        if (loc_valid_q) begin
          if (loc_chunk_q == '0) begin
            vpoly_d[0] = product[0];
          end
          for (int i = 1; i <= PAR_MAX; i++) begin
            if (i / ERA_LANES == int'(loc_chunk_q)) begin
              vpoly_d[i] = vpoly_q[i-1] ^ product[i%ERA_LANES];
            end
          end
          if (loc_last_q) begin
            state_d      = ST_EVALUATOR;
            eval_load_d  = 1'b1;
            eval_chunk_d = '0;
          end
        end
      end

      // Lane t of chunk c forms coefficient 16c + t of Omega(x) = T(x) Lambda(x) mod x^(n-k). The
      // syndromes shift through the lanes while lambda_j = v_(n-k-j) is broadcast.
      ST_EVALUATOR: begin
        bcast_d = (eval_vindex < 0) ? '0 : read_coef(vpoly_q, eval_vindex[PAR_W-1:0]);
        if (eval_load_q) begin
          for (int t = 0; t < ERA_LANES; t++) begin
            lane_acc_d[t] = read_entry(syn_q, lane_entry(eval_chunk_q, t));
            omega_d[lane_entry(eval_chunk_q, t)] = '0;
          end
          eval_step_d = '0;
        end else begin
          for (int t = 0; t < ERA_LANES; t++) begin
            omega_d[lane_entry(eval_chunk_q, t)] = product[t] ^
                read_entry(omega_q, lane_entry(eval_chunk_q, t));
          end
          lane_acc_d[0] = (eval_tindex < 0) ? '0 : read_entry(syn_q, eval_tindex[PAR_W-1:0]);
          for (int t = 1; t < ERA_LANES; t++) begin
            lane_acc_d[t] = lane_acc_q[t-1];
          end
          eval_step_d = eval_step_q + 1'b1;
          if (eval_step_q == eval_step_last) begin
            if (eval_chunk_last) begin
              state_d     = ST_FORNEY;
              out_count_d = '0;
            end else begin
              eval_load_d  = 1'b1;
              eval_chunk_d = eval_chunk_q + 1'b1;
            end
          end
        end
      end

      // Lane t runs the schedule of lane 0 delayed by t cycles, so the lanes finish one a cycle in
      // point order and share one inverse table.
      ST_FORNEY: begin
        for (int t = 0; t < ERA_LANES; t++) begin
          unique case (token_q[t].kind)
            TOKEN_START: begin
              lane_x_d[t]   = x_start;
              lane_y_d[t]   = gf_square(x_start);
              lane_acc_d[t] = token_q[t].coef;
              lane_vp_d[t]  = read_coef(vpoly_q, fs_top);
              active_d[t]   = (lane_entry(token_q[t].round, t) < parity_q);
            end
            TOKEN_OMEGA: lane_acc_d[t] = product[t] ^ token_q[t].coef;
            TOKEN_VPRIME: lane_vp_d[t] = product[t] ^ token_q[t].coef;
            TOKEN_DENOM: begin
              if (active_q[t]) begin
                denom_d |= product[t];
              end
            end
            default: ;
          endcase
        end

        // Collect the finishing lane
        if (final_hit != '0) begin
          out_valid_d  = 1'b1;
          out_value_d  = final_value;
          out_vprime_d = final_vprime;
          out_index_d  = out_count_q;
          out_count_d  = out_count_q + 1'b1;
        end

        if (out_valid_q && (out_index_q == parity_q - 1'b1)) begin
          done_d  = 1'b1;
          state_d = ST_IDLE;
        end
      end

      default: ;
    endcase

    // Start or abort
    if (clear) begin
      state_d      = ST_IDLE;
      go_seen_d    = 1'b0;
      loaded_d     = '0;
      fold_group_d = '0;
      fold_run_d   = 1'b0;
      fold_step_d  = '0;
      bank_count_d = '0;
      loc_issue_d  = 1'b0;
      loc_valid_d  = 1'b0;
      eval_load_d  = 1'b0;
      token_d      = '0;
      active_d     = '0;
      out_valid_d  = 1'b0;
      done_d       = 1'b0;
    end
    if (start_i) begin
      state_d  = ST_FOLD;
      parity_d = parity_i;
      check_d  = check_i;
      syn_d    = '0;
    end
  end

  // Select the finishing lane
  always_comb begin
    final_value  = '0;
    final_vprime = '0;
    for (int t = 0; t < ERA_LANES; t++) begin
      final_hit[t] = (token_q[t].kind == TOKEN_FINAL) && active_q[t];
      if (final_hit[t]) begin
        final_value |= product[t];
        final_vprime |= lane_vp_q[t];
      end
    end
  end

  always_comb begin
    syn_all_zero = 1'b1;
    for (int i = 0; i < PAR_MAX; i++) begin
      if ((i < int'(parity_q)) && (syn_q[i] != '0)) begin
        syn_all_zero = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= ST_IDLE;
      parity_q          <= '0;
      check_q           <= 1'b0;
      go_seen_q         <= 1'b0;
      loaded_q          <= '0;
      fold_group_q      <= '0;
      fold_run_q        <= 1'b0;
      fold_step_q       <= '0;
      bank_count_q      <= '0;
      loc_issue_q       <= 1'b0;
      loc_factor_q      <= '0;
      loc_issue_chunk_q <= '0;
      loc_valid_q       <= 1'b0;
      loc_last_q        <= 1'b0;
      loc_chunk_q       <= '0;
      eval_load_q       <= 1'b0;
      eval_chunk_q      <= '0;
      eval_step_q       <= '0;
      token_q           <= '0;
      active_q          <= '0;
      out_valid_q       <= 1'b0;
      out_index_q       <= '0;
      out_count_q       <= '0;
      done_q            <= 1'b0;
      syn_zero_q        <= 1'b0;
    end else begin
      state_q           <= state_d;
      parity_q          <= parity_d;
      check_q           <= check_d;
      go_seen_q         <= go_seen_d;
      loaded_q          <= loaded_d;
      fold_group_q      <= fold_group_d;
      fold_run_q        <= fold_run_d;
      fold_step_q       <= fold_step_d;
      bank_count_q      <= bank_count_d;
      loc_issue_q       <= loc_issue_d;
      loc_factor_q      <= loc_factor_d;
      loc_issue_chunk_q <= loc_issue_chunk_d;
      loc_valid_q       <= loc_valid_d;
      loc_last_q        <= loc_last_d;
      loc_chunk_q       <= loc_chunk_d;
      eval_load_q       <= eval_load_d;
      eval_chunk_q      <= eval_chunk_d;
      eval_step_q       <= eval_step_d;
      token_q           <= token_d;
      active_q          <= active_d;
      out_valid_q       <= out_valid_d;
      out_index_q       <= out_index_d;
      out_count_q       <= out_count_d;
      done_q            <= done_d;
      syn_zero_q        <= syn_zero_d;
    end
  end

  // Data registers need no reset because each job writes them before it reads them
  always_ff @(posedge clk_i) begin
    point_q      <= point_d;
    value_q      <= value_d;
    syn_q        <= syn_d;
    vpoly_q      <= vpoly_d;
    omega_q      <= omega_d;
    bank_point_q <= bank_point_d;
    bank_value_q <= bank_value_d;
    lane_x_q     <= lane_x_d;
    lane_y_q     <= lane_y_d;
    lane_acc_q   <= lane_acc_d;
    lane_vp_q    <= lane_vp_d;
    bcast_q      <= bcast_d;
    denom_q      <= denom_d;
    inv_q        <= brc_gf_rom_pkg::gf_inv(denom_q);
    out_value_q  <= out_value_d;
    out_vprime_q <= out_vprime_d;
  end

  assign busy_o       = (state_q != ST_IDLE);
  assign out_valid_o  = out_valid_q;
  assign out_index_o  = out_index_q;
  assign out_value_o  = out_value_q;
  assign out_vprime_o = out_vprime_q;
  assign done_o       = done_q;
  assign syn_zero_o   = syn_zero_q;
  assign v_coef_o     = vpoly_q;

  // Protocol checks
`ifndef BRC_NO_ASSERT
  logic job_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_open_q <= 1'b0;
    end else if (start_i) begin
      job_open_q <= 1'b1;
    end else if (abort_i || done_o) begin
      job_open_q <= 1'b0;
    end
  end

  logic [ERA_LANES-1:0] denom_hit;

  always_comb begin
    for (int t = 0; t < ERA_LANES; t++) begin
      denom_hit[t] = (token_q[t].kind == TOKEN_DENOM) && active_q[t];
    end
  end

  `BRC_ASSERT(a_done_once, done_o |-> job_open_q, clk_i, rst_ni)
  `BRC_ASSERT(a_final_single, $onehot0(final_hit), clk_i, rst_ni)
  `BRC_ASSERT(a_denom_single, $onehot0(denom_hit), clk_i, rst_ni)
`endif

  `BRC_ASSERT(a_parity_legal, start_i |-> (parity_i >= PAR_W'(2)) && (parity_i <= PAR_W'(PAR_MAX)),
              clk_i, rst_ni)
  `BRC_ASSERT(a_load_phase, ld_valid_i |-> (state_q == ST_FOLD) && !go_seen_q && !start_i, clk_i,
              rst_ni)
  `BRC_ASSERT(a_load_order, ld_valid_i |-> (ld_index_i == loaded_q) && (loaded_q < parity_q),
              clk_i, rst_ni)
  `BRC_ASSERT(a_term_after_loads, term_valid_i |-> !ld_valid_i && (loaded_q == parity_q), clk_i,
              rst_ni)
  `BRC_ASSERT(a_term_hold, term_valid_i && !term_ready_o && !clear |=> term_valid_i, clk_i, rst_ni)
  `BRC_ASSERT(a_go_once, go_i |-> (state_q == ST_FOLD) && !go_seen_q, clk_i, rst_ni)
  `BRC_ASSERT(a_go_loaded, go_i |-> (loaded_q + PAR_W'(ld_valid_i)) == parity_q, clk_i, rst_ni)
  `BRC_ASSERT(a_out_active, out_valid_o |-> busy_o && !check_q, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_busy_known, busy_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_out_valid_known, out_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_done_known, done_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_term_ready_known, term_ready_o, clk_i, rst_ni)

  // Index ranges of the array reads
  `BRC_ASSERT(a_load_index, ld_fire |-> ld_index_i < PAR_W'(PAR_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_fold_index, fold_run_q |-> fold_step_q - 1'b1 < PAR_W'(PAR_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_fold_group, fold_start_load |-> fold_group_q < CHUNK_W'(PAR_MAX / ERA_LANES),
              clk_i, rst_ni)
  `BRC_ASSERT(a_locator_index,
              (state_q == ST_LOCATOR) && loc_issue_q |-> loc_factor_q < PAR_W'(PAR_MAX), clk_i,
              rst_ni)
  `BRC_ASSERT(a_evaluator_chunk,
              state_q == ST_EVALUATOR |-> eval_chunk_q < CHUNK_W'(PAR_MAX / ERA_LANES), clk_i,
              rst_ni)
  `BRC_ASSERT(a_evaluator_vindex,
              (state_q == ST_EVALUATOR) && (eval_vindex >= 0) |-> eval_vindex <= SIGNED_W'(PAR_MAX),
              clk_i, rst_ni)
  `BRC_ASSERT(
      a_evaluator_tindex,
      (state_q == ST_EVALUATOR) && !eval_load_q && (eval_tindex >= 0) |-> eval_tindex < SIGNED_W'(PAR_MAX),
      clk_i, rst_ni)

  `BRC_COVER(c_check_nonzero, done_o && check_q && !syn_zero_o, clk_i, rst_ni)
  `BRC_COVER(c_term_stall, term_valid_i && !term_ready_o, clk_i, rst_ni)

endmodule : brc_era_core
