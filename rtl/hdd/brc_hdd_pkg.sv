// Hard decoder core timing

package brc_hdd_pkg;

  import brc_pkg::*;

  // Core sizes
  localparam int HDD_CHIEN_LANES = 2 * LANES;
  localparam int HDD_LAMBDA_LEN = PAR_MAX + 1;
  localparam int HDD_DEG_W = PAR_W;
  localparam int HDD_ITER_W = PAR_W;
  localparam int HDD_STEP_W = ROW_W - 1;
  localparam int HDD_LAT_W = 8;
  localparam int HDD_WAIT_W = 8;

  // A word holds the Chien search for at least this many cycles, so that its word record is still
  // in the front stage when its first error values reach the accumulators.
  localparam int HDD_CHIEN_MIN = 4;

  // Cycles from the eop row to the first Chien evaluation, besides the BM iterations
  localparam int HDD_CHIEN_START = 2;

  // Cycles from a Chien evaluation to its error values at the ports
  localparam int HDD_EP_DELAY = 3;

  // Cycles from the last error values to the verdict
  localparam int HDD_VERDICT_DELAY = 2;

  // Constant powers alpha^(step*j + offset) for j = 0 .. PAR_MAX
  typedef sym_t [HDD_LAMBDA_LEN-1:0] hdd_pow_t;

  // Word record carried between the core stages
  typedef struct packed {
    brc_job_tag_t         job;
    brc_geom_t            geom;
    logic [ERASCNT_W-1:0] rho;
  } hdd_core_word_t;

  // Waive unused geometry fields. The timing functions take the whole geometry and read only
  // rows and parity.
  /* verilator lint_off UNUSEDSIGNAL */

  // BM occupancy, one iteration a cycle with the first in the load cycle
  function automatic logic [HDD_LAT_W-1:0] hdd_bm_cycles(input brc_geom_t g);
    return HDD_LAT_W'(g.parity);
  endfunction

  // Chien evaluation cycles, one row pair a cycle
  function automatic logic [HDD_LAT_W-1:0] hdd_chien_cycles(input brc_geom_t g);
    logic [ROWCNT_W:0] padded;
    padded = {1'b0, g.rows} + 1'b1;
    return HDD_LAT_W'(padded >> 1);
  endfunction

  // Cycles a word holds the Chien stage
  function automatic logic [HDD_LAT_W-1:0] hdd_chien_slot(input brc_geom_t g);
    logic [HDD_LAT_W-1:0] cycles;
    cycles = hdd_chien_cycles(g);
    return (cycles < HDD_LAT_W'(HDD_CHIEN_MIN)) ? HDD_LAT_W'(HDD_CHIEN_MIN) : cycles;
  endfunction

  // Cycles from the eop row to the first error-pattern row pair
  function automatic logic [HDD_LAT_W-1:0] hdd_ep_first_latency(input brc_geom_t g);
    return hdd_bm_cycles(g) + HDD_LAT_W'(HDD_CHIEN_START + HDD_EP_DELAY);
  endfunction

  // Cycles from the eop row to the verdict
  function automatic logic [HDD_LAT_W-1:0] hdd_verdict_latency(input brc_geom_t g);
    return hdd_ep_first_latency(g) + hdd_chien_cycles(g) - 1'b1 + HDD_LAT_W'(HDD_VERDICT_DELAY);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Alpha to a constant power, for constant multipliers
  function automatic sym_t hdd_alpha_pow(input int exponent);
    int   reduced;
    sym_t power;
    reduced = exponent;
    while (reduced < 0) begin
      reduced += brc_gf_pkg::GF_ORDER;
    end
    while (reduced >= brc_gf_pkg::GF_ORDER) begin
      reduced -= brc_gf_pkg::GF_ORDER;
    end
    power = sym_t'(1);
    for (int i = 0; i < reduced; i++) begin
      power = brc_gf_pkg::gf_mul_alpha(power);
    end
    return power;
  endfunction

  // Multiply by a constant as a fixed XOR network, one column of the constant's matrix a bit
  function automatic sym_t hdd_mul_const(input sym_t value, input sym_t constant);
    sym_t column;
    sym_t product;
    column  = constant;
    product = '0;
    for (int i = 0; i < $bits(sym_t); i++) begin
      product ^= column & {$bits(sym_t) {value[i]}};
      column = brc_gf_pkg::gf_mul_alpha(column);
    end
    return product;
  endfunction

  // Table of constant powers
  function automatic hdd_pow_t hdd_pow_table(input int step, input int offset);
    hdd_pow_t powers;
    sym_t     ratio;
    ratio = hdd_alpha_pow(step);
    powers[0] = hdd_alpha_pow(offset);
    for (int j = 1; j < HDD_LAMBDA_LEN; j++) begin
      powers[j] = brc_gf_pkg::gf_mul(powers[j-1], ratio);
    end
    return powers;
  endfunction

endpackage : brc_hdd_pkg
