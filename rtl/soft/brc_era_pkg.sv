// Erasure decoder core types

package brc_era_pkg;

  import brc_pkg::*;

  // Lanes, and the chunk of sixteen entries that a lane group covers
  localparam int ERA_LANES = 16;
  localparam int LANE_W = 4;
  localparam int CHUNK_W = 2;

  // Step counter of the Forney schedule
  localparam int STEP_W = 7;

  // Step of one Forney lane
  typedef enum logic [2:0] {
    TOKEN_NONE,
    TOKEN_START,
    TOKEN_OMEGA,
    TOKEN_VPRIME,
    TOKEN_DENOM,
    TOKEN_WAIT,
    TOKEN_FINAL
  } era_token_kind_e;

  typedef struct packed {
    era_token_kind_e    kind;
    logic [CHUNK_W-1:0] round;
    sym_t               coef;
  } era_token_t;

  // Entry of one lane in a group of sixteen
  function automatic logic [PAR_W-1:0] lane_entry(input logic [CHUNK_W-1:0] chunk, input int lane);
    return PAR_W'(int'({chunk, {LANE_W{1'b0}}}) + lane);
  endfunction

  // Read an entry, or zero past the end of the array
  function automatic sym_t read_entry(input sym_t [PAR_MAX-1:0] array,
                                      input logic [PAR_W-1:0] index);
    return (index < PAR_W'(PAR_MAX)) ? array[index] : '0;
  endfunction

  function automatic sym_t read_coef(input sym_t [PAR_MAX:0] poly, input logic [PAR_W-1:0] index);
    return (index < PAR_W'(PAR_MAX + 1)) ? poly[index] : '0;
  endfunction

endpackage : brc_era_pkg
