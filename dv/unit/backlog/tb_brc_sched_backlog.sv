// Backlog sum testbench

module tb_brc_sched_backlog;
  import brc_pkg::*;
  import brc_soft_pkg::*;

  localparam int QUERIES = 13;
  localparam int WORDS_MAX = SLOTS_MAX;
  localparam int BEATS_MAX = ROWS_MAX;
  localparam int REM_TOTAL_MAX = WORDS_MAX * BEATS_MAX;
  localparam int WATCHDOG_CYCLES = 200000;

  typedef int unsigned sums_t[QUERIES];

  logic                       clk;
  logic                       rst_n;
  logic        [ STREAMS-1:0] order_rows    [STREAMS];
  backlog_t                   rem           [STREAMS];
  logic        [STREAM_W-1:0] query_stream  [QUERIES];
  backlog_t                   backlog       [QUERIES];
  backlog_t                   limit;
  backlog_t                   total;
  logic                       fits;

  int unsigned                seed;
  int unsigned                cycles;
  bit                         directed;
  int unsigned                reset_at;
  int unsigned                errors;
  int unsigned                checks;
  int unsigned                cycle;
  int unsigned                max_seen;

  // Order keys of the streams; a lower key, or an equal key and a lower stream, goes first
  int unsigned                order_key     [STREAMS];

  // Expected sums, oldest first, one entry a driven cycle
  sums_t                      expected_queue[      $];

  // Total beats, limit and reset of every driven cycle, for the total and its test
  typedef struct {
    int unsigned total;
    int unsigned limit;
    bit          reset;
  } total_entry_t;

  total_entry_t total_history[$];
  int unsigned  total_checks;
  int unsigned  fits_seen    [2];

  brc_sched_backlog #(
      .QUERIES(QUERIES)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .before_i      (order_rows),
      .rem_i         (rem),
      .query_stream_i(query_stream),
      .backlog_o     (backlog),
      .limit_i       (limit),
      .total_o       (total),
      .fits_o        (fits)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  // -------------------------------------------------------------------------
  // Model

  // Sum the remaining beats of every stream that the row of the queried stream puts first
  function automatic sums_t model_sums();
    sums_t sums;
    for (int q = 0; q < QUERIES; q++) begin
      int s;
      s = int'(query_stream[q]);
      sums[q] = 0;
      for (int t = 0; t < STREAMS; t++) begin
        if (order_rows[s][t]) begin
          sums[q] += int'(rem[t]);
        end
      end
    end
    return sums;
  endfunction

  function automatic int unsigned model_total();
    int unsigned sum;
    sum = 0;
    for (int t = 0; t < STREAMS; t++) begin
      sum += int'(rem[t]);
    end
    return sum;
  endfunction

  // Check the total of the inputs of the cycle before, and its test against the limit of this
  // cycle. A reset in any of those cycles leaves the outputs at their reset values.
  task automatic check_total();
    int          last;
    int unsigned expected_total;
    bit          expected_fits;
    last = total_history.size() - 1;
    if (last < 2) begin
      return;
    end
    if (total_history[last].reset || total_history[last-1].reset || total_history[last-2].reset) begin
      return;
    end
    expected_total = total_history[last-1].total;
    expected_fits  = (total_history[last-2].total <= total_history[last].limit);
    total_checks++;
    fits_seen[expected_fits]++;
    if ((total !== backlog_t'(expected_total)) || (fits !== expected_fits)) begin
      if (errors < 20) begin
        $display("ERROR cycle %0d: total %0d fits %0d, expected %0d and %0d", cycle, total, fits,
                 expected_total, expected_fits);
      end
      errors++;
    end
    if (total_history.size() > 4) begin
      total_history.delete(0);
    end
  endtask

  // Draw a limit near the total, or at it, so that both outcomes and the tie are seen
  task automatic random_limit();
    int unsigned sum;
    sum = model_total();
    case ($urandom_range(
        3
    ))
      0: limit = backlog_t'(sum);
      1: limit = backlog_t'((sum > 0) ? sum - 1 : 0);
      2: limit = backlog_t'($urandom_range(REM_TOTAL_MAX));
      default: limit = backlog_t'(sum + $urandom_range(200));
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Stimulus

  // Build the order matrix from the keys, with ties going to the lower stream
  task automatic apply_keys();
    for (int s = 0; s < STREAMS; s++) begin
      for (int t = 0; t < STREAMS; t++) begin
        order_rows[s][t] = (t != s) &&
            ((order_key[t] < order_key[s]) || ((order_key[t] == order_key[s]) && (t < s)));
      end
    end
  endtask

  // Draw keys from a range; a small range makes many ties
  task automatic random_order(int unsigned key_range);
    for (int t = 0; t < STREAMS; t++) begin
      order_key[t] = $urandom_range(key_range - 1);
    end
    apply_keys();
  endtask

  // Order the streams by number, or in reverse
  task automatic fixed_order(bit reverse);
    for (int t = 0; t < STREAMS; t++) begin
      order_key[t] = reverse ? STREAMS - 1 - t : 0;
    end
    apply_keys();
  endtask

  task automatic clear_rem();
    for (int t = 0; t < STREAMS; t++) begin
      rem[t] = '0;
    end
  endtask

  // Place up to WORDS_MAX words of 1 to BEATS_MAX beats on a random subset of the streams
  task automatic random_rem(int unsigned busy_pct);
    int unsigned words;
    int unsigned busy  [$];
    clear_rem();
    for (int t = 0; t < STREAMS; t++) begin
      if ($urandom_range(99) < busy_pct) begin
        busy.push_back(t);
      end
    end
    if (busy.size() == 0) begin
      return;
    end
    words = $urandom_range(WORDS_MAX);
    for (int w = 0; w < words; w++) begin
      int unsigned t;
      t = busy[$urandom_range(busy.size()-1)];
      rem[t] = rem[t] + backlog_t'($urandom_range(BEATS_MAX, 1));
    end
  endtask

  // Fill the store with full-length words, spread over streams first to last
  task automatic full_rem(int unsigned first, int unsigned last);
    clear_rem();
    for (int w = 0; w < WORDS_MAX; w++) begin
      int unsigned t;
      t = first + w % (last - first + 1);
      rem[t] = rem[t] + backlog_t'(BEATS_MAX);
    end
  endtask

  // Give thirteen streams from the first one the weights 1 to 4,096, so that a sum names
  // every stream that it counted
  task automatic weight_rem(int unsigned first);
    clear_rem();
    for (int i = 0; i < 13; i++) begin
      rem[(first+i)%STREAMS] = backlog_t'(1 << i);
    end
  endtask

  task automatic random_queries();
    for (int q = 0; q < QUERIES; q++) begin
      query_stream[q] = STREAM_W'($urandom_range(STREAMS - 1));
    end
  endtask

  // Query the streams from the first one on
  task automatic sweep_queries(int unsigned first);
    for (int q = 0; q < QUERIES; q++) begin
      query_stream[q] = STREAM_W'((first + q) % STREAMS);
    end
  endtask

  // -------------------------------------------------------------------------
  // Checking

  // Record the inputs set for the coming edge, and at the next falling edge compare the sums
  // of the inputs set BACKLOG_LAG cycles before
  task automatic end_cycle();
    sums_t expected;
    expected_queue.push_back(model_sums());
    total_history.push_back('{total: model_total(), limit: int'(limit), reset: !rst_n});
    @(negedge clk);
    check_total();
    if (expected_queue.size() >= BACKLOG_LAG) begin
      expected = expected_queue[0];
      expected_queue.delete(0);
      for (int q = 0; q < QUERIES; q++) begin
        checks++;
        if (backlog[q] !== backlog_t'(expected[q])) begin
          if (errors < 20) begin
            $display("ERROR cycle %0d query %0d: backlog %0d, expected %0d", cycle, q, backlog[q],
                     expected[q]);
          end
          errors++;
        end
        if (expected[q] > max_seen) begin
          max_seen = expected[q];
        end
      end
    end
  endtask

  // Hold the inputs for a number of cycles
  task automatic hold(int unsigned count);
    repeat (count) begin
      end_cycle();
    end
  endtask

  // Change the order, the beats and the queries every cycle
  task automatic run_random(int unsigned count);
    for (int i = 0; i < count; i++) begin
      if (cycle >= reset_at && cycle < reset_at + 4) begin
        rst_n = 1'b0;
      end else begin
        rst_n = 1'b1;
      end
      case ($urandom_range(
          9
      ))
        0: fixed_order($urandom_range(1));
        1, 2: random_order(4);
        default: random_order(1 << 16);
      endcase
      case ($urandom_range(
          9
      ))
        0: clear_rem();
        1: full_rem(0, $urandom_range(STREAMS - 1));
        2: weight_rem($urandom_range(STREAMS - 1));
        default: random_rem($urandom_range(100));
      endcase
      if ($urandom_range(1) == 0) begin
        random_limit();
      end
      if ($urandom_range(3) == 0) begin
        sweep_queries($urandom_range(STREAMS - 1));
      end else begin
        random_queries();
      end
      end_cycle();
    end
  endtask

  // -------------------------------------------------------------------------
  // Directed cases

  task automatic run_directed();
    $display("tb_brc_sched_backlog: every stream empty");
    fixed_order(1'b0);
    clear_rem();
    sweep_queries(0);
    hold(3);
    sweep_queries(19);
    hold(3);

    $display("tb_brc_sched_backlog: full store ahead of the last stream");
    fixed_order(1'b0);
    full_rem(0, STREAMS - 2);
    for (int q = 0; q < QUERIES; q++) begin
      query_stream[q] = STREAM_W'(STREAMS - 1);
    end
    hold(3);
    sweep_queries(STREAMS - QUERIES);
    hold(3);

    $display("tb_brc_sched_backlog: full store in one stream");
    fixed_order(1'b1);
    full_rem(7, 7);
    sweep_queries(0);
    hold(3);
    fixed_order(1'b0);
    hold(3);

    $display("tb_brc_sched_backlog: one beat a stream counts the streams ahead");
    for (int i = 0; i < 8; i++) begin
      random_order(i < 4 ? 3 : 1 << 16);
      for (int t = 0; t < STREAMS; t++) begin
        rem[t] = backlog_t'(1);
      end
      sweep_queries(i * QUERIES);
      end_cycle();
    end

    $display("tb_brc_sched_backlog: weighted streams name the mask of each query");
    for (int first = 0; first < STREAMS; first++) begin
      random_order(first % 2 == 0 ? 5 : 1 << 16);
      weight_rem(first);
      sweep_queries(first);
      end_cycle();
    end

    $display("tb_brc_sched_backlog: a stream moves to the front one step at a time");
    fixed_order(1'b0);
    random_rem(70);
    for (int q = 0; q < QUERIES; q++) begin
      query_stream[q] = STREAM_W'(20);
    end
    for (int t = 0; t < STREAMS; t++) begin
      order_key[t] = 2 * t + 1;
    end
    for (int place = STREAMS - 1; place >= 0; place--) begin
      order_key[20] = 2 * place;
      apply_keys();
      end_cycle();
    end
    hold(BACKLOG_LAG);

    $display("tb_brc_sched_backlog: the total against a limit at it, one below and one above");
    full_rem(0, STREAMS - 1);
    for (int i = 0; i < 3; i++) begin
      limit = backlog_t'(REM_TOTAL_MAX - 1 + i);
      hold(4);
    end
    limit = '1;
    hold(4);
  endtask

  // -------------------------------------------------------------------------
  // Main

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 2000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = '1;
    directed = $test$plusargs("directed");
    void'($urandom(seed));
    $display("tb_brc_sched_backlog: seed %0d, %0d random cycles, %0d queries", seed, cycles,
             QUERIES);
    errors = 0;
    checks = 0;
    cycle = 0;
    max_seen = 0;

    total_checks = 0;
    fits_seen = '{0, 0};

    // Reset with quiet inputs
    rst_n = 1'b0;
    limit = '1;
    fixed_order(1'b0);
    clear_rem();
    sweep_queries(0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    if (directed) begin
      run_directed();
    end

    $display("tb_brc_sched_backlog: random inputs every cycle");
    run_random(cycles);
    fixed_order(1'b0);
    clear_rem();
    hold(BACKLOG_LAG + 1);

    $display("tb_brc_sched_backlog: %0d sums checked, largest %0d, %0d errors", checks, max_seen,
             errors);
    $display("tb_brc_sched_backlog: %0d totals checked, %0d over the limit, %0d within it",
             total_checks, fits_seen[0], fits_seen[1]);
    if ((fits_seen[0] == 0) || (fits_seen[1] == 0)) begin
      $display("ERROR the total was not seen on both sides of the limit");
      errors++;
    end
    if (directed && max_seen != REM_TOTAL_MAX) begin
      $display("ERROR the largest sum was %0d, not %0d", max_seen, REM_TOTAL_MAX);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_sched_backlog
