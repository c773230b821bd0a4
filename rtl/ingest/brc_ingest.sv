// Decoder input unit

`include "brc_assert.svh"

module brc_ingest
  import brc_pkg::*;
  import brc_combine_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Input stream
    input  logic                   s_tvalid_i,
    output logic                   s_tready_o,
    input  logic [   DEC_IN_W-1:0] s_tdata_i,
    input  logic [DEC_TUSER_W-1:0] s_tuser_i,
    input  logic                   s_tlast_i,

    // Profiles
    input  brc_profile_t [PROFILES-1:0] profiles_i,
    output logic                        boundary_o,

    // Slot allocation
    input  logic           slot_avail_i,
    input  brc_job_tag_t   slot_tag_i,
    output logic           slot_take_o,
    output brc_word_desc_t slot_desc_o,

    // Combining
    output brc_comb_word_t             comb_word_o,
    input  logic                       comb_hit_i,
    output logic                       comb_rd_valid_o,
    output logic           [ROW_W-1:0] comb_rd_row_o,
    input  brc_llr_row_t               comb_rd_data_i,
    output logic                       comb_done_o,

    // Word end
    output logic         word_end_o,
    output brc_job_tag_t word_end_job_o,
    output time_t        word_end_time_o,

    // Hard decoder
    output brc_geom_t      hdd_start_geom_o,
    input  logic           hdd_start_ready_i,
    output logic           beat_valid_o,
    output brc_beat_t      beat_o,
    output brc_word_desc_t beat_desc_o,
    output brc_word_err_t  beat_err_o
);

  localparam int SKID_DEPTH = 2;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int CARRY_LANES = LANES - 1;
  localparam int WINDOW_W = $clog2(LANES + CARRY_LANES);
  localparam int SUM_W = LLR_W + 1;
  localparam logic signed [SUM_W-1:0] LLR_MAX = SUM_W'(15);
  localparam logic signed [SUM_W-1:0] LLR_MIN = -SUM_W'(16);

  // Add two LLRs, saturating to the LLR range
  function automatic llr_t llr_add(input llr_t a, input llr_t b);
    logic signed [SUM_W-1:0] sum;
    sum = SUM_W'(a) + SUM_W'(b);
    if (sum > LLR_MAX) return LLR_MAX[LLR_W-1:0];
    if (sum < LLR_MIN) return LLR_MIN[LLR_W-1:0];
    return sum[LLR_W-1:0];
  endfunction

  // Input beat as held in the skid buffer, with the profile snapshot and the port time
  typedef struct packed {
    logic                 last;
    brc_dec_tuser_t       user;
    brc_profile_t         profile;
    time_t                stamp;
    sym_llr_t [LANES-1:0] llr;
  } in_beat_t;

  // Word state
  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_WORD = 2'd1,
    ST_PAD  = 2'd2,
    ST_DROP = 2'd3
  } state_e;

  // Row waiting for its metrics
  typedef struct packed {
    logic                 sop;
    logic                 eop;
    brc_word_err_t        err;
    time_t                stamp;
    logic [LANES-1:0]     force_erase;
    sym_llr_t [LANES-1:0] llr;
  } row_t;

  // Port-side word tracking
  logic                               port_in_word_q;
  logic            [      PROF_W-1:0] port_profile_id;

  // Skid buffer
  in_beat_t                           skid_in;
  in_beat_t                           head;
  logic                               skid_push;
  logic                               skid_pop;
  logic                               skid_empty;
  logic                               skid_full;
  logic            [SKID_COUNT_W-1:0] skid_count;
  logic            [SKID_COUNT_W-1:0] skid_count_next;
  logic                               ready_q;
  logic                               ready_d;

  // Word control
  state_e                             state_q;
  state_e                             state_d;
  logic            [    ROWCNT_W-1:0] row_index_q;
  logic            [    ROWCNT_W-1:0] row_index_d;
  logic                               carry_force_q;
  logic                               carry_force_d;
  sym_llr_t        [   CARRY_LANES:1] carry_q;
  sym_llr_t        [   CARRY_LANES:1] carry_d;
  logic            [    ROWCNT_W-1:0] word_rows_q;
  logic            [    ROWCNT_W-1:0] word_rows;
  logic            [      FILL_W-1:0] word_fill_q;
  logic                               word_force_q;
  time_t                              end_stamp_q;
  logic                               idle;
  logic                               head_valid;
  logic                               take;
  logic                               accept;
  logic                               emit;
  logic                               advance;
  logic                               sop_held;
  logic                               row_sop;
  logic                               row_last;
  logic                               word_force;
  logic            [      FILL_W-1:0] fill;
  brc_word_err_t                      row_err;

  // New word
  brc_profile_t                       head_profile;
  brc_geom_t                          head_geom;
  brc_word_desc_t                     new_desc;
  logic                               combine;

  // Row assembly
  sym_llr_t        [ 2**WINDOW_W-1:0] window;
  row_t                               row;
  logic                               staged_valid_q;
  row_t                               staged_row_q;
  brc_word_desc_t                     staged_desc_q;
  brc_llr_row_t                       staged_llr;
  logic                               comb_fresh_q;

  // Metrics and output
  brc_sym_metric_t [       LANES-1:0] metric;
  logic                               beat_valid_q;
  brc_beat_t                          beat_q;
  brc_word_desc_t                     beat_desc_q;
  brc_word_err_t                      beat_err_q;
  time_t                              beat_stamp_q;

  // Track words at the port. Only a word open at the port holds back an APPLY, because beats
  // already accepted carry their snapshot.
  assign skid_push = s_tvalid_i && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_in_word_q <= 1'b0;
    end else if (skid_push) begin
      port_in_word_q <= !s_tlast_i;
    end
  end

  assign boundary_o      = !port_in_word_q;

  // Buffer input beats behind a registered ready, with the active profile of the cycle
  assign skid_in.last    = s_tlast_i;
  assign skid_in.user    = brc_dec_tuser_t'(s_tuser_i);
  assign port_profile_id = skid_in.user.profile;
  assign skid_in.profile = profiles_i[port_profile_id];
  assign skid_in.stamp   = time_i;
  assign skid_in.llr     = s_tdata_i;

  brc_fifo #(
      .WIDTH($bits(in_beat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (skid_push),
      .data_i (skid_in),
      .full_o (skid_full),
      .pop_i  (skid_pop),
      .data_o (head),
      .empty_o(skid_empty),
      .count_o(skid_count)
  );

  // Keep ready low whenever the next cycle could find the buffer full
  always_comb begin
    skid_count_next = skid_count;
    if (skid_push && !skid_pop) begin
      skid_count_next = skid_count + 1'b1;
    end else if (skid_pop && !skid_push) begin
      skid_count_next = skid_count - 1'b1;
    end
    ready_d = skid_count_next < SKID_COUNT_W'(SKID_DEPTH);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
    end
  end

  assign s_tready_o   = ready_q;
  assign head_valid   = !skid_empty;

  // Decode the snapshot of a waiting first beat
  assign head_profile = head.profile;
  assign head_geom    = geom_of(head_profile);

  always_comb begin
    new_desc            = '0;
    new_desc.job        = slot_tag_i;
    new_desc.stream     = head.user.stream;
    new_desc.tag        = head.user.tag;
    new_desc.profile_id = head.user.profile;
    new_desc.profile    = head_profile;
    new_desc.geom       = head_geom;
    new_desc.combined   = combine;
  end

  // Hold the row pipeline while a first row waits for the hard decoder
  assign sop_held    = beat_valid_q && beat_q.sop && !hdd_start_ready_i;
  assign advance     = !sop_held;

  // Take a first beat once a slot is free
  assign take        = idle && head_valid && slot_avail_i && advance;
  assign slot_take_o = take;
  assign slot_desc_o = new_desc;

  // Decode the row from the waiting profile while idle. Grants then only gate enables.
  assign idle        = state_q == ST_IDLE;
  assign word_rows   = idle ? head_geom.rows : word_rows_q;
  assign fill        = idle ? head_geom.fill : word_fill_q;
  assign word_force  = idle ? !head_profile.enable : word_force_q;
  assign row_sop     = idle;
  assign row_last    = row_index_q == word_rows - 1'b1;

  // Sequence rows of the open word
  always_comb begin
    state_d       = state_q;
    row_index_d   = row_index_q;
    carry_d       = carry_q;
    carry_force_d = carry_force_q;
    accept        = 1'b0;
    emit          = 1'b0;
    row_err       = '0;

    unique case (state_q)
      ST_IDLE: begin
        if (take) begin
          accept = 1'b1;
          emit   = 1'b1;
        end
      end
      ST_WORD: begin
        if (head_valid && advance) begin
          accept = 1'b1;
          emit   = 1'b1;
        end
      end
      ST_PAD: begin
        emit = advance;
      end
      ST_DROP: begin
        if (head_valid && advance) begin
          accept = 1'b1;
        end
      end
      default: ;
    endcase

    // Track the beat boundary and the carried lanes
    if (emit) begin
      row_err.profile_err = word_force;
      if (row_last) begin
        row_index_d = '0;
        state_d = ST_IDLE;
        if (accept && !head.last) begin
          row_err.length_err = 1'b1;
          state_d            = ST_DROP;
        end else if (state_q == ST_PAD) begin
          row_err.length_err = 1'b1;
        end
      end else begin
        row_index_d = row_index_q + 1'b1;
        state_d = ST_WORD;
        if (state_q == ST_PAD || (accept && head.last)) begin
          state_d = ST_PAD;
        end
      end
      if (accept) begin
        carry_d       = head.llr[LANES-1:1];
        carry_force_d = word_force;
      end else begin
        carry_d       = '0;
        carry_force_d = 1'b1;
      end
    end else if (accept && head.last) begin
      state_d = ST_IDLE;
    end
  end

  assign skid_pop = accept;

  // Line up carried lanes below the new beat, padded to a power of two
  assign window   = {sym_llr_t'('0), head.llr, carry_q};

  // Place fill, carried, received and missing lanes
  always_comb begin
    row.sop         = row_sop;
    row.eop         = row_last;
    row.err         = row_last ? row_err : '0;
    row.stamp       = accept ? head.stamp : end_stamp_q;
    row.force_erase = '0;
    row.llr         = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      row.llr[lane] = window[WINDOW_W'(lane+CARRY_LANES)-WINDOW_W'(fill)];
      if (lane < int'(fill)) begin
        if (row_sop) begin
          row.llr[lane] = {SYM_W{LLR_STRONG_ZERO}};
        end else begin
          row.force_erase[lane] = carry_force_q;
        end
      end else if (accept) begin
        row.force_erase[lane] = word_force;
      end else begin
        row.llr[lane]         = '0;
        row.force_erase[lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      row_index_q    <= '0;
      carry_force_q  <= 1'b0;
      staged_valid_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      row_index_q   <= row_index_d;
      carry_force_q <= carry_force_d;
      if (advance) begin
        staged_valid_q <= emit;
      end
    end
  end

  // Keep the port time of the last accepted beat for the padded rows of a short word
  always_ff @(posedge clk_i) begin
    carry_q <= carry_d;
    if (accept) begin
      end_stamp_q <= head.stamp;
    end
    if (emit) begin
      staged_row_q <= row;
    end else if (comb_fresh_q) begin
      staged_row_q.llr <= staged_llr;
    end
    if (take) begin
      word_rows_q   <= head_geom.rows;
      word_fill_q   <= head_geom.fill;
      word_force_q  <= !head_profile.enable;
      staged_desc_q <= new_desc;
    end
  end

  // Add a retained slot's rows into a combined word. The slot row is read in the cycle the row is
  // emitted and is valid only in the next cycle, when the sums also go back into the staged row.
  // A staged row held behind a first row that waits for the hard decoder then keeps its sums,
  // whatever the slot RAM outputs later.
  if (COMBINE_EN) begin : g_combine
    always_comb begin
      comb_word_o.job        = slot_tag_i;
      comb_word_o.retain     = head_profile.retain;
      comb_word_o.profile_id = head.user.profile;
      comb_word_o.key.stream = head.user.stream;
      comb_word_o.key.tag    = head.user.tag;
      comb_word_o.key.n      = head_profile.n;
    end

    assign combine = comb_hit_i;
    assign comb_rd_valid_o = emit && (idle ? comb_hit_i : staged_desc_q.combined);
    assign comb_rd_row_o = ROW_W'(row_index_q);
    assign comb_done_o = staged_valid_q && staged_row_q.eop && staged_desc_q.combined && advance;

    // Mark the cycle in which the staged row's slot data arrives
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        comb_fresh_q <= 1'b0;
      end else begin
        comb_fresh_q <= comb_rd_valid_o;
      end
    end

    always_comb begin
      staged_llr = staged_row_q.llr;
      if (comb_fresh_q) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int b = 0; b < SYM_W; b++) begin
            staged_llr[lane][b] = llr_add(staged_row_q.llr[lane][b], comb_rd_data_i[lane][b]);
          end
        end
      end
    end
  end else begin : g_no_combine
    logic unused_combine;

    assign comb_word_o     = '0;
    assign combine         = 1'b0;
    assign comb_rd_valid_o = 1'b0;
    assign comb_rd_row_o   = '0;
    assign comb_done_o     = 1'b0;
    assign comb_fresh_q    = 1'b0;
    assign staged_llr      = staged_row_q.llr;
    assign unused_combine  = ^{comb_hit_i, comb_rd_data_i};
  end

  // Compute symbol metrics
  for (genvar lane = 0; lane < LANES; lane++) begin : g_metric
    brc_sym_metric u_metric (
        .llr_i        (staged_llr[lane]),
        .thresh_i     (staged_desc_q.profile.erase_thresh),
        .force_erase_i(staged_row_q.force_erase[lane]),
        .metric_o     (metric[lane])
    );
  end

  // Register the beat to the hard decoder
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (advance) begin
      beat_valid_q <= staged_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (staged_valid_q && advance) begin
      beat_q.sop         <= staged_row_q.sop;
      beat_q.eop         <= staged_row_q.eop;
      beat_q.force_erase <= staged_row_q.force_erase;
      beat_q.llr         <= staged_llr;
      beat_err_q         <= staged_row_q.err;
      beat_stamp_q       <= staged_row_q.stamp;
      for (int lane = 0; lane < LANES; lane++) begin
        beat_q.hard[lane]        <= metric[lane].hard;
        beat_q.erased[lane]      <= metric[lane].erased;
        beat_q.reliability[lane] <= metric[lane].reliability;
      end
    end
  end

  // Reset the held descriptor to keep the start geometry known
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_desc_q <= '0;
    end else if (staged_valid_q && staged_row_q.sop && advance) begin
      beat_desc_q <= staged_desc_q;
    end
  end

  // Offer the waiting first row's geometry to the hard decoder's start rule
  assign hdd_start_geom_o = beat_desc_q.geom;

  assign beat_valid_o     = beat_valid_q && advance;
  assign beat_o           = beat_q;
  assign beat_desc_o      = beat_desc_q;
  assign beat_err_o       = beat_err_q;
  assign word_end_o       = beat_valid_o && beat_q.eop;
  assign word_end_job_o   = beat_desc_q.job;
  assign word_end_time_o  = beat_stamp_q;

  // Input handshake, held by the source
  `BRC_ASSERT_KNOWN(a_tvalid_known, s_tvalid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_tready_known, s_tready_o, clk_i, rst_ni)
`ifndef BRC_NO_ASSERT
  m_in_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   s_tvalid_i && !s_tready_o |=> s_tvalid_i && $stable(
      {s_tdata_i, s_tuser_i, s_tlast_i}
  ));
`endif
  `BRC_COVER(c_in_stall, s_tvalid_i && !s_tready_o, clk_i, rst_ni)
  `BRC_COVER(c_grant_wait, idle && head_valid && !take, clk_i, rst_ni)
  `BRC_COVER(c_pad, state_q == ST_PAD, clk_i, rst_ni)
  `BRC_COVER(c_drop, state_q == ST_DROP, clk_i, rst_ni)

  // Check skid buffer room
  `BRC_ASSERT(a_skid_room, skid_push |-> !skid_full, clk_i, rst_ni)

  // Check slot and start grants
  `BRC_ASSERT(a_take_granted, slot_take_o |-> slot_avail_i, clk_i, rst_ni)
  `BRC_ASSERT(a_sop_granted, beat_valid_o && beat_o.sop |-> hdd_start_ready_i, clk_i, rst_ni)
  `BRC_COVER(c_sop_held, sop_held, clk_i, rst_ni)
  `BRC_ASSERT(a_take_idle, slot_take_o |-> idle, clk_i, rst_ni)

  // Check combine reads
  `BRC_ASSERT(a_comb_read_emit, comb_rd_valid_o |-> emit, clk_i, rst_ni)
  `BRC_ASSERT(a_comb_first_read, take && combine |-> comb_rd_valid_o && (row_index_q == '0), clk_i,
              rst_ni)
  `BRC_ASSERT(a_comb_done_combined, comb_done_o |-> staged_desc_q.combined, clk_i, rst_ni)
  `BRC_ASSERT(a_comb_fresh_staged, comb_fresh_q |-> staged_valid_q && staged_desc_q.combined,
              clk_i, rst_ni)
  `BRC_COVER(c_comb_held, staged_desc_q.combined && staged_valid_q && !advance, clk_i, rst_ni)
  `BRC_COVER(c_comb_fold_held, comb_fresh_q && !advance, clk_i, rst_ni)

  // Check port boundary
  `BRC_ASSERT(a_boundary, idle && skid_empty |-> boundary_o, clk_i, rst_ni)
  `BRC_COVER(c_boundary_first_waiting, boundary_o && idle && head_valid && !take, clk_i, rst_ni)
  `BRC_COVER(c_boundary_first_push, boundary_o && skid_push && !s_tlast_i, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Output framing
  logic                in_word_q;
  logic [ROWCNT_W-1:0] out_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_word_q  <= 1'b0;
      out_rows_q <= '0;
    end else if (beat_valid_o) begin
      in_word_q  <= !beat_o.eop;
      out_rows_q <= beat_o.eop ? '0 : out_rows_q + 1'b1;
    end
  end

  `BRC_ASSERT_KNOWN(a_beat_valid_known, beat_valid_o, clk_i, rst_ni)
  `BRC_ASSERT(a_sop_outside_word, beat_valid_o && beat_o.sop |-> !in_word_q, clk_i, rst_ni)
  `BRC_ASSERT(a_row_inside_word, beat_valid_o && !beat_o.sop |-> in_word_q, clk_i, rst_ni)
  `BRC_ASSERT(
      a_row_count,
      beat_valid_o |-> (out_rows_q < beat_desc_o.geom.rows) && (beat_o.eop == (out_rows_q == beat_desc_o.geom.rows - 1'b1)),
      clk_i, rst_ni)
  `BRC_ASSERT(a_err_at_eop, beat_valid_o && !beat_o.eop |-> beat_err_o == '0, clk_i, rst_ni)
  `BRC_ASSERT(a_word_end, word_end_o == (beat_valid_o && beat_o.eop), clk_i, rst_ni)

`endif

endmodule : brc_ingest
