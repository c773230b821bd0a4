// Shortest deadline and backlog limit of a profile set

`include "brc_assert.svh"

module brc_csr_deadline
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_csr_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  dl_set_t                                   set_i,
    output logic     [DEADLINE_W-1:0]                 dl_min_o,
    output backlog_t                                  limit_o,
    output logic     [  PROFILES-1:0][DEADLINE_W-1:0] window_o
);

  localparam int STAGES = DL_STAGES;
  localparam dl_set_t RESET_SET = dl_reset_set();
  localparam dl_figures_t RESET_FIGURES = dl_figures(RESET_SET);

  dl_set_t                                      set_q;
  dl_set_t                                      figures_set_q;
  dl_figures_t                                  figures_q;
  logic        [DEADLINE_W-1:0]                 dl_min_q;
  backlog_t                                     limit_q;
  logic        [  PROFILES-1:0][DEADLINE_W-1:0] window_q;

  // Register the set, because its legality and out(w) take most of the cycle upstream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q <= RESET_SET;
    end else begin
      set_q <= set_i;
    end
  end

  // Form the minimum and maxima, then the limit and the windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      figures_set_q <= RESET_SET;
      figures_q     <= RESET_FIGURES;
      dl_min_q      <= RESET_FIGURES.dl_min;
      limit_q       <= dl_limit(RESET_FIGURES);
      for (int p = 0; p < PROFILES; p++) begin
        window_q[p] <= dl_window(RESET_SET[p].enable, RESET_SET[p].deadline, RESET_FIGURES.dl_min);
      end
    end else begin
      figures_set_q <= set_q;
      figures_q     <= dl_figures(set_q);
      dl_min_q      <= figures_q.dl_min;
      limit_q       <= dl_limit(figures_q);
      for (int p = 0; p < PROFILES; p++) begin
        window_q[p] <=
            dl_window(figures_set_q[p].enable, figures_set_q[p].deadline, figures_q.dl_min);
      end
    end
  end

  assign dl_min_o = dl_min_q;
  assign limit_o  = limit_q;
  assign window_o = window_q;

  if (PROFILES != 4) begin : g_bad_profiles
    $error("The deadline trees take four profiles");
  end

  // Outputs follow a set held for the pipeline's depth
  dl_figures_t input_figures;
  backlog_t    input_limit;

  assign input_figures = dl_figures(set_i);
  assign input_limit   = dl_limit(input_figures);

  `BRC_ASSERT(a_dl_min_formed, $stable(set_i) [* STAGES] |-> dl_min_o == input_figures.dl_min,
              clk_i, rst_ni)
  `BRC_ASSERT(a_limit_formed, $stable(set_i) [* STAGES] |-> limit_o == input_limit, clk_i, rst_ni)
  `BRC_ASSERT(a_limit_below_dl_min, DEADLINE_W'(limit_o) <= dl_min_o, clk_i, rst_ni)

endmodule : brc_csr_deadline
