// Selector definitions

package brc_sel_pkg;

  import brc_pkg::*;

  // Sort key: the erased flag inverted above the reliability, so that erased symbols come first
  // and are ordered by their own reliability, as the unreliable set is defined
  localparam int SEL_KEY_W = LLR_MAG_W + 1;
  localparam int LANE_W = $clog2(LANES);

  // Candidates waiting between verdict and record commit
  localparam int SEL_CANDS = 8;
  localparam int SEL_CAND_W = $clog2(SEL_CANDS);

  // Record copies beyond the entries, written before the admission decision is known
  localparam int SEL_SPARES = 2;

  // Records queued for the writer while it is busy
  // Under the hard decoder's start spacing the writer never has more than 12 cycles of work left
  // when a word's pass 2 starts, so only words of at most 11 rows (22 record rows) wait.
  // scripts/sel_queue_search.py searches every word sequence at that spacing and finds at most
  // three waiting at once, which some sequences reach. a_push_fits and a_array_free check it in
  // simulation.
  localparam int SEL_STAGES = 3;
  localparam int SEL_STAGE_W = $clog2(SEL_STAGES);
  localparam int SEL_STAGE_ROWS = 24;

  // Record rows written a cycle, one store bank each
  localparam int SEL_BANKS = LANES;
  localparam int SEL_BANK_W = $clog2(SEL_BANKS);
  localparam int SEL_BANK_ROWS = PAR_MAX / SEL_BANKS;

  typedef logic [SEL_KEY_W-1:0] sel_key_t;

  // Sorted symbol, placed by its row and lane until the word length is known
  typedef struct packed {
    logic [ROW_W-1:0]  row;
    logic [LANE_W-1:0] lane;
    sym_t              hard;
    sym_t              second;
  } sel_entry_t;

  localparam int SEL_ENTRY_W = $bits(sel_entry_t);

endpackage : brc_sel_pkg
