// Combining definitions

package brc_combine_pkg;

  import brc_pkg::*;

  // Slots
  localparam int COMBINE_SLOTS = 4;
  localparam int COMBINE_SLOT_W = RETAIN_W;

  // Slot state, as SLOT_STATE reads it
  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_BUSY    = 2'd1,
    SLOT_PENDING = 2'd2,
    SLOT_ARMED   = 2'd3
  } brc_slot_state_e;

  // One row of a slot: the LLRs of four symbols
  typedef sym_llr_t [LANES-1:0] brc_llr_row_t;

  // Word identity compared at a take
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [TAG_W-1:0]    tag;
    logic [N_W-1:0]      n;
  } brc_comb_key_t;

  // Word at its take, as retention needs it
  typedef struct packed {
    brc_job_tag_t      job;
    logic              retain;
    logic [PROF_W-1:0] profile_id;
    brc_comb_key_t     key;
  } brc_comb_word_t;

  // Firmware command
  typedef enum logic {
    SLOT_CMD_ARM  = 1'b0,
    SLOT_CMD_FREE = 1'b1
  } brc_slot_op_e;

  typedef struct packed {
    logic                      valid;
    brc_slot_op_e              op;
    logic [COMBINE_SLOT_W-1:0] slot;
    logic [STREAM_W-1:0]       stream;
    logic [TAG_W-1:0]          tag;
  } brc_slot_cmd_t;

  // Slot status for the register block
  typedef struct packed {
    logic                refused;
    brc_slot_state_e     state;
    logic [PROF_W-1:0]   profile_id;
    logic [STREAM_W-1:0] stream;
    logic [TAG_W-1:0]    tag;
  } brc_slot_status_t;

endpackage : brc_combine_pkg
