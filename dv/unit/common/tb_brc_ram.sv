// RAM wrapper testbench

module tb_brc_ram;

  // Flop arrays, then macro tilings with several rows, a partial row count and one row
  localparam int DP_SHAPES = 4;
  localparam int DP_DEPTHS[DP_SHAPES] = '{48, 300, 32, 1024};
  localparam int DP_WIDTHS[DP_SHAPES] = '{20, 70, 200, 64};
  localparam int SP_SHAPES = 4;
  localparam int SP_DEPTHS[SP_SHAPES] = '{64, 200, 64, 512};
  localparam int SP_WIDTHS[SP_SHAPES] = '{16, 40, 128, 32};
  localparam int WATCHDOG_CYCLES = 1000000;

  logic        clk;
  logic        rst_n;
  logic        start;
  int unsigned seed;
  int unsigned cycles;
  int unsigned cycle;
  int unsigned errors;
  int unsigned reads;

  logic        dp_done  [DP_SHAPES];
  int unsigned dp_errors[DP_SHAPES];
  int unsigned dp_reads [DP_SHAPES];
  logic        sp_done  [SP_SHAPES];
  int unsigned sp_errors[SP_SHAPES];
  int unsigned sp_reads [SP_SHAPES];

  for (genvar shape = 0; shape < DP_SHAPES; shape++) begin : g_dp
    tb_brc_ram_1r1w_agent #(
        .DEPTH(DP_DEPTHS[shape]),
        .WIDTH(DP_WIDTHS[shape])
    ) u_agent (
        .clk   (clk),
        .rst_n (rst_n),
        .start (start),
        .cycles(cycles),
        .done  (dp_done[shape]),
        .errors(dp_errors[shape]),
        .reads (dp_reads[shape])
    );
  end

  for (genvar shape = 0; shape < SP_SHAPES; shape++) begin : g_sp
    tb_brc_ram_1rw_agent #(
        .DEPTH(SP_DEPTHS[shape]),
        .WIDTH(SP_WIDTHS[shape])
    ) u_agent (
        .clk   (clk),
        .rst_n (rst_n),
        .start (start),
        .cycles(cycles),
        .done  (sp_done[shape]),
        .errors(sp_errors[shape]),
        .reads (sp_reads[shape])
    );
  end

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

  // Check whether every agent has finished
  function automatic bit all_done();
    for (int i = 0; i < DP_SHAPES; i++) begin
      if (dp_done[i] !== 1'b1) return 1'b0;
    end
    for (int i = 0; i < SP_SHAPES; i++) begin
      if (sp_done[i] !== 1'b1) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", cycles)) cycles = 2000;
    void'($urandom(seed));
    $display("tb_brc_ram: seed %0d, %0d cycles a phase", seed, cycles);
    cycle = 0;
    rst_n = 1'b0;
    start = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    start = 1'b1;

    while (!all_done()) @(posedge clk);

    errors = 0;
    reads  = 0;
    for (int i = 0; i < DP_SHAPES; i++) begin
      errors += dp_errors[i];
      reads += dp_reads[i];
    end
    for (int i = 0; i < SP_SHAPES; i++) begin
      errors += sp_errors[i];
      reads += sp_reads[i];
    end
    $display("tb_brc_ram: %0d reads checked, %0d errors", reads, errors);
    if (errors == 0 && reads > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
      $fatal(1);
    end
    $finish;
  end

endmodule : tb_brc_ram
