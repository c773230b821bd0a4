// Systematic encoder

`include "brc_assert.svh"

module brc_enc
  import brc_pkg::*;
  import brc_gf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Profiles and message boundary
    input  brc_profile_t [PROFILES-1:0] profiles_i,
    output logic                        boundary_o,

    // Message input
    input  logic              s_tvalid_i,
    output logic              s_tready_o,
    input  logic [ ENC_W-1:0] s_tdata_i,
    input  logic [PROF_W-1:0] s_tuser_i,
    input  logic              s_tlast_i,

    // Codeword output
    output logic             m_tvalid_o,
    input  logic             m_tready_i,
    output logic [ENC_W-1:0] m_tdata_o,
    output logic [LANES-1:0] m_tuser_o,
    output logic             m_tlast_o
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int LANE_COUNT_W = 3;

  typedef logic [LANE_COUNT_W-1:0] lane_count_t;

  // Beat inside the encoder
  typedef struct packed {
    logic            first;
    logic            last;
    lane_count_t     count;
    gf_t [LANES-1:0] sym;
  } enc_beat_t;

  // Beat to the output queue
  typedef struct packed {
    logic             last;
    logic [LANES-1:0] lane_valid;
    gf_t [LANES-1:0]  sym;
  } out_beat_t;

  localparam int OUT_BEAT_W = $bits(out_beat_t);

  // Generator tables
  logic                             generator_ready;
  gf_t  [PROFILES-1:0][PAR_MAX-1:0] generator_table;
  gf_t  [PROFILES-1:0][        2:0] lookahead_table;

  brc_enc_gen u_generator (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .profiles_i (profiles_i),
      .ready_o    (generator_ready),
      .generator_o(generator_table),
      .lookahead_o(lookahead_table)
  );

  // Message framing

  logic                        open_q;
  logic                        skip_q;
  logic                        pad_q;
  logic         [ROWCNT_W-1:0] beats_q;
  logic         [ROWCNT_W-1:0] beat_index_q;
  lane_count_t                 last_count_q;
  logic         [   PAR_W-1:0] parity_q;
  gf_t          [ PAR_MAX-1:0] generator_q;
  gf_t          [         2:0] lookahead_q;

  logic                        accept;
  logic                        first_beat;
  brc_profile_t                first_profile;
  logic         [   PAR_W-1:0] first_parity;
  logic         [ROWCNT_W-1:0] first_beats;
  lane_count_t                 first_last_count;
  logic         [ROWCNT_W-1:0] current_beats;
  logic         [ROWCNT_W-1:0] current_index;
  lane_count_t                 current_last_count;
  logic                        message_beat;
  logic                        is_last;
  logic                        in_free;
  enc_beat_t                   new_beat;
  logic                        new_valid;

  // Count the message beats of a code and the symbols in its last one
  function automatic lane_count_t tail_count(input logic [1:0] k_low);
    return (k_low == 2'd0) ? lane_count_t'(LANES) : lane_count_t'(k_low);
  endfunction

  function automatic logic [ROWCNT_W-1:0] beat_count(input logic [N_W-1:0] k);
    logic [N_W+1:0] padded;
    padded = {2'b00, k} + (N_W + 2)'(LANES - 1);
    return ROWCNT_W'(padded >> 2);
  endfunction

  assign first_profile      = profiles_i[s_tuser_i];
  assign first_parity       = PAR_W'(first_profile.n - first_profile.k);
  assign first_beats        = beat_count(first_profile.k);
  assign first_last_count   = tail_count(first_profile.k[1:0]);

  assign first_beat         = !open_q;
  assign current_beats      = first_beat ? first_beats : beats_q;
  assign current_index      = first_beat ? '0 : beat_index_q;
  assign current_last_count = first_beat ? first_last_count : last_count_q;
  assign is_last            = (current_index == current_beats - 1'b1);

  // Drop disabled and skipped beats
  assign message_beat       = first_beat ? first_profile.enable : !skip_q;

  assign s_tready_o         = generator_ready && !pad_q && (skip_q || in_free);
  assign accept             = s_tvalid_i && s_tready_o;

  // Form the next beat, from the port or as padding after an early tlast
  always_comb begin
    new_valid      = 1'b0;
    new_beat       = '0;
    new_beat.first = pad_q ? 1'b0 : first_beat;
    new_beat.last  = pad_q ? (beat_index_q == beats_q - 1'b1) : is_last;
    new_beat.count = lane_count_t'(LANES);
    if (new_beat.last) begin
      new_beat.count = pad_q ? last_count_q : current_last_count;
    end
    if (pad_q) begin
      new_valid = in_free;
    end else if (accept && message_beat) begin
      new_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_count_t'(lane) < new_beat.count) begin
          new_beat.sym[lane] = s_tdata_i[brc_pkg::SYM_W*lane+:brc_pkg::SYM_W];
        end
      end
    end
  end

  // Track the open message
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      skip_q       <= 1'b0;
      pad_q        <= 1'b0;
      beats_q      <= '0;
      beat_index_q <= '0;
      last_count_q <= '0;
      parity_q     <= '0;
    end else begin
      if (accept) begin
        open_q <= !s_tlast_i;
        if (first_beat) begin
          beats_q      <= first_beats;
          last_count_q <= first_last_count;
          parity_q     <= first_parity;
        end
        if (!message_beat || skip_q) begin
          skip_q <= !s_tlast_i;
        end else begin
          beat_index_q <= current_index + 1'b1;
          skip_q       <= is_last && !s_tlast_i;
          pad_q        <= !is_last && s_tlast_i;
        end
      end else if (pad_q && new_valid) begin
        beat_index_q <= beat_index_q + 1'b1;
        pad_q        <= !new_beat.last;
      end
    end
  end

  // Snapshot the message generator
  always_ff @(posedge clk_i) begin
    if (accept && first_beat && first_profile.enable) begin
      generator_q <= generator_table[s_tuser_i];
      lookahead_q <= lookahead_table[s_tuser_i];
    end
  end

  assign boundary_o = !open_q;

  // Input, hold and parity stages

  logic                        in_valid_q;
  enc_beat_t                   in_q;
  logic                        hold_valid_q;
  enc_beat_t                   hold_q;
  gf_t       [    PAR_MAX-1:0] remainder_q;
  gf_t       [    PAR_MAX-1:0] remainder_base;
  gf_t       [    PAR_MAX-1:0] remainder_next;
  gf_t       [    PAR_MAX-1:0] parity_symbols_q;
  gf_t       [    PAR_MAX-1:0] parity_shifted;
  gf_t       [      LANES-1:0] parity_head;
  logic      [      PAR_W-1:0] parity_left_q;
  logic      [      PAR_W-1:0] parity_left_d;
  logic                        merge_q;
  logic                        in_advance;
  logic                        hold_write;
  logic                        parity_write;
  logic                        parity_free_next;
  logic      [      PAR_W-1:0] parity_take;
  out_beat_t                   out_beat;
  logic                        out_push;
  logic                        out_full;
  logic                        out_empty;
  logic      [OUT_COUNT_W-1:0] out_count;
  out_beat_t                   out_head;

  // Step the remainder as a beat moves to the hold stage
  assign remainder_base = in_q.first ? '0 : remainder_q;

  brc_enc_step u_step (
      .remainder_i(remainder_base),
      .generator_i(generator_q),
      .lookahead_i(lookahead_q),
      .message_i  (in_q.sym),
      .count_i    (in_q.count),
      .remainder_o(remainder_next)
  );

  // Count the parity symbols a write takes
  always_comb begin
    parity_take = PAR_W'(LANES);
    if (hold_write) begin
      parity_take = PAR_W'(lane_count_t'(LANES) - hold_q.count);
    end
    if (parity_take > parity_left_q) begin
      parity_take = parity_left_q;
    end
  end

  assign hold_write = hold_valid_q && !out_full && (hold_q.last || (parity_left_q == '0));
  assign parity_write = !merge_q && (parity_left_q != '0) && !out_full;
  // A last message beat written with all of the remaining parity frees the parity too, so a
  // one-beat codeword can follow in the next cycle
  assign parity_free_next = (parity_left_q == '0) ||
                            (parity_write && (parity_left_q <= PAR_W'(LANES))) ||
                            (hold_write && hold_q.last && (parity_take == parity_left_q));
  assign in_advance = in_valid_q && (!hold_valid_q || hold_write) &&
                      (!in_q.last || parity_free_next);
  assign in_free = !in_valid_q || in_advance;

  // Pick the leading parity symbols, highest position first
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      parity_head[lane] = parity_symbols_q[PAR_MAX-1-lane];
    end
  end

  // Assemble the output beat
  always_comb begin
    out_beat = '0;
    if (hold_write) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_count_t'(lane) < hold_q.count) begin
          out_beat.sym[lane]        = hold_q.sym[lane];
          out_beat.lane_valid[lane] = 1'b1;
        end else if (hold_q.last && (PAR_W'(lane) - PAR_W'(hold_q.count) < parity_left_q)) begin
          out_beat.sym[lane]        = parity_head[2'(lane_count_t'(lane)-hold_q.count)];
          out_beat.lane_valid[lane] = 1'b1;
        end
      end
      out_beat.last = hold_q.last && (parity_take == parity_left_q) &&
                      (hold_q.count != lane_count_t'(LANES));
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (PAR_W'(lane) < parity_left_q) begin
          out_beat.sym[lane]        = parity_head[lane];
          out_beat.lane_valid[lane] = 1'b1;
        end
      end
      out_beat.last = (parity_left_q <= PAR_W'(LANES));
    end
  end

  // Shift out the parity symbols just sent
  always_comb begin
    parity_shifted = parity_symbols_q;
    for (int shift = 1; shift <= LANES; shift++) begin
      if (parity_take == PAR_W'(shift)) begin
        parity_shifted = parity_symbols_q << (brc_pkg::SYM_W * shift);
      end
    end
  end

  // Count the parity symbols left
  always_comb begin
    parity_left_d = parity_left_q;
    if (hold_write && hold_q.last) begin
      parity_left_d = parity_left_q - parity_take;
    end else if (parity_write) begin
      parity_left_d = parity_left_q - parity_take;
    end
    if (in_advance && in_q.last) begin
      parity_left_d = parity_q;
    end
  end

  assign out_push = hold_write || parity_write;

  // Advance the stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q    <= 1'b0;
      hold_valid_q  <= 1'b0;
      parity_left_q <= '0;
      merge_q       <= 1'b0;
    end else begin
      if (in_free) begin
        in_valid_q <= new_valid;
      end
      if (in_advance) begin
        hold_valid_q <= 1'b1;
      end else if (hold_write) begin
        hold_valid_q <= 1'b0;
      end
      parity_left_q <= parity_left_d;
      if (in_advance && in_q.last) begin
        merge_q <= 1'b1;
      end else if (hold_write && hold_q.last) begin
        merge_q <= 1'b0;
      end
    end
  end

  // Load the stage data
  always_ff @(posedge clk_i) begin
    if (in_free && new_valid) begin
      in_q <= new_beat;
    end
    if (in_advance) begin
      hold_q      <= in_q;
      remainder_q <= remainder_next;
    end
    // Take the parity at the step of the last beat for the hold stage to merge
    if (in_advance && in_q.last) begin
      parity_symbols_q <= remainder_next;
    end else if ((hold_write && hold_q.last) || parity_write) begin
      parity_symbols_q <= parity_shifted;
    end
  end

  // Output queue

  brc_fifo #(
      .WIDTH(OUT_BEAT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_push),
      .data_i (out_beat),
      .full_o (out_full),
      .pop_i  (m_tvalid_o && m_tready_i),
      .data_o (out_head),
      .empty_o(out_empty),
      .count_o(out_count)
  );

  assign m_tvalid_o = !out_empty;
  assign m_tdata_o  = out_head.sym;
  // Qualify the sideband so that it is known while the queue is empty after reset
  assign m_tuser_o  = out_empty ? '0 : out_head.lane_valid;
  assign m_tlast_o  = !out_empty && out_head.last;

  // Checks

  // Unused fields
  logic unused_bits;
  assign unused_bits = ^{out_count, hold_q.first, first_profile.soft_en, first_profile.retain,
                         first_profile.out_parity, first_profile.eta, first_profile.erase_thresh,
                         first_profile.deadline, first_profile.expire_guard,
                         first_profile.soft_budget, first_profile.rel};

  `BRC_ASSERT(a_push_room, out_push |-> !out_full, clk_i, rst_ni)
  `BRC_ASSERT(a_one_writer, !(hold_write && parity_write), clk_i, rst_ni)
  `BRC_ASSERT(a_merge_waits, merge_q |-> hold_valid_q && hold_q.last, clk_i, rst_ni)
  `BRC_ASSERT(a_parity_order, hold_write && !hold_q.last |-> parity_left_q == '0, clk_i, rst_ni)
  `BRC_ASSERT(a_no_accept_building, accept |-> generator_ready, clk_i, rst_ni)
  `BRC_ASSERT(a_out_hold, m_tvalid_o && !m_tready_i |=> m_tvalid_o && $stable(m_tdata_o) && $stable
                          (m_tuser_o) && $stable(m_tlast_o), clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_ready_known, s_tready_o, clk_i, rst_ni)

  // Source holds a stalled beat
  m_in_hold :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   s_tvalid_i && !s_tready_o |=> s_tvalid_i && $stable(
      {s_tdata_i, s_tuser_i, s_tlast_i}
  ));
  `BRC_ASSERT_KNOWN(a_valid_known, m_tvalid_o, clk_i, rst_ni)
  `BRC_ASSERT(a_idle_sideband, !m_tvalid_o |-> !m_tlast_o && (m_tuser_o == '0), clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_last_known, m_tlast_o, clk_i, rst_ni)

endmodule : brc_enc
