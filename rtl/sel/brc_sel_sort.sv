// Selection merge sorter

`include "brc_assert.svh"

module brc_sel_sort #(
    parameter int CAPACITY = 48,
    parameter int KEY_W    = 5,
    parameter int DATA_W   = 29,
    parameter int WAYS     = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            in_valid_i,
    input  logic                            in_sop_i,
    input  logic [    WAYS-1:0][ KEY_W-1:0] in_key_i,
    input  logic [    WAYS-1:0][DATA_W-1:0] in_data_i,
    output logic [CAPACITY-1:0]             valid_o,
    output logic [CAPACITY-1:0][ KEY_W-1:0] key_o,
    output logic [CAPACITY-1:0][DATA_W-1:0] data_o
);

  localparam int RANK_W = $clog2(WAYS);

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [DATA_W-1:0] data_t;

  logic  [CAPACITY-1:0]             valid_q;
  logic  [CAPACITY-1:0]             valid_d;
  key_t  [CAPACITY-1:0]             key_q;
  key_t  [CAPACITY-1:0]             key_d;
  data_t [CAPACITY-1:0]             data_q;
  data_t [CAPACITY-1:0]             data_d;

  logic  [    WAYS-1:0][RANK_W-1:0] rank;
  key_t  [    WAYS-1:0]             sorted_key;
  data_t [    WAYS-1:0]             sorted_data;
  logic  [CAPACITY-1:0][  WAYS-1:0] behind;
  logic  [CAPACITY-1:0]             old_valid;

  // Rank the new ways, a later way first on equal keys
  always_comb begin
    for (int b = 0; b < WAYS; b++) begin
      logic [RANK_W:0] count;
      count = '0;
      for (int a = 0; a < WAYS; a++) begin
        if (a != b) begin
          if ((in_key_i[a] < in_key_i[b]) || ((in_key_i[a] == in_key_i[b]) && (a > b))) begin
            count = count + 1'b1;
          end
        end
      end
      rank[b] = RANK_W'(count);
    end
  end

  // Put the new ways in rank order
  always_comb begin
    for (int r = 0; r < WAYS; r++) begin
      sorted_key[r]  = '0;
      sorted_data[r] = '0;
      for (int b = 0; b < WAYS; b++) begin
        if (rank[b] == RANK_W'(r)) begin
          sorted_key[r]  = sorted_key[r] | in_key_i[b];
          sorted_data[r] = sorted_data[r] | in_data_i[b];
        end
      end
    end
  end

  // Mark the new ways that rank ahead of each old entry
  // The marks form a thermometer code, since the new ways are in rank order: an old entry moves
  // down by the number of leading ones, and a new way drops into the gap between two old entries
  // whose counts straddle its rank.
  assign old_valid = in_sop_i ? '0 : valid_q;

  always_comb begin
    for (int i = 0; i < CAPACITY; i++) begin
      for (int r = 0; r < WAYS; r++) begin
        behind[i][r] = !old_valid[i] || (sorted_key[r] <= key_q[i]);
      end
    end
  end

  // Pick the source of each slot
  for (genvar j = 0; j < CAPACITY; j++) begin : g_slot
    logic [  WAYS:0] from_old;
    logic [WAYS-1:0] from_new;

    // Old entry j - d with exactly d new ways ahead of it
    for (genvar d = 0; d <= WAYS; d++) begin : g_old
      if (j < d) begin : g_none
        assign from_old[d] = 1'b0;
      end else if (d == 0) begin : g_stay
        assign from_old[d] = !behind[j][0];
      end else if (d == WAYS) begin : g_all
        assign from_old[d] = behind[j-d][WAYS-1];
      end else begin : g_some
        assign from_old[d] = behind[j-d][d-1] && !behind[j-d][d];
      end
    end

    // New way r with exactly j - r old entries ahead of it
    for (genvar r = 0; r < WAYS; r++) begin : g_new
      if (j < r) begin : g_none
        assign from_new[r] = 1'b0;
      end else if (j == r) begin : g_first
        assign from_new[r] = behind[0][r];
      end else begin : g_gap
        assign from_new[r] = !behind[j-r-1][r] && behind[j-r][r];
      end
    end

    always_comb begin
      valid_d[j] = valid_q[j];
      key_d[j]   = key_q[j];
      data_d[j]  = data_q[j];
      if (in_valid_i) begin
        valid_d[j] = |from_new;
        key_d[j]   = '0;
        data_d[j]  = '0;
        for (int d = 0; d <= WAYS; d++) begin
          if (from_old[d]) begin
            valid_d[j] = valid_d[j] | old_valid[j-d];
            key_d[j]   = key_d[j] | key_q[j-d];
            data_d[j]  = data_d[j] | data_q[j-d];
          end
        end
        for (int r = 0; r < WAYS; r++) begin
          if (from_new[r]) begin
            key_d[j]  = key_d[j] | sorted_key[r];
            data_d[j] = data_d[j] | sorted_data[r];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Keys and data are only read behind a valid flag
  always_ff @(posedge clk_i) begin
    key_q  <= key_d;
    data_q <= data_d;
  end

  assign valid_o = valid_q;
  assign key_o   = key_q;
  assign data_o  = data_q;

  // Array order
  for (genvar i = 0; i + 1 < CAPACITY; i++) begin : g_order
    `BRC_ASSERT(a_valid_prefix, !valid_q[i+1] || valid_q[i], clk_i, rst_ni)
    `BRC_ASSERT(a_key_order, !valid_q[i+1] || (key_q[i] <= key_q[i+1]), clk_i, rst_ni)
  end

  // Unknown values only exist in simulation
`ifndef FORMAL
  `BRC_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_valid_known, valid_q, clk_i, rst_ni)
`endif

endmodule : brc_sel_sort
