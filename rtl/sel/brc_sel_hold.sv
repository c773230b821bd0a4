// Selector record writer

`include "brc_assert.svh"

module brc_sel_hold
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_sel_pkg::*;
#(
    parameter int PHYS_W     = 4,
    parameter int CAPACITY   = PAR_MAX,
    parameter int STAGE_ROWS = SEL_STAGE_ROWS
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     load_i,
    input  logic         [SEL_CAND_W-1:0]            load_idx_i,
    input  brc_unrel_t   [  CAPACITY-1:0]            load_unrel_i,
    input  sym_t         [  CAPACITY-1:0]            load_syn_i,
    input  logic         [     PAR_W-1:0]            load_limit_i,
    output logic                                     load_ready_o,
    input  logic                                     alloc_ready_i,
    input  logic         [    PHYS_W-1:0]            alloc_phys_i,
    output logic                                     start_o,
    output logic         [SEL_CAND_W-1:0]            start_idx_o,
    input  logic         [ SEL_CANDS-1:0]            decided_i,
    input  logic         [ SEL_CANDS-1:0]            drop_i,
    input  logic         [ SEL_CANDS-1:0][PAR_W-1:0] parity_i,
    output logic                                     busy_o,
    output logic         [SEL_CAND_W-1:0]            busy_idx_o,
    output logic                                     done_o,
    output logic         [SEL_CAND_W-1:0]            done_idx_o,
    output logic                                     skip_o,
    output logic         [SEL_CAND_W-1:0]            skip_idx_o,
    output logic         [ SEL_BANKS-1:0]            wr_valid_o,
    output logic         [    PHYS_W-1:0]            wr_phys_o,
    output logic         [ REC_ROW_W-1:0]            wr_row_o,
    output brc_rec_row_t [ SEL_BANKS-1:0]            wr_data_o
);

  localparam int COUNT_W = REC_ROW_W + 1;
  localparam int STAGE_COUNT_W = $clog2(SEL_STAGES + 1);

  typedef logic [SEL_CAND_W-1:0] cand_idx_t;
  typedef logic [SEL_STAGE_W-1:0] stage_ptr_t;

  // Record in writing
  brc_unrel_t [     CAPACITY-1:0]                 unrel_q;
  brc_unrel_t [     CAPACITY-1:0]                 unrel_d;
  sym_t       [     CAPACITY-1:0]                 syn_q;
  sym_t       [     CAPACITY-1:0]                 syn_d;
  logic                                           busy_q;
  logic                                           busy_d;
  cand_idx_t                                      idx_q;
  cand_idx_t                                      idx_d;
  logic       [       PHYS_W-1:0]                 phys_q;
  logic       [       PHYS_W-1:0]                 phys_d;
  logic       [        PAR_W-1:0]                 limit_q;
  logic       [        PAR_W-1:0]                 limit_d;
  logic       [    REC_ROW_W-1:0]                 row_q;
  logic       [    REC_ROW_W-1:0]                 row_d;

  // Records waiting for the writer, oldest at the head
  brc_unrel_t [   SEL_STAGES-1:0][STAGE_ROWS-1:0] stage_unrel_q;
  sym_t       [   SEL_STAGES-1:0][STAGE_ROWS-1:0] stage_syn_q;
  cand_idx_t  [   SEL_STAGES-1:0]                 stage_idx_q;
  logic       [   SEL_STAGES-1:0][     PAR_W-1:0] stage_limit_q;
  stage_ptr_t                                     head_q;
  stage_ptr_t                                     head_d;
  stage_ptr_t                                     tail_q;
  stage_ptr_t                                     tail_d;
  logic       [STAGE_COUNT_W-1:0]                 count_q;
  logic       [STAGE_COUNT_W-1:0]                 count_d;
  brc_unrel_t [   STAGE_ROWS-1:0]                 head_unrel;
  sym_t       [   STAGE_ROWS-1:0]                 head_syn;
  cand_idx_t                                      head_idx;
  logic       [        PAR_W-1:0]                 head_limit;

  logic       [      COUNT_W-1:0]                 limit;
  logic       [      COUNT_W-1:0]                 next_row;
  logic       [    SEL_BANKS-1:0]                 write;
  logic                                           finish;
  logic                                           writer_free;
  logic                                           staged;
  logic                                           head_drop;
  logic                                           from_stage;
  logic                                           direct;
  logic                                           push;
  logic                                           pop;
  logic                                           fits;

  function automatic stage_ptr_t next_ptr(input stage_ptr_t ptr);
    return (ptr == stage_ptr_t'(SEL_STAGES - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Rows to write: the job's n - k once decided, else the bound that the word length gives
  assign limit       = COUNT_W'(decided_i[idx_q] ? parity_i[idx_q] : limit_q);
  assign next_row    = COUNT_W'(row_q) + COUNT_W'(SEL_BANKS);
  assign finish      = busy_q && (drop_i[idx_q] || (next_row >= limit));
  assign writer_free = !busy_q || finish;

  always_comb begin
    for (int b = 0; b < SEL_BANKS; b++) begin
      write[b] = busy_q && !drop_i[idx_q] && (COUNT_W'(row_q) + COUNT_W'(b) < limit);
    end
  end

  // Read the head slot by a select on each slot, as three slots leave one pointer value unused
  always_comb begin
    head_unrel = stage_unrel_q[0];
    head_syn   = stage_syn_q[0];
    head_idx   = stage_idx_q[0];
    head_limit = stage_limit_q[0];
    for (int slot = 1; slot < SEL_STAGES; slot++) begin
      if (head_q == stage_ptr_t'(slot)) begin
        head_unrel = stage_unrel_q[slot];
        head_syn   = stage_syn_q[slot];
        head_idx   = stage_idx_q[slot];
        head_limit = stage_limit_q[slot];
      end
    end
  end

  // Start the oldest record, skipping one whose job is already dropped
  assign staged = count_q != '0;
  assign head_drop = staged && drop_i[head_idx];
  assign from_stage = staged && !head_drop && writer_free && alloc_ready_i;
  assign pop = from_stage || head_drop;

  // Take a finished array straight to the writer, else queue it if it fits
  assign direct = load_i && !staged && writer_free && alloc_ready_i;
  assign push = load_i && !direct;
  assign fits = int'(load_limit_i) <= STAGE_ROWS;
  assign load_ready_o = (!staged && writer_free && alloc_ready_i)
      || (fits && ((count_q != STAGE_COUNT_W'(SEL_STAGES)) || pop));

  // Queue pointers
  always_comb begin
    head_d  = pop ? next_ptr(head_q) : head_q;
    tail_d  = push ? next_ptr(tail_q) : tail_q;
    count_d = count_q + STAGE_COUNT_W'(push) - STAGE_COUNT_W'(pop);
  end

  // Shift four rows out a cycle, or start the next record
  always_comb begin
    unrel_d = unrel_q;
    syn_d   = syn_q;
    busy_d  = busy_q && !finish;
    idx_d   = idx_q;
    phys_d  = phys_q;
    limit_d = limit_q;
    row_d   = row_q;
    if (busy_q) begin
      for (int i = 0; i + SEL_BANKS < CAPACITY; i++) begin
        unrel_d[i] = unrel_q[i+SEL_BANKS];
        syn_d[i]   = syn_q[i+SEL_BANKS];
      end
      row_d = REC_ROW_W'(next_row);
    end
    if (direct) begin
      unrel_d = load_unrel_i;
      syn_d   = load_syn_i;
      idx_d   = load_idx_i;
      limit_d = load_limit_i;
    end
    if (from_stage) begin
      unrel_d = '0;
      syn_d   = '0;
      for (int i = 0; i < STAGE_ROWS; i++) begin
        unrel_d[i] = head_unrel[i];
        syn_d[i]   = head_syn[i];
      end
      idx_d   = head_idx;
      limit_d = head_limit;
    end
    if (start_o) begin
      busy_d = 1'b1;
      phys_d = alloc_phys_i;
      row_d  = '0;
    end
  end

  assign start_o     = direct || from_stage;
  assign start_idx_o = direct ? load_idx_i : head_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      idx_q   <= '0;
      phys_q  <= '0;
      limit_q <= '0;
      row_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      busy_q  <= busy_d;
      idx_q   <= idx_d;
      phys_q  <= phys_d;
      limit_q <= limit_d;
      row_q   <= row_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    unrel_q <= unrel_d;
    syn_q   <= syn_d;
  end

  // Queue a record that waits, keeping only the rows it can need
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < SEL_STAGES; slot++) begin
      if (push && (tail_q == stage_ptr_t'(slot))) begin
        for (int i = 0; i < STAGE_ROWS; i++) begin
          stage_unrel_q[slot][i] <= load_unrel_i[i];
          stage_syn_q[slot][i]   <= load_syn_i[i];
        end
        stage_idx_q[slot]   <= load_idx_i;
        stage_limit_q[slot] <= load_limit_i;
      end
    end
  end

  assign busy_o     = busy_q;
  assign busy_idx_o = idx_q;
  assign done_o     = finish;
  assign done_idx_o = idx_q;
  assign skip_o     = head_drop;
  assign skip_idx_o = head_idx;
  assign wr_valid_o = write;
  assign wr_phys_o  = phys_q;
  assign wr_row_o   = row_q;

  always_comb begin
    for (int b = 0; b < SEL_BANKS; b++) begin
      wr_data_o[b].unrel    = unrel_q[b];
      wr_data_o[b].syndrome = syn_q[b];
    end
  end

  `BRC_ASSERT(a_load_ready, !load_i || load_ready_o, clk_i, rst_ni)
  `BRC_ASSERT(a_push_fits, !push || fits, clk_i, rst_ni)
  `BRC_ASSERT(a_count_range, int'(count_q) <= SEL_STAGES, clk_i, rst_ni)
  `BRC_ASSERT(a_head_range, int'(head_q) < SEL_STAGES, clk_i, rst_ni)
  `BRC_ASSERT(a_tail_range, int'(tail_q) < SEL_STAGES, clk_i, rst_ni)
  `BRC_ASSERT(a_load_limit, !load_i || ((load_limit_i != '0) && (int'(load_limit_i) <= CAPACITY)),
              clk_i, rst_ni)
  `BRC_ASSERT(a_parity_range, !(busy_q && decided_i[idx_q]) || (int'(parity_i[idx_q]) <= CAPACITY),
              clk_i, rst_ni)
  `BRC_ASSERT(a_parity_in_limit,
              !(busy_q && decided_i[idx_q] && !drop_i[idx_q]) || (parity_i[idx_q] <= limit_q),
              clk_i, rst_ni)
  `BRC_ASSERT(a_row_aligned, row_q[SEL_BANK_W-1:0] == '0, clk_i, rst_ni)
`ifndef FORMAL
  `BRC_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_write_known, write, clk_i, rst_ni)
`endif

  `BRC_COVER(c_stage_full, count_q == STAGE_COUNT_W'(SEL_STAGES), clk_i, rst_ni)
  `BRC_COVER(c_stage_skip, head_drop, clk_i, rst_ni)
  `BRC_COVER(c_push_on_pop, push && pop, clk_i, rst_ni)

endmodule : brc_sel_hold
