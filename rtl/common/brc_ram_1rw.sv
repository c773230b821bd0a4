// Single-port RAM wrapper

`include "brc_assert.svh"

module brc_ram_1rw #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Largest array kept in flops
  localparam int FLOP_MAX_BITS = 4096;

  // Single-port macros
  localparam int MACRO_128X64 = 0;
  localparam int MACRO_2048X39 = 1;
  localparam int MACRO_256X256 = 2;
  localparam int MACRO_256X32 = 3;
  localparam int MACRO_256X34 = 4;
  localparam int MACRO_64X21 = 5;
  localparam int MACRO_64X25 = 6;
  localparam int MACRO_64X256 = 7;
  localparam int MACRO_64X28 = 8;
  localparam int MACRO_KINDS = 9;

  localparam int MACRO_DEPTHS[MACRO_KINDS] = '{128, 2048, 256, 256, 256, 64, 64, 64, 64};
  localparam int MACRO_WIDTHS[MACRO_KINDS] = '{64, 39, 256, 32, 34, 21, 25, 256, 28};
  // Areas in 0.001 um2 from the macros' Liberty
  localparam int MACRO_AREAS[MACRO_KINDS] = '{
      343985,
      3353857,
      2751883,
      343985,
      365484,
      56435,
      67185,
      1517411,
      75247
  };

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

  // Port check. rst_ni drives no logic and only disables it in reset, because the caller's
  // enable and address can hold random values until its registers are reset.
  `BRC_ASSERT(a_addr_range, en_i |-> int'(addr_i) < DEPTH, clk_i, rst_ni)

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write or read word
    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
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

    logic [PAD_ADDR_W-1:0] addr_pad;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] rd_row_q;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [PAD_WIDTH-1:0] rdata_pad[ROW_SLOTS];

    // Split address into row and macro word
    assign addr_pad  = PAD_ADDR_W'(addr_i);
    assign row_sel   = addr_pad[PAD_ADDR_W-1-:ROW_W];
    assign wdata_pad = PAD_WIDTH'(wdata_i);

    // Remember the row being read
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_row_q <= row_sel;
      end
    end

    assign rdata_o = WIDTH'(rdata_pad[rd_row_q]);

    // Rows past the last macro read as zero to keep the mux a power of two
    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_row_unused
      assign rdata_pad[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;

      assign row_ce = en_i && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [MACRO_ADDR_W-1:0] addr;
        logic [ MACRO_WIDTH-1:0] wdata;
        logic [ MACRO_WIDTH-1:0] rdata;

        assign addr = addr_pad[MACRO_ADDR_W-1:0];
        assign wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign rdata_pad[row][col*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

        case (MACRO)
          MACRO_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_64X256: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
          MACRO_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (row_ce),
                .we_in  (we_i),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
            );
          end
        endcase
      end
    end
  end

endmodule : brc_ram_1rw
