// Hard decoder word records

package brc_hdd_word_pkg;

  import brc_pkg::*;

  // Word-buffer ring
  localparam int RING_ROWS = 512;
  localparam int RING_ADDR_W = $clog2(RING_ROWS);
  localparam int RING_USED_W = RING_ADDR_W + 1;

  // Error-pattern buffer, one bank a word
  localparam int EP_BANKS = 2;
  localparam int EP_PAIRS = ROWS_MAX / 2;
  localparam int EP_ADDR_W = $clog2(EP_BANKS * EP_PAIRS);
  localparam int EP_W = 2 * LANES * SYM_W;

  // Core verdict latency and the start-rule counters
  localparam int LAT_W = 9;
  localparam int SPAN_W = 11;

  // Word order and timing
  localparam int SEQ_W = 4;
  localparam int STAMP_W = 10;
  localparam int WORDS_PENDING = 8;
  localparam int PENDING_W = $clog2(WORDS_PENDING + 1);

  // Ring row contents
  localparam int RING_LLR_W = LANES * SYM_W * LLR_W + LANES;
  localparam int RING_HARD_W = LANES * SYM_W + LANES + LANES * REL_W;

  // Word between its last row and its pass 2
  typedef struct packed {
    brc_job_tag_t           job;
    logic [ROWCNT_W-1:0]    rows;
    logic [PROF_W-1:0]      profile;
    logic [LLR_MAG_W-1:0]   thresh;
    rel_t [REL_CLASSES-1:0] rel_keep;
    rel_t [REL_CLASSES-1:0] rel_fix;
    rel_t                   unc_cap;
    logic                   length_err;
    logic                   profile_err;
    logic                   bank;
    logic [SEQ_W-1:0]       seq;
    logic [STAMP_W-1:0]     start;
  } hdd_word_t;

  localparam int HDD_WORD_W = $bits(hdd_word_t);

endpackage : brc_hdd_word_pkg
