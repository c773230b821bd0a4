// Selection sorter property testbench

module tb_brc_sel_sort_formal;

  localparam int HARNESSES = 3;
  localparam int WAYS = 4;
  localparam int KEY_W_MAX = 5;
  localparam int CAPACITY[HARNESSES] = '{4, 6, 48};
  localparam int KEY_W[HARNESSES] = '{3, 3, 5};
  localparam int WORD_ROWS[HARNESSES] = '{2, 3, 128};

  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  logic [HARNESSES-1:0]                          in_valid;
  logic [HARNESSES-1:0]                          in_sop;
  logic [HARNESSES-1:0][WAYS-1:0][KEY_W_MAX-1:0] in_key;

  int                                            rows         [HARNESSES];
  int                                            words        [HARNESSES];
  int                                            seed;
  int                                            cycles;
  int                                            resets = 0;

  always #5 clk = !clk;

  for (genvar h = 0; h < HARNESSES; h++) begin : g_harness
    logic [WAYS-1:0][KEY_W[h]-1:0] key;

    always_comb begin
      for (int w = 0; w < WAYS; w++) begin
        key[w] = in_key[h][w][KEY_W[h]-1:0];
      end
    end

    brc_sel_sort_formal #(
        .CAPACITY (CAPACITY[h]),
        .KEY_W    (KEY_W[h]),
        .WORD_ROWS(WORD_ROWS[h]),
        .WAYS     (WAYS)
    ) u_harness (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .in_valid_i(in_valid[h]),
        .in_sop_i  (in_sop[h]),
        .in_key_i  (key)
    );
  end

  // Random row of one harness within the stream contract
  task automatic drive(input int h);
    int level;
    in_valid[h] = $urandom_range(99, 0) < 70;
    in_sop[h]   = 1'b0;
    if (in_valid[h]) begin
      in_sop[h] = (rows[h] == 0) || (rows[h] == WORD_ROWS[h]) || ($urandom_range(99, 0) < 3);
      rows[h]   = in_sop[h] ? 1 : rows[h] + 1;
      if (in_sop[h]) words[h]++;
    end

    // Draw keys from a few levels now and then, for ties
    level = $urandom_range(3, 0);
    for (int w = 0; w < WAYS; w++) begin
      if ($urandom_range(1, 0) == 0) in_key[h][w] = KEY_W_MAX'(level);
      else in_key[h][w] = KEY_W_MAX'($urandom_range((1 << KEY_W[h]) - 1, 0));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    $display("tb_brc_sel_sort_formal: seed %0d, %0d cycles", seed, cycles);
    in_valid = '0;
    in_sop   = '0;
    in_key   = '0;
    for (int h = 0; h < HARNESSES; h++) begin
      rows[h]  = 0;
      words[h] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 1; c <= cycles; c++) begin
      @(negedge clk);

      // Reset in mid-word now and then
      if ($urandom_range(999, 0) == 0) begin
        rst_n = 1'b0;
        in_valid = '0;
        resets++;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        for (int h = 0; h < HARNESSES; h++) rows[h] = 0;
      end

      for (int h = 0; h < HARNESSES; h++) drive(h);
      if (c % 5000 == 0) begin
        $display("[%0d] words %0d, %0d, %0d, %0d resets", c, words[0], words[1], words[2], resets);
      end
    end
    @(negedge clk);
    $display("PASS: %0d cycles, words %0d, %0d, %0d, %0d resets", cycles, words[0], words[1],
             words[2], resets);
    $finish;
  end

endmodule : tb_brc_sel_sort_formal
