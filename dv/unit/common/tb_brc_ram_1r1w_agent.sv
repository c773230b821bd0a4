// Two-port RAM stimulus and checker

module tb_brc_ram_1r1w_agent #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  int unsigned cycles,
    output logic        done,
    output int unsigned errors,
    output int unsigned reads
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WORDS32 = (WIDTH + 31) / 32;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  bit                expect_valid;
  logic [ WIDTH-1:0] expected;

  brc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // Fill a word with random bits
  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS32*32-1:0] bits;
    for (int i = 0; i < WORDS32; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return WIDTH'(bits);
  endfunction

  // Run one phase of random traffic
  task automatic run_phase(int unsigned write_pct, int unsigned read_pct);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (expect_valid && rd_data !== expected) begin
        $display("ERROR %m: read %h, expected %h", rd_data, expected);
        errors++;
      end
      wr_en   = $urandom_range(99) < write_pct;
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_en   = $urandom_range(99) < read_pct;
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      if (wr_en && rd_addr == wr_addr) rd_en = 1'b0;
      @(posedge clk);
      #1;
      expect_valid = 1'b0;
      if (rd_en) begin
        expect_valid = written[rd_addr];
        expected = model[rd_addr];
        reads++;
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    expect_valid = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wait (start);
    $display("%m: %0d x %0d", DEPTH, WIDTH);

    // Write-heavy, mixed and read-heavy phases
    run_phase(90, 30);
    run_phase(50, 50);
    run_phase(10, 90);

    // Idle cycles, then reads again. Read data is only defined in the cycle after a read.
    run_phase(0, 0);
    run_phase(0, 50);
    done = 1'b1;
  end

endmodule : tb_brc_ram_1r1w_agent
