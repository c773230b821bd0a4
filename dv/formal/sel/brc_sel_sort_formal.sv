// Selection sorter proof harness

// Immediate form for the proof tools, concurrent form for the simulators
`ifdef FORMAL
`define SEL_CHECK(name, prop) \
  always @(posedge clk_i) begin \
    if (rst_ni) begin \
      name : assert (prop); \
    end \
  end
`define SEL_ASSUME(name, prop) \
  always_comb begin \
    if (rst_ni) begin \
      name : assume (prop); \
    end \
  end
`define SEL_COVER(name, prop) \
  always @(posedge clk_i) begin \
    if (rst_ni) begin \
      name : cover (prop); \
    end \
  end
`else
`define SEL_CHECK(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define SEL_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define SEL_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif

module brc_sel_sort_formal #(
    parameter int CAPACITY  = 4,
    parameter int KEY_W     = 3,
    parameter int WORD_ROWS = 2,
    parameter int WAYS      = 4
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       in_valid_i,
    input logic                       in_sop_i,
    input logic [WAYS-1:0][KEY_W-1:0] in_key_i
);

  localparam int SYMBOLS = WORD_ROWS * WAYS;
  localparam int ARRIVAL_W = $clog2(SYMBOLS);
  localparam int ROW_CNT_W = $clog2(WORD_ROWS + 1);
  localparam int COUNT_W = $clog2(SYMBOLS + 1);

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [ARRIVAL_W-1:0] arrival_t;

  // -------------------------------------------------------------------------
  // Sorter, with the arrival index of each symbol as its data

  logic     [ CAPACITY-1:0] valid;
  key_t     [ CAPACITY-1:0] key;
  arrival_t [ CAPACITY-1:0] arrival;
  arrival_t [     WAYS-1:0] in_arrival;
  logic     [ROW_CNT_W-1:0] rows_q;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      in_arrival[w] = arrival_t'(((in_sop_i ? 0 : int'(rows_q)) * WAYS) + w);
    end
  end

  brc_sel_sort #(
      .CAPACITY(CAPACITY),
      .KEY_W   (KEY_W),
      .DATA_W  (ARRIVAL_W),
      .WAYS    (WAYS)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid_i(in_valid_i),
      .in_sop_i  (in_sop_i),
      .in_key_i  (in_key_i),
      .in_data_i (in_arrival),
      .valid_o   (valid),
      .key_o     (key),
      .data_o    (arrival)
  );

  // -------------------------------------------------------------------------
  // Reference: every key of the word so far, by arrival

  key_t [SYMBOLS-1:0] ref_key_q;
  logic [COUNT_W-1:0] seen;
  logic [COUNT_W-1:0] kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q <= '0;
    end else if (in_valid_i) begin
      rows_q <= in_sop_i ? ROW_CNT_W'(1) : rows_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      for (int w = 0; w < WAYS; w++) begin
        ref_key_q[in_arrival[w]] <= in_key_i[w];
      end
    end
  end

  assign seen = COUNT_W'(int'(rows_q) * WAYS);
  assign kept = (seen > COUNT_W'(CAPACITY)) ? COUNT_W'(CAPACITY) : seen;

  // Start from reset
`ifdef FORMAL
  logic init_q = 1'b1;

  always @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      m_init_reset : assume (!rst_ni);
    end
  end
`endif

  // -------------------------------------------------------------------------
  // Stream contract: a word starts with sop and has at most WORD_ROWS rows

  `SEL_ASSUME(m_row_in_word,
              !in_valid_i || in_sop_i || ((rows_q != '0) && (int'(rows_q) < WORD_ROWS)))

  // -------------------------------------------------------------------------
  // Properties

  for (genvar i = 0; i < CAPACITY; i++) begin : g_entry
    logic in_word;
    logic key_matches;

    // Exactly the first min(CAPACITY, symbols) entries are valid
    `SEL_CHECK(p_count, valid[i] == (i < int'(kept)))

    // Every entry is a symbol of the word with its own key
    assign in_word = int'(arrival[i]) < int'(seen);
    assign key_matches = key[i] == ref_key_q[arrival[i]];
    `SEL_CHECK(p_source, !valid[i] || (in_word && key_matches))

    // Entries ascend by key, later arrivals first on equal keys
    if (i + 1 < CAPACITY) begin : g_next
      `SEL_CHECK(p_order,
                 !valid[i+1] || (key[i] < key[i+1]) || ((key[i] == key[i+1]) && (arrival[i] >
                 arrival[i+1])))
    end
  end

  // A symbol that is not kept ranks behind the last entry
  for (genvar a = 0; a < SYMBOLS; a++) begin : g_symbol
    logic present;
    logic behind_last;

    always_comb begin
      present = 1'b0;
      for (int i = 0; i < CAPACITY; i++) begin
        if (valid[i] && (int'(arrival[i]) == a)) begin
          present = 1'b1;
        end
      end
    end

    assign behind_last = valid[CAPACITY-1] && ((ref_key_q[a] > key[CAPACITY-1]) ||
        ((ref_key_q[a] == key[CAPACITY-1]) && (arrival_t'(a) < arrival[CAPACITY-1])));
    `SEL_CHECK(p_best_kept, (a >= int'(seen)) || present || behind_last)
  end

  // Reachability
  `SEL_COVER(c_full_word, in_valid_i && !in_sop_i && (int'(rows_q) == WORD_ROWS - 1))
  `SEL_COVER(c_all_tied,
             valid[CAPACITY-1] && (key[0] == key[CAPACITY-1]) && (int'(rows_q) == WORD_ROWS))
  `SEL_COVER(c_new_word_full, in_valid_i && in_sop_i && valid[CAPACITY-1])

endmodule : brc_sel_sort_formal
