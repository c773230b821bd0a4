// Polynomial selection types

package brc_psel_pkg;

  import brc_pkg::*;
  import brc_soft_pkg::*;

  // Snapshot buffers of one interpolator, and jobs held at once
  localparam int PSEL_BUFS = 2;
  localparam int PSEL_BUF_W = 1;
  localparam int PSEL_JOBS = 2;
  localparam int PSEL_JOB_W = 1;

  // Root count of one snapshot, up to n
  localparam int PSEL_ROOT_W = N_W;

  typedef logic [PSEL_BUF_W-1:0] psel_buf_idx_t;
  typedef logic [PSEL_JOB_W-1:0] psel_job_idx_t;

  // Snapshot buffer state
  typedef enum logic [1:0] {
    PSEL_BUF_FREE  = 2'd0,
    PSEL_BUF_WAIT  = 2'd1,
    PSEL_BUF_COUNT = 2'd2,
    PSEL_BUF_HELD  = 2'd3
  } psel_buf_state_e;

  typedef struct packed {
    psel_buf_state_e state;
    psel_job_idx_t   slot;
  } psel_buf_t;

  // Snapshot as kept for counting and the decision
  typedef struct packed {
    brc_job_tag_t         job;
    logic [TV_W-1:0]      index;
    logic [DEG_W-1:0]     q1_deg;
    sym_t [SNAP_COEF-1:0] q0;
    sym_t [SNAP_COEF-1:0] q1;
  } psel_entry_t;

  // Job parameters that selection needs
  typedef struct packed {
    logic             live;
    brc_job_tag_t     job;
    logic [N_W-1:0]   n;
    logic [DEG_W-1:0] half;
    logic [ETA_W-1:0] eta;
  } psel_job_t;

  // Root counter pipeline control
  typedef struct packed {
    logic          valid;
    logic          first;
    logic          last;
    psel_buf_idx_t buffer;
  } psel_lane_ctl_t;

endpackage : brc_psel_pkg
