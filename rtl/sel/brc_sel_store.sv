// Selector record store

`include "brc_assert.svh"

module brc_sel_store
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_sel_pkg::*;
#(
    parameter  int ENTRIES   = 8,
    parameter  int SPARES    = 2,
    parameter  int BANK_ROWS = SEL_BANK_ROWS,
    parameter  int RD_PORTS  = 2,
    localparam int PHYS      = ENTRIES + SPARES,
    localparam int PHYS_W    = $clog2(PHYS)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic                         alloc_ready_o,
    output logic         [   PHYS_W-1:0] alloc_phys_o,
    input  logic                         alloc_i,
    input  logic         [SEL_BANKS-1:0] wr_valid_i,
    input  logic         [   PHYS_W-1:0] wr_phys_i,
    input  logic         [REC_ROW_W-1:0] wr_row_i,
    input  brc_rec_row_t [SEL_BANKS-1:0] wr_data_i,
    input  logic                         commit_i,
    input  rec_idx_t                     commit_entry_i,
    input  logic         [   PHYS_W-1:0] commit_phys_i,
    input  logic                         release_i,
    input  logic         [   PHYS_W-1:0] release_phys_i,
    input  logic         [ RD_PORTS-1:0] rd_valid_i,
    input  brc_rec_rd_t  [ RD_PORTS-1:0] rd_i,
    output brc_rec_row_t [ RD_PORTS-1:0] rd_data_o
);

  localparam int DEPTH = PHYS * BANK_ROWS;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(PHYS + 1);

  typedef logic [PHYS_W-1:0] phys_t;
  typedef logic [ADDR_W-1:0] addr_t;

  phys_t        [ ENTRIES-1:0]                 map_q;
  phys_t        [ ENTRIES-1:0]                 map_d;
  logic         [    PHYS-1:0]                 free_q;
  logic         [    PHYS-1:0]                 free_d;
  phys_t                                       alloc_phys;
  addr_t                                       wr_addr;
  logic         [RD_PORTS-1:0][SEL_BANK_W-1:0] rd_bank;
  logic         [RD_PORTS-1:0][SEL_BANK_W-1:0] rd_bank_q;
  brc_rec_row_t [RD_PORTS-1:0][ SEL_BANKS-1:0] bank_data;

  // Look up the copy that an entry names. Every entry is compared in turn, so that an entry
  // number past the last one reads as copy 0 rather than an undefined value.
  function automatic phys_t copy_of(input phys_t [ENTRIES-1:0] map, input rec_idx_t entry);
    phys_t copy;
    copy = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry == rec_idx_t'(e)) begin
        copy = map[e];
      end
    end
    return copy;
  endfunction

  // First row of the copy that each entry names, kept beside the map so that a read adds only
  // its row to a registered base
  addr_t base_q[ENTRIES];

  function automatic addr_t base_of(input addr_t base[ENTRIES], input rec_idx_t entry);
    addr_t value;
    value = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry == rec_idx_t'(e)) begin
        value = base[e];
      end
    end
    return value;
  endfunction

  // Pick the lowest free spare
  always_comb begin
    alloc_phys = '0;
    for (int p = PHYS - 1; p >= 0; p--) begin
      if (free_q[p]) begin
        alloc_phys = phys_t'(p);
      end
    end
  end

  assign alloc_ready_o = |free_q;
  assign alloc_phys_o  = alloc_phys;

  // Rename on commit and return spares
  // A committed record takes over its entry, and the copy it replaces becomes a spare. No read
  // can still be aimed at that copy, because an entry is only handed out again once its last job
  // is final.
  always_comb begin
    map_d  = map_q;
    free_d = free_q;
    if (alloc_i) begin
      free_d[alloc_phys] = 1'b0;
    end
    if (commit_i) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (commit_entry_i == rec_idx_t'(e)) begin
          map_d[e] = commit_phys_i;
        end
      end
      free_d[copy_of(map_q, commit_entry_i)] = 1'b1;
    end
    if (release_i) begin
      free_d[release_phys_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < ENTRIES; e++) begin
        map_q[e]  <= phys_t'(e);
        base_q[e] <= addr_t'(e * BANK_ROWS);
      end
      for (int p = 0; p < PHYS; p++) begin
        free_q[p] <= (p >= ENTRIES);
      end
    end else begin
      map_q  <= map_d;
      free_q <= free_d;
      for (int e = 0; e < ENTRIES; e++) begin
        base_q[e] <= addr_t'(map_d[e]) * addr_t'(BANK_ROWS);
      end
    end
  end

  // Bank rows, row r of a record sitting in bank r mod 4
  assign wr_addr = addr_t'(wr_phys_i) * addr_t'(BANK_ROWS) + addr_t'(wr_row_i[REC_ROW_W-1:SEL_BANK_W]);

  for (genvar port = 0; port < RD_PORTS; port++) begin : g_port
    assign rd_bank[port] = rd_i[port].row[SEL_BANK_W-1:0];

    // One copy of every bank for each read port, written together
    for (genvar bank = 0; bank < SEL_BANKS; bank++) begin : g_bank
      // Drive the read address only into the bank being read. Each bank then has nets of its
      // own, which keeps the fan-out of an address bit to the macros of one bank.
      addr_t bank_rd_addr;

      assign bank_rd_addr = (rd_bank[port] == SEL_BANK_W'(bank)) ? base_of(
          base_q, rd_i[port].entry
      ) + addr_t'(rd_i[port].row[REC_ROW_W-1:SEL_BANK_W]) : '0;

      brc_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(REC_ROW_BITS)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (wr_valid_i[bank]),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data_i[bank]),
          .rd_en_i  (rd_valid_i[port] && (rd_bank[port] == SEL_BANK_W'(bank))),
          .rd_addr_i(bank_rd_addr),
          .rd_data_o(bank_data[port][bank])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_bank_q[port] <= '0;
      end else if (rd_valid_i[port]) begin
        rd_bank_q[port] <= rd_bank[port];
      end
    end

    assign rd_data_o[port] = bank_data[port][rd_bank_q[port]];

    `BRC_ASSERT(a_rd_row_range, !rd_valid_i[port] || (int'(rd_i[port].row) < REC_ROWS), clk_i,
                rst_ni)
    `BRC_ASSERT(a_rd_entry_range, !rd_valid_i[port] || (int'(rd_i[port].entry) < ENTRIES), clk_i,
                rst_ni)
    `BRC_ASSERT(a_rd_not_written, !(rd_valid_i[port] && (|wr_valid_i) && (copy_of(
                map_q, rd_i[port].entry) == wr_phys_i)), clk_i, rst_ni)
`ifndef FORMAL
    `BRC_ASSERT_KNOWN(a_rd_valid_known, rd_valid_i[port], clk_i, rst_ni)
`endif
  end

  // Spare accounting
`ifndef BRC_NO_ASSERT
  logic [COUNT_W-1:0] out_q;
  logic [COUNT_W-1:0] free_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + COUNT_W'(alloc_i) - COUNT_W'(commit_i) - COUNT_W'(release_i);
    end
  end

  always_comb begin
    free_count = '0;
    for (int p = 0; p < PHYS; p++) begin
      free_count = free_count + COUNT_W'(free_q[p]);
    end
  end

  `BRC_ASSERT(a_spares_conserved, int'(free_count) + int'(out_q) == SPARES, clk_i, rst_ni)

  for (genvar e = 0; e < ENTRIES; e++) begin : g_map
    `BRC_ASSERT(a_map_not_free, !free_q[map_q[e]], clk_i, rst_ni)
    `BRC_ASSERT(a_base_of_map, base_q[e] == addr_t'(map_q[e]) * addr_t'(BANK_ROWS), clk_i, rst_ni)
    `BRC_ASSERT(a_wr_not_mapped, !((|wr_valid_i) && (map_q[e] == wr_phys_i)), clk_i, rst_ni)
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      `BRC_ASSERT(a_map_unique, map_q[e] != map_q[f], clk_i, rst_ni)
    end
  end
`endif

  `BRC_ASSERT(a_alloc_ready, !alloc_i || alloc_ready_o, clk_i, rst_ni)
  `BRC_ASSERT(a_commit_owned, !commit_i || !free_q[commit_phys_i], clk_i, rst_ni)
  `BRC_ASSERT(a_release_owned, !release_i || !free_q[release_phys_i], clk_i, rst_ni)
  `BRC_ASSERT(a_commit_release, !(commit_i && release_i), clk_i, rst_ni)
  `BRC_ASSERT(a_wr_row_range, !(|wr_valid_i) || (int'(wr_row_i) < REC_ROWS), clk_i, rst_ni)
  `BRC_ASSERT(a_wr_spare, !(|wr_valid_i) || !free_q[wr_phys_i], clk_i, rst_ni)
`ifndef FORMAL
  `BRC_ASSERT_KNOWN(a_wr_valid_known, wr_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_commit_known, commit_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_release_known, release_i, clk_i, rst_ni)
`endif

endmodule : brc_sel_store
