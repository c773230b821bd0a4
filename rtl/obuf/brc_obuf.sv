// Codeword store and decoder output

`include "brc_assert.svh"

module brc_obuf
  import brc_pkg::*;
#(
    parameter int OBUF_SLOTS   = 64,
    parameter int COMMIT_PORTS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Pass-2 writes
    input logic          store_wr_valid_i,
    input brc_store_wr_t store_wr_i,

    // Commit ports, one for each soft engine
    input  logic           [COMMIT_PORTS-1:0]            cm_rd_valid_i,
    input  logic           [COMMIT_PORTS-1:0][JOB_W-1:0] cm_rd_slot_i,
    input  logic           [COMMIT_PORTS-1:0][ROW_W-1:0] cm_rd_row_i,
    output brc_store_row_t [COMMIT_PORTS-1:0]            cm_rd_data_o,
    input  logic           [COMMIT_PORTS-1:0]            cm_wr_valid_i,
    input  brc_store_wr_t  [COMMIT_PORTS-1:0]            cm_wr_i,

    // Release
    input  logic                     rel_valid_i,
    output logic                     rel_ready_o,
    input  brc_release_t             rel_i,
    output logic                     out_done_o,
    output logic         [JOB_W-1:0] out_done_slot_o,

    // Output stream
    output logic                       m_tvalid_o,
    input  logic                       m_tready_i,
    output logic [      DEC_OUT_W-1:0] m_tdata_o,
    output logic [DEC_OUT_TUSER_W-1:0] m_tuser_o,
    output logic                       m_tlast_o
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int CREDIT_W = OUT_COUNT_W + 1;
  localparam int SPAN_W = N_W + 1;
  localparam int WINDOW_W = $clog2(2 * LANES);
  localparam int LANE_SUM_W = FILL_W + 1;
  localparam int ROW_SHIFT = $clog2(LANES);
  localparam int WORD_PORT = 0;
  localparam int LEAD_PORT = 1;
  localparam int COMMIT_RD_BASE = 2;
  localparam int READ_PORTS = COMMIT_RD_BASE + COMMIT_PORTS;
  localparam int PASS2_PORT = 0;
  localparam int COMMIT_WR_BASE = 1;
  localparam int WRITE_PORTS = COMMIT_WR_BASE + COMMIT_PORTS;
  localparam int SLOT_W = (OBUF_SLOTS > 1) ? $clog2(OBUF_SLOTS) : 1;

  // Read issued to the store and its place in the output word
  typedef struct packed {
    logic              read;
    logic              lead;
    logic              emit;
    logic              last;
    logic [FILL_W-1:0] fill;
    logic [LANES-1:0]  last_valid;
    logic [JOB_W-1:0]  slot;
    brc_out_side_t     side;
  } entry_t;

  // One symbol with its erasure flag and reliability
  typedef struct packed {
    rel_t rel;
    logic erased;
    sym_t sym;
  } lane_t;

  // Output beat as queued
  typedef struct packed {
    logic [JOB_W-1:0]   slot;
    logic               last;
    brc_dec_out_tuser_t user;
    sym_t [LANES-1:0]   data;
  } out_beat_t;

  // Writer tracking
  logic           [     SLOT_W-1:0]               wr_index;
  logic           [     SLOT_W-1:0]               rd_index;
  logic           [     SLOT_W-1:0]               done_index;
  logic           [     SLOT_W-1:0]               wait_index;
  logic           [ OBUF_SLOTS-1:0]               complete_q;
  logic           [ OBUF_SLOTS-1:0]               complete_d;
  logic                                           wr_active_q;
  logic           [      JOB_W-1:0]               wr_slot_q;
  logic           [   ROWCNT_W-1:0]               wr_rows_q;

  // Reader
  logic                                           rel_accept;
  logic                                           rel_ready_q;
  logic                                           word_end;
  logic                                           busy_q;
  logic                                           busy_d;
  logic                                           flushing_q;
  logic                                           flushing_d;
  logic           [      ROW_W-1:0]               rd_row_q;
  logic           [      ROW_W-1:0]               rd_row_d;
  logic           [      ROW_W-1:0]               rd_last_row_q;
  logic                                           rd_flush_q;
  logic           [     FILL_W-1:0]               rd_fill_q;
  logic           [      LANES-1:0]               rd_last_valid_q;
  logic           [      JOB_W-1:0]               rd_slot_q;
  brc_out_side_t                                  rd_side_q;
  logic                                           readable;
  logic                                           credit_ok;
  logic                                           issue;
  logic                                           issue_read;
  entry_t                                         issue_entry;
  logic           [     SLOT_W-1:0]               rel_index;
  logic                                           lead_readable;
  logic                                           lead_read;

  // Release geometry
  logic           [        N_W-1:0]               rel_symbols;
  logic           [     SPAN_W-1:0]               rel_span;
  logic           [     FILL_W-1:0]               rel_tail;
  logic                                           rel_flush;
  logic           [      LANES-1:0]               rel_last_valid;
  logic           [      ROW_W-1:0]               rel_last_row;

  // Read pipeline
  logic                                           s1_valid_q;
  entry_t                                         s1_q;
  logic                                           s2_valid_q;
  entry_t                                         s2_q;
  logic           [ READ_PORTS-1:0]               store_rd_en;
  logic           [ READ_PORTS-1:0][   JOB_W-1:0] store_rd_slot;
  logic           [ READ_PORTS-1:0][   ROW_W-1:0] store_rd_row;
  brc_store_row_t [ READ_PORTS-1:0]               store_rd_data;
  logic           [WRITE_PORTS-1:0]               store_wr_en;
  logic           [WRITE_PORTS-1:0][   JOB_W-1:0] store_wr_slot;
  logic           [WRITE_PORTS-1:0][   ROW_W-1:0] store_wr_row;
  brc_store_row_t [WRITE_PORTS-1:0]               store_wr_data;
  logic                                           integrity;
  brc_store_row_t                                 lead_row_q;
  brc_store_row_t                                 s2_row_q;
  brc_store_row_t                                 carry_q;
  lane_t          [    2*LANES-1:0]               window;
  logic           [      LANES-1:0][WINDOW_W-1:0] lane_source;

  // Packing and output queue
  out_beat_t                                      packed_beat;
  logic                                           push;
  logic                                           out_full;
  logic                                           out_empty;
  logic           [OUT_COUNT_W-1:0]               out_count;
  logic           [   CREDIT_W-1:0]               in_flight;
  out_beat_t                                      head;
  logic                                           pop;
  logic                                           word_out;
  logic                                           pop_done;
  logic                                           wait_set;
  logic                                           wait_fire;
  logic                                           wait_q;
  logic           [      JOB_W-1:0]               wait_slot_q;
  logic                                           done;
  logic           [      JOB_W-1:0]               done_slot;
  logic           [     SLOT_W-1:0]               free_index;
  logic                                           out_done_q;
  logic           [      JOB_W-1:0]               out_done_slot_q;

  // Track the writer and mark words complete
  assign wr_index   = SLOT_W'(store_wr_i.slot);
  assign rd_index   = SLOT_W'(rd_slot_q);
  assign rel_index  = SLOT_W'(rel_i.slot);
  assign done_index = SLOT_W'(head.slot);
  assign wait_index = SLOT_W'(wait_slot_q);
  assign free_index = SLOT_W'(done_slot);

  always_comb begin
    complete_d = complete_q;
    if (store_wr_valid_i && store_wr_i.last) begin
      complete_d[wr_index] = 1'b1;
    end
    if (done) begin
      complete_d[free_index] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q  <= '0;
      wr_active_q <= 1'b0;
      wr_slot_q   <= '0;
      wr_rows_q   <= '0;
    end else begin
      complete_q <= complete_d;
      if (store_wr_valid_i) begin
        wr_active_q <= !store_wr_i.last;
        wr_slot_q   <= store_wr_i.slot;
        wr_rows_q   <= ROWCNT_W'(store_wr_i.row) + 1'b1;
      end
    end
  end

  // Size the released word
  always_comb begin
    rel_symbols = rel_i.out_parity ? rel_i.geom.n : rel_i.geom.k;
    rel_span = SPAN_W'(rel_i.geom.fill) + SPAN_W'(rel_symbols) - 1'b1;
    rel_tail = FILL_W'(rel_symbols - 1'b1);
    rel_last_row = ROW_W'(rel_span >> ROW_SHIFT);

    // A last beat that fits inside the last row read is made from the carry alone
    rel_flush = (rel_i.geom.fill != '0)
             && (LANE_SUM_W'(rel_i.geom.fill) + LANE_SUM_W'(rel_tail) < LANE_SUM_W'(LANES));

    for (int lane = 0; lane < LANES; lane++) begin
      rel_last_valid[lane] = FILL_W'(lane) <= rel_tail;
    end
  end

  // Take the next release in the cycle the current word issues its last entry
  assign rel_accept = rel_valid_i && rel_ready_o;
  assign rel_ready_o = rel_ready_q || word_end;

  // Read row 0 of a filled word on the lead port as it is accepted, because that row
  // emits no beat and would otherwise cost a cycle between words
  assign lead_readable = complete_q[rel_index]
                      || (wr_active_q && wr_slot_q == rel_i.slot && wr_rows_q != '0);
  assign lead_read = rel_accept && rel_i.geom.fill != '0 && lead_readable;

  // Read a row only once the writer has passed it
  assign readable = complete_q[rd_index]
                 || (wr_active_q && wr_slot_q == rd_slot_q && wr_rows_q > ROWCNT_W'(rd_row_q));

  // Count issued beats against queue space
  assign in_flight = CREDIT_W'(out_count) + CREDIT_W'(s1_valid_q && s1_q.emit)
                   + CREDIT_W'(s2_valid_q && s2_q.emit);
  assign credit_ok = in_flight < CREDIT_W'(OUT_DEPTH);

  always_comb begin
    busy_d                 = busy_q;
    flushing_d             = flushing_q;
    rd_row_d               = rd_row_q;
    issue                  = 1'b0;
    issue_read             = 1'b0;
    word_end               = 1'b0;
    issue_entry            = '0;
    issue_entry.lead       = lead_read;
    issue_entry.fill       = rd_fill_q;
    issue_entry.last_valid = rd_last_valid_q;
    issue_entry.slot       = rd_slot_q;
    issue_entry.side       = rd_side_q;

    if (busy_q && flushing_q) begin
      issue = credit_ok;
      word_end = issue;
      issue_entry.emit = 1'b1;
      issue_entry.last = 1'b1;
      if (issue) begin
        busy_d     = 1'b0;
        flushing_d = 1'b0;
      end
    end else if (busy_q) begin
      issue = credit_ok && readable;
      issue_read = issue;
      word_end = issue && (rd_row_q == rd_last_row_q) && !rd_flush_q;
      issue_entry.read = 1'b1;
      issue_entry.emit = (rd_fill_q == '0) || (rd_row_q != '0);
      issue_entry.last = (rd_row_q == rd_last_row_q) && !rd_flush_q;
      if (issue) begin
        rd_row_d = rd_row_q + 1'b1;
        if (rd_row_q == rd_last_row_q) begin
          busy_d     = rd_flush_q;
          flushing_d = rd_flush_q;
        end
      end
    end

    // Start the next word after its row 0, or at row 0 when the lead read could not go
    if (rel_accept) begin
      busy_d     = 1'b1;
      flushing_d = lead_read && (rel_last_row == '0);
      rd_row_d   = lead_read ? ROW_W'(1) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_ready_q     <= 1'b0;
      busy_q          <= 1'b0;
      flushing_q      <= 1'b0;
      rd_row_q        <= '0;
      rd_last_row_q   <= '0;
      rd_flush_q      <= 1'b0;
      rd_fill_q       <= '0;
      rd_last_valid_q <= '0;
      rd_slot_q       <= '0;
      rd_side_q       <= '0;
    end else begin
      rel_ready_q <= !busy_d;
      busy_q      <= busy_d;
      flushing_q  <= flushing_d;
      rd_row_q    <= rd_row_d;
      if (rel_accept) begin
        rd_last_row_q   <= rel_last_row;
        rd_flush_q      <= rel_flush;
        rd_fill_q       <= rel_i.geom.fill;
        rd_last_valid_q <= rel_last_valid;
        rd_slot_q       <= rel_i.slot;
        rd_side_q       <= rel_i.side;
      end
    end
  end

  // Reader and lead ports
  always_comb begin
    store_rd_en[WORD_PORT]   = issue_read;
    store_rd_slot[WORD_PORT] = rd_slot_q;
    store_rd_row[WORD_PORT]  = rd_row_q;
    store_rd_en[LEAD_PORT]   = lead_read;
    store_rd_slot[LEAD_PORT] = rel_i.slot;
    store_rd_row[LEAD_PORT]  = '0;
    for (int port = 0; port < COMMIT_PORTS; port++) begin
      store_rd_en[COMMIT_RD_BASE+port]   = cm_rd_valid_i[port];
      store_rd_slot[COMMIT_RD_BASE+port] = cm_rd_slot_i[port];
      store_rd_row[COMMIT_RD_BASE+port]  = cm_rd_row_i[port];
    end
  end

  // Pass 2 and commit write ports
  always_comb begin
    store_wr_en[PASS2_PORT]   = store_wr_valid_i;
    store_wr_slot[PASS2_PORT] = store_wr_i.slot;
    store_wr_row[PASS2_PORT]  = store_wr_i.row;
    store_wr_data[PASS2_PORT] = store_wr_i.data;
    for (int port = 0; port < COMMIT_PORTS; port++) begin
      store_wr_en[COMMIT_WR_BASE+port]   = cm_wr_valid_i[port];
      store_wr_slot[COMMIT_WR_BASE+port] = cm_wr_i[port].slot;
      store_wr_row[COMMIT_WR_BASE+port]  = cm_wr_i[port].row;
      store_wr_data[COMMIT_WR_BASE+port] = cm_wr_i[port].data;
    end
  end

  assign cm_rd_data_o = store_rd_data[COMMIT_RD_BASE+:COMMIT_PORTS];

  // Store banks
  brc_obuf_store #(
      .SLOTS   (OBUF_SLOTS),
      .WR_PORTS(WRITE_PORTS),
      .RD_PORTS(READ_PORTS)
  ) u_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (store_wr_en),
      .wr_slot_i(store_wr_slot),
      .wr_row_i (store_wr_row),
      .wr_data_i(store_wr_data),
      .rd_en_i  (store_rd_en),
      .rd_slot_i(store_rd_slot),
      .rd_row_i (store_rd_row),
      .rd_data_o(store_rd_data)
  );

  // Follow each read through the store and the data register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue || lead_read;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Hand the lead row to the carry only after the entry it rode with has packed its beat
  always_ff @(posedge clk_i) begin
    if (issue || lead_read) begin
      s1_q <= issue_entry;
    end
    if (s1_valid_q) begin
      s2_q <= s1_q;
    end
    if (s1_valid_q && s1_q.read) begin
      s2_row_q <= store_rd_data[WORD_PORT];
    end
    if (s1_valid_q && s1_q.lead) begin
      lead_row_q <= store_rd_data[LEAD_PORT];
    end
    if (s2_valid_q && s2_q.lead) begin
      carry_q <= lead_row_q;
    end else if (s2_valid_q && s2_q.read) begin
      carry_q <= s2_row_q;
    end
  end

  // Line up the previous row below the current one
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window[lane].sym          = carry_q.sym[lane];
      window[lane].erased       = carry_q.erased[lane];
      window[lane].rel          = carry_q.rel[lane];
      window[LANES+lane].sym    = s2_row_q.sym[lane];
      window[LANES+lane].erased = s2_row_q.erased[lane];
      window[LANES+lane].rel    = s2_row_q.rel[lane];
    end
  end

  // Shift lanes by the fill, from the current row alone when there is none
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_source[lane] = WINDOW_W'(lane) + ((s2_q.fill == '0) ? WINDOW_W'(LANES) : WINDOW_W'(s2_q.fill));
    end
  end

  // Erase all lanes on an integrity fault
  assign integrity = s2_q.side.reason == REASON_INTEGRITY;

  // Mask the tail of the last beat, and the reliability of every lane erased on the output
  always_comb begin
    packed_beat                 = '0;
    packed_beat.slot            = s2_q.slot;
    packed_beat.last            = s2_q.last;
    packed_beat.user.side       = s2_q.side;
    packed_beat.user.lane_valid = s2_q.last ? s2_q.last_valid : '1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (packed_beat.user.lane_valid[lane]) begin
        packed_beat.data[lane]             = window[lane_source[lane]].sym;
        packed_beat.user.lane_erased[lane] = window[lane_source[lane]].erased || integrity;
        if (!packed_beat.user.lane_erased[lane]) begin
          packed_beat.user.lane_rel[lane] = window[lane_source[lane]].rel;
        end
      end
    end
  end

  assign push = s2_valid_q && s2_q.emit;

  // Queue output beats
  brc_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (packed_beat),
      .full_o (out_full),
      .pop_i  (pop),
      .data_o (head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign m_tvalid_o = !out_empty;
  assign m_tdata_o  = head.data;
  assign m_tuser_o  = head.user;
  // Qualify tlast so that it is known while the queue is empty after reset
  assign m_tlast_o  = !out_empty && head.last;
  assign pop        = m_tvalid_o && m_tready_i;

  // Free the slot once its last beat has left and pass 2 has written its last row
  assign word_out   = pop && head.last;
  assign pop_done   = word_out && complete_q[done_index];
  assign wait_set   = word_out && !complete_q[done_index];

  // Data-only words can leave while pass 2 still writes their parity rows
  assign wait_fire  = wait_q && complete_q[wait_index] && !pop_done;
  assign done       = pop_done || wait_fire;
  assign done_slot  = pop_done ? head.slot : wait_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q          <= 1'b0;
      wait_slot_q     <= '0;
      out_done_q      <= 1'b0;
      out_done_slot_q <= '0;
    end else begin
      if (wait_set) begin
        wait_q      <= 1'b1;
        wait_slot_q <= head.slot;
      end else if (wait_fire) begin
        wait_q <= 1'b0;
      end
      out_done_q <= done;
      if (done) begin
        out_done_slot_q <= done_slot;
      end
    end
  end

  assign out_done_o      = out_done_q;
  assign out_done_slot_o = out_done_slot_q;

  // Output handshake
  `BRC_ASSERT_KNOWN(a_tvalid_known, m_tvalid_o, clk_i, rst_ni)
`ifndef BRC_NO_ASSERT
  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(
      {m_tdata_o, m_tuser_o, m_tlast_o}
  ))
  else $error("%m: a_out_hold");
`endif
  `BRC_ASSERT(a_no_push_full, push |-> !out_full, clk_i, rst_ni)

  // Release and reader
  `BRC_ASSERT(a_one_release, rel_accept |-> !busy_q || word_end, clk_i, rst_ni)
  `BRC_ASSERT(a_lead_flush, lead_read && rel_last_row == '0 |-> rel_flush, clk_i, rst_ni)
  `BRC_ASSERT(a_lead_other_slot, lead_read && issue_read |-> rel_i.slot != rd_slot_q, clk_i, rst_ni)
  `BRC_ASSERT(a_release_slot, rel_accept |-> int'(rel_i.slot) < OBUF_SLOTS, clk_i, rst_ni)
  `BRC_ASSERT(a_release_rows,
              rel_accept |-> rel_i.geom.rows <= ROWCNT_W'(ROWS_MAX) && rel_i.geom.rows != '0,
              clk_i, rst_ni)
  `BRC_ASSERT(a_read_readable, issue_read |-> readable, clk_i, rst_ni)
  `BRC_COVER(c_cut_through, busy_q && !flushing_q && !readable, clk_i, rst_ni)
  `BRC_COVER(c_flush, issue && flushing_q, clk_i, rst_ni)
  `BRC_COVER(c_lead_idle, lead_read && !busy_q, clk_i, rst_ni)
  `BRC_COVER(c_lead_last_read, lead_read && issue_read, clk_i, rst_ni)
  `BRC_COVER(c_lead_flush, lead_read && issue && !issue_read, clk_i, rst_ni)
  `BRC_COVER(c_lead_one_row, lead_read && rel_last_row == '0, clk_i, rst_ni)
  `BRC_COVER(c_lead_late, rel_accept && rel_i.geom.fill != '0 && !lead_readable, clk_i, rst_ni)

  // Check pass-2 writes
  `BRC_ASSERT(a_wr_slot_range, store_wr_valid_i |-> int'(store_wr_i.slot) < OBUF_SLOTS, clk_i,
              rst_ni)
  `BRC_ASSERT(a_wr_complete, store_wr_valid_i |-> !complete_q[wr_index], clk_i, rst_ni)
  `BRC_ASSERT(
      a_wr_order,
      store_wr_valid_i |-> store_wr_i.row == '0 || (wr_active_q && store_wr_i.slot == wr_slot_q && ROWCNT_W'(store_wr_i.row) == wr_rows_q),
      clk_i, rst_ni)
  `BRC_ASSERT(a_wr_new_word, store_wr_valid_i && store_wr_i.row == '0 |-> !wr_active_q, clk_i,
              rst_ni)
  `BRC_ASSERT(a_done_complete, done |-> complete_q[free_index], clk_i, rst_ni)
  `BRC_ASSERT(a_wait_writer,
              wait_set |-> wr_active_q && wr_slot_q == head.slot && (!wait_q || wait_fire), clk_i,
              rst_ni)
  `BRC_COVER(c_wait, wait_set, clk_i, rst_ni)

  // Check commit isolation on every commit port
  for (genvar port = 0; port < COMMIT_PORTS; port++) begin : g_cm_check
    `BRC_ASSERT(a_cm_rd_slot_range, cm_rd_valid_i[port] |-> int'(cm_rd_slot_i[port]) < OBUF_SLOTS,
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_wr_slot_range, cm_wr_valid_i[port] |-> int'(cm_wr_i[port].slot) < OBUF_SLOTS,
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_rd_complete, cm_rd_valid_i[port] |-> complete_q[SLOT_W'(cm_rd_slot_i[port])],
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_wr_complete, cm_wr_valid_i[port] |-> complete_q[SLOT_W'(cm_wr_i[port].slot)],
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_wr_pass2,
                cm_wr_valid_i[port] && store_wr_valid_i |-> cm_wr_i[port].slot != store_wr_i.slot,
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_rd_output, cm_rd_valid_i[port] && busy_q |-> cm_rd_slot_i[port] != rd_slot_q,
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_wr_output, cm_wr_valid_i[port] && busy_q |-> cm_wr_i[port].slot != rd_slot_q,
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_rd_lead,
                cm_rd_valid_i[port] && rel_accept |-> cm_rd_slot_i[port] != rel_i.slot, clk_i,
                rst_ni)
    `BRC_ASSERT(a_cm_wr_lead,
                cm_wr_valid_i[port] && rel_accept |-> cm_wr_i[port].slot != rel_i.slot, clk_i,
                rst_ni)
    `BRC_ASSERT_KNOWN(a_cm_rd_known, cm_rd_valid_i[port], clk_i, rst_ni)
    `BRC_ASSERT_KNOWN(a_cm_wr_known, cm_wr_valid_i[port], clk_i, rst_ni)
    `BRC_COVER(c_cm_last, cm_wr_valid_i[port] && cm_wr_i[port].last, clk_i, rst_ni)

    // Two commits never meet on one slot, because each job owns its slot
    for (genvar other = port + 1; other < COMMIT_PORTS; other++) begin : g_other
      `BRC_ASSERT(
          a_cm_rd_ports_apart,
          cm_rd_valid_i[port] && cm_rd_valid_i[other] |-> cm_rd_slot_i[port] != cm_rd_slot_i[other],
          clk_i, rst_ni)
      `BRC_ASSERT(
          a_cm_wr_ports_apart,
          cm_wr_valid_i[port] && cm_wr_valid_i[other] |-> cm_wr_i[port].slot != cm_wr_i[other].slot,
          clk_i, rst_ni)
      `BRC_ASSERT(a_cm_rd_wr_ports_apart,
                  !(cm_rd_valid_i[port] && cm_wr_valid_i[other]
                  && (cm_rd_slot_i[port] == cm_wr_i[other].slot))
                  && !(cm_wr_valid_i[port] && cm_rd_valid_i[other]
                  && (cm_wr_i[port].slot == cm_rd_slot_i[other])),
                  clk_i, rst_ni)
      `BRC_COVER(c_cm_wr_both, cm_wr_valid_i[port] && cm_wr_valid_i[other], clk_i, rst_ni)
    end
  end

  `BRC_COVER(c_integrity_word, push && integrity, clk_i, rst_ni)
  `BRC_COVER(c_wait_behind_pop, wait_q && complete_q[wait_index] && pop_done, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Track written rows to catch stale reads
  logic [ROWS_MAX-1:0] written_q[OBUF_SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < OBUF_SLOTS; slot++) begin
        written_q[slot] <= '0;
      end
    end else begin
      if (done) begin
        written_q[free_index] <= '0;
      end
      if (store_wr_valid_i) begin
        written_q[wr_index][store_wr_i.row] <= 1'b1;
      end
    end
  end

  for (genvar port = 0; port < COMMIT_PORTS; port++) begin : g_cm_written
    `BRC_ASSERT(a_cm_rd_written,
                cm_rd_valid_i[port] |-> written_q[SLOT_W'(cm_rd_slot_i[port])][cm_rd_row_i[port]],
                clk_i, rst_ni)
    `BRC_ASSERT(a_cm_wr_written,
                cm_wr_valid_i[port] |-> written_q[SLOT_W'(cm_wr_i[port].slot)][cm_wr_i[port].row],
                clk_i, rst_ni)
  end

  `BRC_ASSERT(a_read_written, issue_read |-> written_q[rd_index][rd_row_q], clk_i, rst_ni)
  `BRC_ASSERT(a_lead_written, lead_read |-> written_q[rel_index][0], clk_i, rst_ni)

  // Hold the sideband of the word on the port to check it over the word's beats
  logic          in_word_q;
  brc_out_side_t word_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_word_q   <= 1'b0;
      word_side_q <= '0;
    end else if (pop) begin
      in_word_q   <= !head.last;
      word_side_q <= head.user.side;
    end
  end

  `BRC_ASSERT(a_side_per_word, m_tvalid_o && in_word_q |-> head.user.side == word_side_q, clk_i,
              rst_ni)
`endif

  // Check lane reliabilities
  for (genvar lane = 0; lane < LANES; lane++) begin : g_rel_check
    `BRC_ASSERT(a_rel_masked,
                m_tvalid_o && (!head.user.lane_valid[lane] || head.user.lane_erased[lane])
                |-> head.user.lane_rel[lane] == '0,
                clk_i, rst_ni)
    `BRC_COVER(c_rel_kept,
               m_tvalid_o && head.user.lane_valid[lane] && !head.user.lane_erased[lane]
               && head.user.lane_rel[lane] != '0,
               clk_i, rst_ni)
    `BRC_COVER(c_rel_erased,
               m_tvalid_o && head.user.lane_valid[lane] && head.user.lane_erased[lane], clk_i,
               rst_ni)
    `BRC_COVER(c_rel_carry,
               push && s2_q.fill != '0 && lane_source[lane] < WINDOW_W'(LANES)
               && packed_beat.user.lane_rel[lane] != '0,
               clk_i, rst_ni)
    `BRC_COVER(c_rel_integrity,
               push && integrity && packed_beat.user.lane_valid[lane]
               && window[lane_source[lane]].rel != '0,
               clk_i, rst_ni)
  end

endmodule : brc_obuf
