// Single-port RAM stimulus and checker

module tb_brc_ram_1rw_agent #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] model        [DEPTH];
  bit                written      [DEPTH];
  bit                expect_valid;
  logic [ WIDTH-1:0] expected;

  brc_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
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
  task automatic run_phase(int unsigned access_pct, int unsigned write_pct);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (expect_valid && rdata !== expected) begin
        $display("ERROR %m: read %h, expected %h", rdata, expected);
        errors++;
      end
      en    = $urandom_range(99) < access_pct;
      we    = $urandom_range(99) < write_pct;
      addr  = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      @(posedge clk);
      #1;

      // Read data is only defined in the cycle after a read
      expect_valid = 1'b0;
      if (en && !we) begin
        expect_valid = written[addr];
        expected = model[addr];
        reads++;
      end
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    expect_valid = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wait (start);
    $display("%m: %0d x %0d", DEPTH, WIDTH);

    // Write-heavy, mixed and read-heavy phases
    run_phase(80, 90);
    run_phase(70, 50);
    run_phase(90, 10);
    done = 1'b1;
  end

endmodule : tb_brc_ram_1rw_agent
