// Earliest-deadline output order

`include "brc_assert.svh"

module brc_sched_order
  import brc_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // New word key
    input logic                 key_valid_i,
    input logic  [   JOB_W-1:0] key_job_i,
    input logic  [STREAM_W-1:0] key_stream_i,
    input time_t                key_i,
    input logic                 key_fresh_i,

    // Key now counted in the order
    output logic             keyed_valid_o,
    output logic [JOB_W-1:0] keyed_job_o,

    // Stream choice
    input  logic [STREAMS-1:0] eligible_i,
    output logic [STREAMS-1:0] winner_o
);

  localparam int PAIRS = STREAMS * (STREAMS - 1) / 2;

  // A stream that never empties keeps its oldest key. A key that falls STALE_AGE behind
  // the clock is raised to STALE_RAISE behind it, so that key comparisons cannot wrap.
  localparam time_t STALE_AGE = time_t'(1) << (TIME_W - 3);
  localparam time_t STALE_RAISE = time_t'(1) << (TIME_W - 4);

  typedef logic [STREAM_W-1:0] stream_t;

  // Wrap-safe time order
  function automatic logic earlier(input time_t a, input time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  time_t               eff_q         [STREAMS];

  // One bit a stream pair, set when the lower stream goes first
  logic    [PAIRS-1:0] prec_q;
  logic    [PAIRS-1:0] prec_d;

  logic                fold_valid_q;
  logic    [JOB_W-1:0] fold_job_q;
  stream_t             fold_stream_q;
  time_t               fold_key_q;
  logic                fold_fresh_q;

  logic                cmp_valid_q;
  logic                cmp_word_q;
  logic    [JOB_W-1:0] cmp_job_q;
  stream_t             cmp_stream_q;
  time_t               cmp_key_q;

  stream_t             sweep_q;
  time_t               fold_eff;
  time_t               stale_limit;
  time_t               stale_raise;
  logic                sweep_stale;
  logic                fold_write;
  time_t               fold_value;
  stream_t             fold_target;

  // Fold the key into the stream minimum, or raise one stale idle stream
  assign fold_eff    = eff_q[fold_stream_q];
  assign stale_limit = now_i - STALE_AGE;
  assign stale_raise = now_i - STALE_RAISE;
  assign sweep_stale = earlier(eff_q[sweep_q], stale_limit);

  always_comb begin
    fold_write  = 1'b0;
    fold_value  = fold_key_q;
    fold_target = fold_stream_q;
    if (fold_valid_q) begin
      fold_write = 1'b1;
      if (!fold_fresh_q && !earlier(fold_key_q, fold_eff)) begin
        fold_value = fold_eff;
      end
    end else if (sweep_stale) begin
      fold_write  = 1'b1;
      fold_value  = stale_raise;
      fold_target = sweep_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q <= 1'b0;
      cmp_valid_q  <= 1'b0;
      cmp_word_q   <= 1'b0;
      sweep_q      <= '0;
      for (int s = 0; s < STREAMS; s++) begin
        eff_q[s] <= '0;
      end
    end else begin
      fold_valid_q <= key_valid_i;
      cmp_valid_q  <= fold_write;
      cmp_word_q   <= fold_valid_q;
      if (!fold_valid_q) begin
        sweep_q <= sweep_q + 1'b1;
      end
      if (fold_write) begin
        eff_q[fold_target] <= fold_value;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_valid_i) begin
      fold_job_q    <= key_job_i;
      fold_stream_q <= key_stream_i;
      fold_key_q    <= key_i;
      fold_fresh_q  <= key_fresh_i;
    end
    if (fold_write) begin
      cmp_job_q    <= fold_job_q;
      cmp_stream_q <= fold_target;
      cmp_key_q    <= fold_value;
    end
  end

  // Compare the new minimum with every stream
  logic [STREAMS-1:0] key_before;
  logic [STREAMS-1:0] key_not_after;

  always_comb begin
    time_t diff;
    for (int s = 0; s < STREAMS; s++) begin
      diff             = cmp_key_q - eff_q[s];
      key_before[s]    = diff[TIME_W-1];
      key_not_after[s] = diff[TIME_W-1] || (diff == '0);
    end
  end

  // Rewrite the pairs of the compared stream
  always_comb begin
    int index;
    index  = 0;
    prec_d = prec_q;
    for (int low = 0; low < STREAMS; low++) begin
      for (int high = low + 1; high < STREAMS; high++) begin
        if (cmp_valid_q && (int'(cmp_stream_q) == low)) begin
          prec_d[index] = key_not_after[high];
        end else if (cmp_valid_q && (int'(cmp_stream_q) == high)) begin
          prec_d[index] = !key_before[low];
        end
        index++;
      end
    end
  end

  // Every key starts equal, so the lower stream goes first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prec_q <= '1;
    end else begin
      prec_q <= prec_d;
    end
  end

  assign keyed_valid_o = cmp_valid_q && cmp_word_q;
  assign keyed_job_o   = cmp_job_q;

  // Pick the eligible stream that goes before all other eligible streams
  logic [STREAMS-1:0] ahead[STREAMS];

  always_comb begin
    int index;
    index = 0;
    for (int s = 0; s < STREAMS; s++) begin
      ahead[s] = '1;
    end
    for (int low = 0; low < STREAMS; low++) begin
      for (int high = low + 1; high < STREAMS; high++) begin
        ahead[low][high] = prec_q[index];
        ahead[high][low] = !prec_q[index];
        index++;
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      winner_o[s] = eligible_i[s] && (&(ahead[s] | ~eligible_i));
    end
  end

  `BRC_ASSERT(a_one_winner, (winner_o & (winner_o - 1'b1)) == '0, clk_i, rst_ni)
  `BRC_ASSERT(a_winner_found, (eligible_i == '0) || (winner_o != '0), clk_i, rst_ni)
  `BRC_ASSERT(a_key_spacing, !(key_valid_i && fold_valid_q), clk_i, rst_ni)
`ifndef FORMAL
  `BRC_ASSERT_KNOWN(a_key_valid_known, key_valid_i, clk_i, rst_ni)
`endif
  `BRC_COVER(c_stale_raise, sweep_stale && !fold_valid_q, clk_i, rst_ni)

endmodule : brc_sched_order
