// Two-port RAM wrapper

`include "brc_assert.svh"

module brc_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Largest array kept in flops
  localparam int FLOP_MAX_BITS = 4096;

  // Register file macros
  localparam int MACRO_RF_128X64 = 0;
  localparam int MACRO_RF_64X64 = 1;
  localparam int MACRO_RF_32X46 = 2;
  localparam int MACRO_KINDS = 3;

  localparam int MACRO_DEPTHS[MACRO_KINDS] = '{128, 64, 32};
  localparam int MACRO_WIDTHS[MACRO_KINDS] = '{64, 64, 46};
  // Areas in 0.001 um2 from the macros' Liberty
  localparam int MACRO_AREAS[MACRO_KINDS] = '{275188, 229324, 82413};

  // Pick the macro giving the smallest tiled area
  function automatic int pick_macro();
    int best;
    int rows;
    int cols;
    longint best_area;
    longint area;
    best = 0;
    best_area = 0;
    for (int kind = 0; kind < MACRO_KINDS; kind++) begin
      rows = (DEPTH + MACRO_DEPTHS[kind] - 1) / MACRO_DEPTHS[kind];
      cols = (WIDTH + MACRO_WIDTHS[kind] - 1) / MACRO_WIDTHS[kind];
      area = longint'(rows) * longint'(cols) * longint'(MACRO_AREAS[kind]);
      if (kind == 0 || area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  // Read data is valid only in the cycle after the read. The macros leave it undefined after an
  // edge without a read, so a reader that needs it longer must register it.
  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_MAX_BITS;

  // Port checks. rst_ni drives no logic and only disables them in reset, because a caller's
  // enables and addresses can hold random values until its registers are reset.
  `BRC_ASSERT(a_wr_addr_range, wr_en_i |-> int'(wr_addr_i) < DEPTH, clk_i, rst_ni)
  `BRC_ASSERT(a_rd_addr_range, rd_en_i |-> int'(rd_addr_i) < DEPTH, clk_i, rst_ni)

  // A read of the word written in the same cycle returns undefined data from the macros
  `BRC_ASSERT(a_no_rd_wr_collision, !(wr_en_i && rd_en_i && (wr_addr_i == rd_addr_i)), clk_i,
              rst_ni)

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // Write word
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
    end

    // Read word
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end else begin : g_macros
    localparam int MACRO = pick_macro();
    localparam int MACRO_DEPTH = MACRO_DEPTHS[MACRO];
    localparam int MACRO_WIDTH = MACRO_WIDTHS[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int PAD_WIDTH = COLS * MACRO_WIDTH;
    localparam int ROW_SLOTS = 2 ** ROW_W;

    logic [PAD_ADDR_W-1:0] wr_addr_pad;
    logic [PAD_ADDR_W-1:0] rd_addr_pad;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] rd_data_pad[ROW_SLOTS];

    // Split addresses into row and macro word
    assign wr_addr_pad = PAD_ADDR_W'(wr_addr_i);
    assign rd_addr_pad = PAD_ADDR_W'(rd_addr_i);
    assign wr_row = wr_addr_pad[PAD_ADDR_W-1-:ROW_W];
    assign rd_row = rd_addr_pad[PAD_ADDR_W-1-:ROW_W];
    assign wr_data_pad = PAD_WIDTH'(wr_data_i);

    // Remember the row being read
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data_o = WIDTH'(rd_data_pad[rd_row_q]);

    // Rows past the last macro read as zero to keep the mux a power of two
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_row_unused
      assign rd_data_pad[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wen;
      logic row_ren;

      assign row_wen = wr_en_i && (wr_row == ROW_W'(row));
      assign row_ren = rd_en_i && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_ADDR_W-1:0] waddr;
        logic [MACRO_ADDR_W-1:0] raddr;
        logic [ MACRO_WIDTH-1:0] wdata;
        logic [ MACRO_WIDTH-1:0] rdata;

        assign waddr = wr_addr_pad[MACRO_ADDR_W-1:0];
        assign raddr = rd_addr_pad[MACRO_ADDR_W-1:0];
        assign wdata = wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_pad[row][col*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        if (MACRO == MACRO_RF_128X64) begin : g_rf_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (waddr),
              .wdata_in (wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (raddr),
              .rdata_out(rdata)
          );
        end else if (MACRO == MACRO_RF_64X64) begin : g_rf_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (waddr),
              .wdata_in (wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (raddr),
              .rdata_out(rdata)
          );
        end else if (MACRO == MACRO_RF_32X46) begin : g_rf_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (row_wen),
              .waddr_in (waddr),
              .wdata_in (wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}}),
              .rclk     (clk_i),
              .ren_in   (row_ren),
              .raddr_in (raddr),
              .rdata_out(rdata)
          );
        end
      end
    end
  end

endmodule : brc_ram_1r1w
