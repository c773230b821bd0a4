// Earliest-deadline output order

`include "brc_assert.svh"

module brc_sched_order
  import brc_pkg::*;
#(
    parameter bit GUARD_EN = 1'b1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // New word key
    input logic                 key_valid_i,
    input logic  [   JOB_W-1:0] key_job_i,
    input logic  [STREAM_W-1:0] key_stream_i,
    input time_t                key_i,
    input time_t                key_guard_i,
    input logic                 key_fresh_i,

    // Stream urgency recomputed after a word has left
    input logic                 pub_valid_i,
    input logic  [STREAM_W-1:0] pub_stream_i,
    input time_t                pub_i,
    input time_t                pub_guard_i,
    input logic                 tap_valid_i,
    input time_t                tap_i,
    input time_t                tap_guard_i,

    // Key now counted in the order
    output logic             keyed_valid_o,
    output logic [JOB_W-1:0] keyed_job_o,

    // Guarded urgency of every stream
    output time_t ug_o[STREAMS],

    // Streams served before each stream
    output logic [STREAMS-1:0] before_o[STREAMS],

    // Stream choice
    input  logic [STREAMS-1:0] eligible_i,
    output logic [STREAMS-1:0] winner_o
);

  localparam int PAIRS = STREAMS * (STREAMS - 1) / 2;

  // A key that falls STALE_AGE behind the clock on an idle stream is raised to
  // STALE_RAISE behind it, so that key comparisons cannot wrap.
  localparam time_t STALE_AGE = time_t'(1) << (TIME_W - 3);
  localparam time_t STALE_RAISE = time_t'(1) << (TIME_W - 4);

  typedef logic [STREAM_W-1:0] stream_t;

  time_t               eff_q           [STREAMS];
  time_t               ug_q            [STREAMS];

  // One bit a stream pair, set when the lower stream goes first
  logic    [PAIRS-1:0] prec_q;
  logic    [PAIRS-1:0] prec_d;

  logic                fold_valid_q;
  logic    [JOB_W-1:0] fold_job_q;
  stream_t             fold_stream_q;
  time_t               fold_key_q;
  time_t               fold_guard_q;
  logic                fold_fresh_q;
  time_t               fold_eff_q;
  time_t               fold_ug_q;
  time_t               key_eff;
  time_t               key_ug;

  logic                pub_valid_q;
  stream_t             pub_stream_q;
  time_t               pub_q;
  time_t               pub_guard_q;
  logic                tap_valid_q;
  time_t               tap_q;
  time_t               tap_guard_q;

  logic                cmp_valid_q;
  logic                cmp_word_q;
  logic    [JOB_W-1:0] cmp_job_q;
  stream_t             cmp_stream_q;
  time_t               cmp_key_q;

  stream_t             sweep_q;
  time_t               stale_limit;
  time_t               stale_raise;
  logic                sweep_stale;
  logic                pub_merge;
  logic                pub_take;
  time_t               pub_value;
  time_t               pub_guard_value;
  logic                fold_write;
  time_t               fold_value;
  time_t               fold_guard;
  stream_t             fold_target;

  assign stale_limit = now_i - STALE_AGE;
  assign stale_raise = now_i - STALE_RAISE;
  assign sweep_stale = earlier(eff_q[sweep_q], stale_limit);

  // A recomputed urgency goes in a cycle without a key, or merges with a key of its stream
  assign pub_merge   = pub_valid_q && fold_valid_q && (pub_stream_q == fold_stream_q);
  assign pub_take    = pub_valid_q && (!fold_valid_q || pub_merge);

  assign pub_value = tap_valid_q ? time_min(pub_q, tap_q) : pub_q;
  assign pub_guard_value = tap_valid_q ? time_min(pub_guard_q, tap_guard_q) : pub_guard_q;

  // Smallest of a key and a recomputed urgency with its tap, from three comparisons made side by
  // side so that the stage keeps a single compare level
  function automatic time_t min3(input time_t a, input time_t b, input time_t c,
                                 input logic c_valid);
    logic a_before_b;
    logic a_before_c;
    logic b_before_c;
    a_before_b = !earlier(b, a);
    a_before_c = !c_valid || !earlier(c, a);
    b_before_c = !c_valid || !earlier(c, b);
    if (a_before_b && a_before_c) begin
      return a;
    end
    if (!a_before_b && b_before_c) begin
      return b;
    end
    return c;
  endfunction

  // Fold the key into the stream minimum, replace it by a recomputed one, or raise a stale one.
  // Keys that joined while the recomputed value was read come with it as a tap.
  always_comb begin
    fold_write  = 1'b0;
    fold_value  = fold_key_q;
    fold_guard  = fold_guard_q;
    fold_target = fold_stream_q;
    if (fold_valid_q) begin
      fold_write = 1'b1;
      if (pub_merge) begin
        fold_value = min3(fold_key_q, pub_q, tap_q, tap_valid_q);
        fold_guard = min3(fold_guard_q, pub_guard_q, tap_guard_q, tap_valid_q);
      end else if (!fold_fresh_q) begin
        fold_value = time_min(fold_key_q, fold_eff_q);
        fold_guard = time_min(fold_guard_q, fold_ug_q);
      end
    end else if (pub_valid_q) begin
      fold_write  = 1'b1;
      fold_value  = pub_value;
      fold_guard  = pub_guard_value;
      fold_target = pub_stream_q;
    end else if (sweep_stale) begin
      fold_write  = 1'b1;
      fold_value  = stale_raise;
      fold_guard  = ug_q[sweep_q];
      fold_target = sweep_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid_q <= 1'b0;
      pub_valid_q  <= 1'b0;
      cmp_valid_q  <= 1'b0;
      cmp_word_q   <= 1'b0;
      sweep_q      <= '0;
      for (int s = 0; s < STREAMS; s++) begin
        eff_q[s] <= '0;
      end
    end else begin
      fold_valid_q <= key_valid_i;
      if (pub_valid_i) begin
        pub_valid_q <= 1'b1;
      end else if (pub_take) begin
        pub_valid_q <= 1'b0;
      end
      cmp_valid_q <= fold_write;
      cmp_word_q  <= fold_valid_q;
      if (!fold_valid_q && !pub_valid_q) begin
        sweep_q <= sweep_q + 1'b1;
      end
      if (fold_write) begin
        eff_q[fold_target] <= fold_value;
      end
    end
  end

  // Read the stream minimum as the key arrives, so the fold stage starts from a register. Keys
  // come at least two cycles apart, so only a recomputed urgency or a stale raise can write the
  // stream at that edge, and the value is taken from that write. A raise keeps the guard.
  always_comb begin
    key_eff = eff_q[key_stream_i];
    key_ug  = ug_q[key_stream_i];
    if (pub_valid_q && (pub_stream_q == key_stream_i)) begin
      key_eff = pub_value;
      key_ug  = pub_guard_value;
    end else if (!pub_valid_q && (sweep_q == key_stream_i) && sweep_stale) begin
      key_eff = stale_raise;
    end
  end

  always_ff @(posedge clk_i) begin
    if (key_valid_i) begin
      fold_job_q    <= key_job_i;
      fold_stream_q <= key_stream_i;
      fold_key_q    <= key_i;
      fold_guard_q  <= key_guard_i;
      fold_fresh_q  <= key_fresh_i;
      fold_eff_q    <= key_eff;
      fold_ug_q     <= key_ug;
    end
    if (pub_valid_i) begin
      pub_stream_q <= pub_stream_i;
      pub_q        <= pub_i;
      pub_guard_q  <= pub_guard_i;
      tap_valid_q  <= tap_valid_i;
      tap_q        <= tap_i;
      tap_guard_q  <= tap_guard_i;
    end
    if (fold_write) begin
      cmp_job_q    <= fold_job_q;
      cmp_stream_q <= fold_target;
      cmp_key_q    <= fold_value;
    end
  end

  // Guarded urgency, kept only where soft jobs can expire
  if (GUARD_EN) begin : g_guard
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int s = 0; s < STREAMS; s++) begin
          ug_q[s] <= '0;
        end
      end else if (fold_write) begin
        ug_q[fold_target] <= fold_guard;
      end
    end
  end else begin : g_no_guard
    for (genvar s = 0; s < STREAMS; s++) begin : g_stream
      assign ug_q[s] = '0;
    end
    logic unused_guard;
    assign unused_guard = ^{key_guard_i, pub_guard_i, tap_guard_i, fold_guard};
  end

  assign ug_o = ug_q;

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

  // Export the order as the streams served before each stream. The diagonal of ahead is set, so
  // no stream is counted before itself.
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      before_o[s] = ~ahead[s];
    end
  end

  `BRC_ASSERT(a_one_winner, (winner_o & (winner_o - 1'b1)) == '0, clk_i, rst_ni)
  `BRC_ASSERT(a_winner_found, (eligible_i == '0) || (winner_o != '0), clk_i, rst_ni)
  `BRC_ASSERT(a_key_spacing, !(key_valid_i && fold_valid_q), clk_i, rst_ni)
  `BRC_ASSERT(a_pub_spacing, !(pub_valid_i && pub_valid_q && !pub_take), clk_i, rst_ni)
`ifndef FORMAL
  `BRC_ASSERT_KNOWN(a_key_valid_known, key_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_pub_valid_known, pub_valid_i, clk_i, rst_ni)
`endif
  `BRC_COVER(c_stale_raise, sweep_stale && !fold_valid_q && !pub_valid_q, clk_i, rst_ni)
  `BRC_COVER(c_pub_merge, pub_merge, clk_i, rst_ni)
  `BRC_COVER(c_pub_held, pub_valid_q && !pub_take, clk_i, rst_ni)

endmodule : brc_sched_order
