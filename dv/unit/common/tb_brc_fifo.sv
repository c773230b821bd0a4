// FIFO and reset synchronizer testbench

module tb_brc_fifo;

  localparam int WIDTH = 12;
  localparam int DEPTH = 5;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int WATCHDOG_CYCLES = 200000;

  logic                      clk;
  logic                      rst_n_async;
  logic                      rst_n;
  logic                      push;
  logic        [  WIDTH-1:0] data_in;
  logic                      full;
  logic                      pop;
  logic        [  WIDTH-1:0] data_out;
  logic                      empty;
  logic        [COUNT_W-1:0] count;

  int unsigned               seed;
  int unsigned               words;
  int unsigned               errors;
  int unsigned               pushed;
  int unsigned               popped;
  int unsigned               cycle;
  logic        [  WIDTH-1:0] model_queue [$];

  brc_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n_async),
      .rst_no(rst_n)
  );

  brc_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (push),
      .data_i (data_in),
      .full_o (full),
      .pop_i  (pop),
      .data_o (data_out),
      .empty_o(empty),
      .count_o(count)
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

  // Compare outputs with the queue model before each edge
  task automatic check_outputs();
    if (empty != (model_queue.size() == 0)) begin
      $display("ERROR empty=%0d with %0d words held", empty, model_queue.size());
      errors++;
    end
    if (full != (model_queue.size() == DEPTH)) begin
      $display("ERROR full=%0d with %0d words held", full, model_queue.size());
      errors++;
    end
    if (int'(count) != model_queue.size()) begin
      $display("ERROR count=%0d, expected %0d", count, model_queue.size());
      errors++;
    end
    if (model_queue.size() != 0 && data_out != model_queue[0]) begin
      $display("ERROR head %h, expected %h", data_out, model_queue[0]);
      errors++;
    end
  endtask

  // Drive random pushes and pops for a number of cycles
  task automatic run_traffic(int unsigned cycles, int unsigned push_pct, int unsigned pop_pct);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      check_outputs();
      push = !full && ($urandom_range(99) < push_pct);
      pop = !empty && ($urandom_range(99) < pop_pct);
      data_in = WIDTH'($urandom);
      @(posedge clk);
      #1;
      if (pop) begin
        void'(model_queue.pop_front());
        popped++;
      end
      if (push) begin
        model_queue.push_back(data_in);
        pushed++;
      end
    end
    @(negedge clk);
    push = 1'b0;
    pop  = 1'b0;
  endtask

  // Reset checks
  task automatic check_reset_release();
    rst_n_async = 1'b0;
    #1;
    if (rst_n !== 1'b0) begin
      $display("ERROR synchronized reset did not assert at once");
      errors++;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n_async = 1'b1;
    @(posedge clk);
    #1;
    if (rst_n !== 1'b0) begin
      $display("ERROR synchronized reset released after one edge");
      errors++;
    end
    @(posedge clk);
    #1;
    if (rst_n !== 1'b1) begin
      $display("ERROR synchronized reset not released after two edges");
      errors++;
    end
    model_queue.delete();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 2000;
    void'($urandom(seed));
    $display("tb_brc_fifo: seed %0d, %0d cycles a phase", seed, words);
    errors = 0;
    pushed = 0;
    popped = 0;
    cycle = 0;
    push = 1'b0;
    pop = 1'b0;
    data_in = '0;

    // Reset from random state, with a falling edge so that it acts at once
    rst_n_async = 1'b1;
    #2;
    check_reset_release();
    @(negedge clk);
    check_outputs();

    // Balanced, filling and draining traffic
    $display("tb_brc_fifo: balanced traffic");
    run_traffic(words, 50, 50);
    $display("tb_brc_fifo: filling traffic");
    run_traffic(words, 90, 20);
    $display("tb_brc_fifo: draining traffic");
    run_traffic(words, 20, 90);

    // Reset in mid-traffic, then push in the first cycle after it ends
    $display("tb_brc_fifo: reset under traffic");
    run_traffic(DEPTH * 2, 100, 0);
    check_reset_release();
    @(negedge clk);
    check_outputs();
    push = 1'b1;
    data_in = WIDTH'($urandom);
    @(posedge clk);
    #1;
    model_queue.push_back(data_in);
    pushed++;
    run_traffic(words, 50, 50);

    // Drain
    run_traffic(DEPTH * 4, 0, 100);
    @(negedge clk);
    check_outputs();

    $display("tb_brc_fifo: %0d pushed, %0d popped, %0d errors", pushed, popped, errors);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_fifo
