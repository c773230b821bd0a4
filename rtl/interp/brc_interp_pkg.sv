// Interpolator definitions

package brc_interp_pkg;

  import brc_pkg::*;
  import brc_soft_pkg::*;

  // Coefficient pairs of one component polynomial
  localparam int PAIRS = (COEF_MAX + 1) / 2;
  localparam int PAIR_W = $clog2(PAIRS);

  // Weighted degrees run from -1 to PTS_MAX
  localparam int WDEG_W = DEG_W + 1;

  // q1 degree reported for a zero q1
  localparam logic [DEG_W-1:0] DEG_NONE = '1;

  typedef logic signed [WDEG_W-1:0] wdeg_t;
  typedef logic [PAIR_W-1:0] pair_idx_t;

  // Two neighbouring coefficients, index 0 even
  typedef sym_t [1:0] coef_pair_t;

  // One pair of both components, index 0 = q0
  typedef coef_pair_t [1:0] poly_pair_t;

  // Step kinds of the walk
  typedef enum logic [1:0] {
    STEP_FWD = 2'd0,
    STEP_BF  = 2'd1,
    STEP_END = 2'd2
  } interp_step_e;

  // One step of the walk at point (a, y_old) moving to (a, y_new); forward steps have y_old == y_new
  typedef struct packed {
    interp_step_e     kind;
    logic [PTS_W-1:0] point;
    sym_t             a;
    sym_t             a_inv;
    sym_t             y_old;
    sym_t             y_new;
  } interp_step_t;

  // New pivot polynomial
  typedef enum logic [1:0] {
    PIVOT_SHIFT = 2'd0,
    PIVOT_COMB  = 2'd1,
    PIVOT_KEEP  = 2'd2
  } interp_pivot_out_e;

  // New other polynomial
  typedef enum logic {
    OTHER_MIX  = 1'b0,
    OTHER_COMB = 1'b1
  } interp_other_out_e;

  // Constants of one pass over the coefficient pairs
  typedef struct packed {
    logic              backward;
    logic              pivot;
    sym_t              scale_p;
    sym_t              scale_o;
    sym_t              disc_p;
    sym_t              disc_r;
    sym_t              a;
    sym_t              a_inv;
    interp_pivot_out_e pivot_out;
    interp_other_out_e other_out;
    logic              eval_fwd;
  } interp_pass_t;

  // Interpolator core states
  typedef enum logic [2:0] {
    CORE_IDLE   = 3'd0,
    CORE_INIT   = 3'd1,
    CORE_DECIDE = 3'd2,
    CORE_ISSUE  = 3'd3,
    CORE_DRAIN  = 3'd4,
    CORE_LAST   = 3'd5
  } interp_core_state_e;

  // Power registers of the evaluation at the next point
  typedef sym_t [3:0] eval_pow_t;

  // Trailing zero count of a nonzero index
  function automatic logic [ETA_W-1:0] trailing_zeros(input logic [TV_W-1:0] index);
    trailing_zeros = '0;
    for (int i = TV_W - 1; i >= 0; i--) begin
      if (index[i]) begin
        trailing_zeros = ETA_W'(i);
      end
    end
  endfunction

endpackage : brc_interp_pkg
