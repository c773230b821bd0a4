// Reference model imports

package brc_model_pkg;

  localparam int MODEL_N_MAX = 512;
  localparam int MODEL_PAR_MAX = 48;
  localparam int MODEL_LLR_LEN = 5120;
  localparam int MODEL_COEF_LEN = 50;

  // Hard decoder results
  localparam int MODEL_CLEAN = 0;
  localparam int MODEL_CORRECTED = 1;
  localparam int MODEL_FAILED = 2;
  localparam int MODEL_TOO_MANY_ERASURES = 3;

  // Channel kinds
  localparam int MODEL_CHANNEL_AWGN = 0;
  localparam int MODEL_CHANNEL_BURST = 1;

  // How a word was decoded, for its output reliability
  localparam int MODEL_REL_HARD = 0;
  localparam int MODEL_REL_SOFT = 1;
  localparam int MODEL_REL_UNCORRECTABLE = 2;

  // Reliability table entries
  localparam int MODEL_REL_KEEP = 0;
  localparam int MODEL_REL_FIX = 4;
  localparam int MODEL_REL_SOFT_KEEP = 8;
  localparam int MODEL_REL_SOFT_FIX = 9;
  localparam int MODEL_REL_UNC_CAP = 10;
  localparam int MODEL_REL_TABLE_LEN = 11;

  // Word rules, of which a hard-path word's is its class 0 to 3
  localparam int MODEL_RULE_UNCHECKED = 4;
  localparam int MODEL_RULE_SOFT = 5;
  localparam int MODEL_RULE_UNCORRECTABLE = 6;

  // Encoder, metrics and syndromes
  import "DPI-C" function int brc_model_encode(
    input  int n,
    input  int k,
    input  int msg[512],
    output int cw[512]
  );

  import "DPI-C" function void brc_model_metrics(
    input  int n,
    input  int thresh,
    input  int llr[5120],
    output int hard[512],
    output int rel[512],
    output int weak_bit[512],
    output int erased[512]
  );

  import "DPI-C" function int brc_model_syndromes(
    input  int n,
    input  int k,
    input  int word[512],
    output int syn[48]
  );

  // Decoders
  import "DPI-C" function int brc_model_hard_decode(
    input  int n,
    input  int k,
    input  int hard[512],
    input  int erased[512],
    output int word_out[512],
    output int err_count,
    output int rho
  );

  import "DPI-C" function int brc_model_soft_decode(
    input  int n,
    input  int k,
    input  int eta,
    input  int thresh,
    input  int llr[5120],
    output int word_out[512],
    output int tv_index,
    output int err_count,
    output int eta_job
  );

  import "DPI-C" function int brc_model_soft_latency(
    input int n,
    input int k,
    input int eta_job,
    input int rho,
    input int p
  );

  import "DPI-C" function int brc_model_soft_latency_out(
    input int n,
    input int k,
    input int eta_job,
    input int rho,
    input int p,
    input int out_parity
  );

  import "DPI-C" function int brc_model_corr_latency(
    input int n,
    input int k,
    input int rho
  );

  import "DPI-C" function int brc_model_interp_occupancy(
    input int n,
    input int k,
    input int eta_job,
    input int rho,
    input int p
  );

  import "DPI-C" function int brc_model_interp_latency(
    input int n,
    input int k,
    input int eta_job,
    input int rho,
    input int p
  );

  import "DPI-C" function int brc_model_out_latency(
    input int n,
    input int k,
    input int out_parity
  );

  // Channel
  import "DPI-C" function int brc_model_channel(
    input  int seed,
    input  int kind,
    input  int snr_centi_db,
    input  int burst_param,
    input  int n,
    input  int k,
    input  int cw[512],
    output int llr[5120]
  );

  // Combining
  import "DPI-C" function void brc_model_combine(
    input  int n,
    input  int retained[5120],
    input  int reread[5120],
    output int sum[5120]
  );

  // Output reliability and margin
  import "DPI-C" function int brc_model_reliability(
    input  int n,
    input  int k,
    input  int kind,
    input  int rho,
    input  int hard[512],
    input  int rel[512],
    input  int erased_in[512],
    input  int erased_out[512],
    input  int word[512],
    input  int rel_table[11],
    output int rel_out[512],
    output int margin
  );

  // Soft-path internals
  import "DPI-C" function int brc_model_eta_job(
    input int n,
    input int k,
    input int eta,
    input int rho
  );

  import "DPI-C" function int brc_model_unreliable_set(
    input  int n,
    input  int k,
    input  int eta,
    input  int thresh,
    input  int llr[5120],
    output int pos[48],
    output int rank[48]
  );

  import "DPI-C" function int brc_model_reenc_points(
    input  int n,
    input  int k,
    input  int eta,
    input  int thresh,
    input  int llr[5120],
    input  int tv_index,
    output int point_pos[48],
    output int point_y[48]
  );

  import "DPI-C" function int brc_model_interp_vector(
    input  int n,
    input  int k,
    input  int eta,
    input  int thresh,
    input  int llr[5120],
    input  int tv_index,
    output int q0[49],
    output int q1[49],
    output int root_count
  );

  // Point-list interpolation and acceptance
  import "DPI-C" function int brc_model_interp_points(
    input  int count,
    input  int pos[48],
    input  int y[48],
    output int q0[50],
    output int q1[50],
    output int wdeg[2],
    output int q1_deg[2],
    output int x_deg[2]
  );

  import "DPI-C" function int brc_model_accept_points(
    input  int n,
    input  int count,
    input  int q1[50],
    output int root_count
  );

  // Threshold adaptation: event result bits and channel settings
  localparam int MODEL_ADAPT_CHANGED = 1;
  localparam int MODEL_ADAPT_BOUND = 2;
  localparam int MODEL_ADAPT_COUNTED = 4;
  localparam int MODEL_ADAPT_CTLS = 16;
  localparam int MODEL_ADAPT_VALLEY = 0;
  localparam int MODEL_ADAPT_CLIFF = 1;

  // Threshold controllers
  import "DPI-C" function void brc_model_adapt_restart(
    input int ctl,
    input int enable,
    input int tau,
    input int win,
    input int probe,
    input int hyst,
    input int tau_min,
    input int tau_max
  );

  import "DPI-C" function int brc_model_adapt_event(
    input int ctl,
    input int thresh,
    input int fail
  );

  import "DPI-C" function void brc_model_adapt_state(
    input  int ctl,
    output int tau,
    output int dir_up,
    output int count,
    output int fails,
    output int last,
    output int held,
    output int windows,
    output int probing,
    output int bound_seen
  );

  // Adaptation channel and the failures of a fixed threshold
  import "DPI-C" function int brc_model_adapt_channel(
    input  int seed,
    input  int setting,
    input  int n,
    input  int k,
    input  int cw[512],
    output int llr[5120]
  );

  import "DPI-C" function int brc_model_adapt_failures(
    input int setting,
    input int n,
    input int k,
    input int first_seed,
    input int words,
    input int thresh
  );

endpackage : brc_model_pkg
