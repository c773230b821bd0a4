// Test-vector walk of one interpolator

`include "brc_assert.svh"

module brc_interp_walk
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_interp_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic         [  PTS_W-1:0] points_i,
    input  logic         [   TV_W-1:0] first_index_i,
    input  logic         [   TV_W-1:0] last_index_i,
    input  logic                       advance_i,
    input  sym_t         [PTS_MAX-1:0] point_a_i,
    input  sym_t         [ETA_MAX-1:0] point_a_inv_i,
    input  sym_t         [PTS_MAX-1:0] point_hard_i,
    input  sym_t         [PTS_MAX-1:0] point_second_i,
    output interp_step_t               step_o
);

  interp_step_e             kind_q;
  interp_step_e             kind_d;
  logic         [PTS_W-1:0] point_q;
  logic         [PTS_W-1:0] point_d;
  logic         [ TV_W-1:0] index_q;
  logic         [ TV_W-1:0] index_d;
  logic         [ TV_W-1:0] mask_q;
  logic         [ TV_W-1:0] mask_d;
  logic         [PTS_W-1:0] points_q;
  logic         [ TV_W-1:0] last_q;
  logic         [ETA_W-1:0] flip;
  logic                     flip_set;
  logic                     fwd_second;
  sym_t                     fwd_y;

  // Rank whose mask bit the next backward-forward step flips
  assign flip = trailing_zeros(index_q);
  assign flip_set = (flip < ETA_W'(TV_W)) ? mask_q[flip] : 1'b0;

  // Forward points up to rank eta_job - 1 follow the mask, the others are hard
  assign fwd_second = (point_q < PTS_W'(TV_W)) && mask_q[point_q[ETA_W-1:0]];
  assign fwd_y = (point_q < PTS_W'(PTS_MAX)) ?
      (fwd_second ? point_second_i[point_q] : point_hard_i[point_q]) : '0;

  // Describe the next step
  always_comb begin
    step_o      = '0;
    step_o.kind = kind_q;
    if (kind_q == STEP_BF) begin
      step_o.point = PTS_W'(flip);
      step_o.a     = point_a_i[flip];
      step_o.a_inv = (flip < ETA_W'(ETA_MAX)) ? point_a_inv_i[flip] : '0;
      step_o.y_old = flip_set ? point_second_i[flip] : point_hard_i[flip];
      step_o.y_new = flip_set ? point_hard_i[flip] : point_second_i[flip];
    end else begin
      step_o.point = point_q;
      step_o.a     = (point_q < PTS_W'(PTS_MAX)) ? point_a_i[point_q] : '0;
      step_o.y_old = fwd_y;
      step_o.y_new = fwd_y;
    end
  end

  // Advance through the forward points, then the range
  always_comb begin
    kind_d  = kind_q;
    point_d = point_q;
    index_d = index_q;
    mask_d  = mask_q;
    if (start_i) begin
      kind_d  = (points_i == '0) ? STEP_END : STEP_FWD;
      point_d = '0;
      index_d = first_index_i + 1'b1;
      mask_d  = gray(first_index_i);
    end else if (advance_i) begin
      unique case (kind_q)
        STEP_FWD: begin
          point_d = point_q + 1'b1;
          if (point_q == points_q - 1'b1) begin
            kind_d = (index_q > last_q) ? STEP_END : STEP_BF;
          end
        end
        STEP_BF: begin
          mask_d[flip] = !flip_set;
          index_d = index_q + 1'b1;
          if (index_q == last_q) begin
            kind_d = STEP_END;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q   <= STEP_END;
      point_q  <= '0;
      index_q  <= '0;
      mask_q   <= '0;
      points_q <= '0;
      last_q   <= '0;
    end else begin
      kind_q  <= kind_d;
      point_q <= point_d;
      index_q <= index_d;
      mask_q  <= mask_d;
      if (start_i) begin
        points_q <= points_i;
        last_q   <= last_index_i;
      end
    end
  end

  // Ranks stay below the point count
  `BRC_ASSERT(WalkFlipInRange, kind_q == STEP_BF |-> PTS_W'(flip) < points_q, clk_i, rst_ni)
  `BRC_ASSERT(WalkPointInRange, kind_q == STEP_FWD |-> point_q < points_q, clk_i, rst_ni)
  `BRC_ASSERT(WalkBackwardIndexNonzero, kind_q == STEP_BF |-> index_q != '0, clk_i, rst_ni)

  // Index ranges of the point reads
  `BRC_ASSERT(WalkFlipIndex, kind_q == STEP_BF |-> flip < ETA_W'(ETA_MAX), clk_i, rst_ni)
  `BRC_ASSERT(WalkForwardIndex, kind_q == STEP_FWD |-> point_q < PTS_W'(PTS_MAX), clk_i, rst_ni)

endmodule : brc_interp_walk
