// Commit pass of the corrector

`include "brc_assert.svh"

module brc_corr_commit
  import brc_pkg::*;
  import brc_gf_pkg::*;
  import brc_hdd_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                start_i,
    input logic [   JOB_W-1:0] slot_i,
    input logic [ROWCNT_W-1:0] rows_i,
    input logic [  FILL_W-1:0] fill_i,
    input logic [   PAR_W-1:0] parity_i,
    input rel_t                rel_keep_i,
    input rel_t                rel_fix_i,

    // Change lookup, values one cycle after the address
    output logic             lookup_valid_o,
    output logic [ROW_W-1:0] lookup_addr_o,
    input  sym_t [LANES-1:0] lookup_i,

    // Store
    output logic                       cm_rd_valid_o,
    output logic           [JOB_W-1:0] cm_rd_slot_o,
    output logic           [ROW_W-1:0] cm_rd_row_o,
    input  brc_store_row_t             cm_rd_data_i,
    output logic                       cm_wr_valid_o,
    output brc_store_wr_t              cm_wr_o,

    output logic busy_o,
    output logic done_o,
    output logic integrity_ok_o
);

  // Constant multipliers
  localparam hdd_pow_t POW_1 = hdd_pow_table(1, 0);
  localparam hdd_pow_t POW_2 = hdd_pow_table(2, 0);
  localparam hdd_pow_t POW_3 = hdd_pow_table(3, 0);
  localparam hdd_pow_t POW_4 = hdd_pow_table(4, 0);

  // Row read sequencer
  logic                         reading_q;
  logic                         reading_d;
  logic           [  ROW_W-1:0] row_q;
  logic           [  ROW_W-1:0] row_d;
  logic           [  ROW_W-1:0] last_row_q;
  logic           [  JOB_W-1:0] slot_q;
  logic           [ FILL_W-1:0] fill_q;
  logic           [  PAR_W-1:0] parity_q;
  rel_t                         rel_keep_q;
  rel_t                         rel_fix_q;
  logic                         read_last;

  // Merge stage
  logic                         merge_valid_q;
  logic                         merge_first_q;
  logic                         merge_last_q;
  logic           [  ROW_W-1:0] merge_row_q;
  brc_store_row_t               merge_row_data;

  // Write stage
  logic                         wr_valid_q;
  logic                         wr_first_q;
  logic                         wr_last_q;
  brc_store_wr_t                wr_q;

  // Syndromes of the written word
  sym_t           [PAR_MAX-1:0] syn_q;
  sym_t           [PAR_MAX-1:0] syn_d;
  logic                         check_q;
  logic                         done_q;
  logic                         integrity_ok_q;
  logic                         syn_zero;

  // Issue one read a cycle from row 0
  assign read_last = row_q == last_row_q;

  always_comb begin
    reading_d = reading_q;
    row_d     = row_q;
    if (start_i) begin
      reading_d = 1'b1;
      row_d     = '0;
    end else if (reading_q) begin
      row_d = row_q + 1'b1;
      if (read_last) begin
        reading_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q  <= 1'b0;
      row_q      <= '0;
      last_row_q <= '0;
      slot_q     <= '0;
      fill_q     <= '0;
      parity_q   <= '0;
      rel_keep_q <= '0;
      rel_fix_q  <= '0;
    end else begin
      reading_q <= reading_d;
      row_q     <= row_d;
      if (start_i) begin
        last_row_q <= ROW_W'(rows_i - 1'b1);
        slot_q     <= slot_i;
        fill_q     <= fill_i;
        parity_q   <= parity_i;
        rel_keep_q <= rel_keep_i;
        rel_fix_q  <= rel_fix_i;
      end
    end
  end

  assign cm_rd_valid_o  = reading_q;
  assign cm_rd_slot_o   = slot_q;
  assign cm_rd_row_o    = row_q;

  // Row r holds positions 4*(rows-1-r) and up, which is the lookup address
  assign lookup_valid_o = reading_q;
  assign lookup_addr_o  = last_row_q - row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
      merge_first_q <= 1'b0;
      merge_last_q  <= 1'b0;
      merge_row_q   <= '0;
    end else begin
      merge_valid_q <= reading_q;
      merge_first_q <= reading_q && (row_q == '0);
      merge_last_q  <= reading_q && read_last;
      merge_row_q   <= row_q;
    end
  end

  // Apply the changes, clear the erasure flags, rank each symbol and keep fill lanes zero
  always_comb begin
    merge_row_data = '0;
    for (int l = 0; l < LANES; l++) begin
      if (!(merge_first_q && FILL_W'(l) < fill_q)) begin
        merge_row_data.sym[l] = cm_rd_data_i.sym[l] ^ lookup_i[l];
        merge_row_data.rel[l] = (lookup_i[l] != '0) ? rel_fix_q : rel_keep_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      wr_first_q <= 1'b0;
      wr_last_q  <= 1'b0;
      wr_q       <= '0;
    end else begin
      wr_valid_q <= merge_valid_q;
      wr_first_q <= merge_first_q;
      wr_last_q  <= merge_last_q;
      if (merge_valid_q) begin
        wr_q.slot <= slot_q;
        wr_q.row  <= merge_row_q;
        wr_q.last <= merge_last_q;
        wr_q.data <= merge_row_data;
      end
    end
  end

  assign cm_wr_valid_o = wr_valid_q;
  assign cm_wr_o       = wr_q;

  // Every written symbol is ranked again, so the reliabilities read back are not needed
  logic unused_rd_rel;
  assign unused_rd_rel = ^cm_rd_data_i.rel;

  // Horner step over the written row, lane 0 highest
  always_comb begin
    syn_d = syn_q;
    for (int j = 1; j <= PAR_MAX; j++) begin
      sym_t base;
      base = wr_first_q ? '0 : syn_q[j-1];
      if (wr_valid_q) begin
        syn_d[j-1] = hdd_mul_const(base, POW_4[j]) ^ hdd_mul_const(wr_q.data.sym[0], POW_3[j]) ^
            hdd_mul_const(wr_q.data.sym[1], POW_2[j]) ^ hdd_mul_const(wr_q.data.sym[2], POW_1[j]) ^
            wr_q.data.sym[3];
      end
    end
  end

  // Only the code's own syndromes count
  always_comb begin
    syn_zero = 1'b1;
    for (int j = 0; j < PAR_MAX; j++) begin
      if (PAR_W'(j) < parity_q && syn_q[j] != '0) begin
        syn_zero = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_q          <= '0;
      check_q        <= 1'b0;
      done_q         <= 1'b0;
      integrity_ok_q <= 1'b0;
    end else begin
      syn_q   <= syn_d;
      check_q <= wr_valid_q && wr_last_q;
      done_q  <= check_q;
      if (check_q) begin
        integrity_ok_q <= syn_zero;
      end
    end
  end

  assign busy_o         = reading_q || merge_valid_q || wr_valid_q || check_q || done_q;
  assign done_o         = done_q;
  assign integrity_ok_o = integrity_ok_q;

  `BRC_ASSERT(a_start_idle, start_i |-> !busy_o, clk_i, rst_ni)
  `BRC_ASSERT(a_rows, start_i |-> rows_i != '0 && rows_i <= ROWCNT_W'(ROWS_MAX), clk_i, rst_ni)
  `BRC_ASSERT(a_wr_slot, cm_wr_valid_o |-> cm_wr_o.slot == slot_q, clk_i, rst_ni)
  `BRC_ASSERT(a_wr_row, cm_wr_valid_o |-> cm_wr_o.row <= last_row_q, clk_i, rst_ni)
  `BRC_ASSERT(a_wr_clean, cm_wr_valid_o |-> cm_wr_o.data.erased == '0, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rd_known, cm_rd_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_wr_known, cm_wr_valid_o, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_rd_data_known, merge_valid_q ? cm_rd_data_i.sym : '0, clk_i, rst_ni)
  `BRC_COVER(c_integrity_fault, check_q && !syn_zero, clk_i, rst_ni)

  // Reliabilities of the written rows
`ifndef BRC_NO_ASSERT
  logic [LANES-1:0] merge_data_lane;
  logic [LANES-1:0] merge_changed;
  logic [LANES-1:0] wr_data_lane;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      merge_data_lane[l] = !(merge_first_q && FILL_W'(l) < fill_q);
      merge_changed[l]   = lookup_i[l] != '0;
      wr_data_lane[l]    = !(wr_first_q && FILL_W'(l) < fill_q);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_rel_check
    `BRC_ASSERT(a_wr_rel,
                cm_wr_valid_o && wr_data_lane[l] |->
                    (cm_wr_o.data.rel[l] == rel_keep_q) || (cm_wr_o.data.rel[l] == rel_fix_q),
                clk_i, rst_ni)
    `BRC_ASSERT(a_wr_fill_rel, cm_wr_valid_o && !wr_data_lane[l] |-> cm_wr_o.data.rel[l] == '0,
                clk_i, rst_ni)
  end

  `BRC_COVER(
      c_rel_mixed_row,
      merge_valid_q && ((merge_data_lane & merge_changed) != '0) && ((merge_data_lane & ~merge_changed) != '0),
      clk_i, rst_ni)
  `BRC_COVER(c_rel_fill_row, merge_valid_q && (merge_data_lane != '1), clk_i, rst_ni)
`endif
  `BRC_COVER(c_erasures_cleared, merge_valid_q && cm_rd_data_i.erased != '0, clk_i, rst_ni)

endmodule : brc_corr_commit
