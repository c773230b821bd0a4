// LLR retention and combining

`include "brc_assert.svh"

module brc_combine
  import brc_pkg::*;
  import brc_soft_pkg::*;
  import brc_combine_pkg::*;
#(
    parameter bit SOFT_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Words at their take
    input  logic           take_i,
    input  brc_comb_word_t word_i,
    output logic           hit_o,

    // Rows read into a combined word
    input  logic                     rd_valid_i,
    input  logic         [ROW_W-1:0] rd_row_i,
    output brc_llr_row_t             rd_data_o,
    input  logic                     done_i,

    // Hard verdict and pass-2 rows
    input logic         verdict_valid_i,
    input brc_verdict_t verdict_i,
    input logic         p2_valid_i,
    input brc_p2_beat_t p2_i,

    // Soft path
    input logic         admit_valid_i,
    input brc_admit_t   admit_i,
    input logic         soft_final_valid_i,
    input brc_job_tag_t soft_final_job_i,
    input logic         soft_final_corrected_i,

    // Scheduler
    output logic                        retain_valid_o,
    output brc_job_tag_t                retain_job_o,
    output logic         [RETAIN_W-1:0] retain_slot_o,

    // Register block
    input  brc_slot_cmd_t                        cmd_i,
    output brc_slot_status_t [COMBINE_SLOTS-1:0] status_o,
    output logic                                 mismatch_o
);

  // Size the word queue for words between their take and their verdict, queued in the hard
  // decoder, open in it or waiting at its start. Round it up to a power of two to keep the
  // pointers inside the queue.
  localparam int WORDS_IN_FLIGHT = 2 ** $clog2(brc_hdd_word_pkg::WORDS_PENDING + 2);
  localparam int WORD_COUNT_W = $clog2(WORDS_IN_FLIGHT + 1);
  localparam int ROW_BITS = $bits(brc_llr_row_t);
  localparam int SLOT_ROWS = ROWS_MAX;

  // Row being written into a slot
  typedef struct packed {
    logic                      valid;
    logic [COMBINE_SLOT_W-1:0] slot;
    brc_job_tag_t              job;
  } fill_t;

  // Lowest set bit of a slot vector
  function automatic logic [COMBINE_SLOT_W-1:0] lowest(input logic [COMBINE_SLOTS-1:0] vector);
    logic [COMBINE_SLOT_W-1:0] index;
    index = '0;
    for (int s = COMBINE_SLOTS - 1; s >= 0; s--) begin
      if (vector[s]) index = COMBINE_SLOT_W'(s);
    end
    return index;
  endfunction

  // Words in take order
  logic                                 word_full;
  logic                                 word_empty;
  logic            [  WORD_COUNT_W-1:0] word_count;
  brc_comb_word_t                       head;

  // Slot state
  brc_slot_state_e [ COMBINE_SLOTS-1:0] state;
  logic            [ COMBINE_SLOTS-1:0] reading;
  logic            [ COMBINE_SLOTS-1:0] free;
  logic            [ COMBINE_SLOTS-1:0] armed_match;
  logic            [ COMBINE_SLOTS-1:0] n_match;

  // Retention
  logic                                 retain;
  logic                                 retain_soft;
  logic            [COMBINE_SLOT_W-1:0] retain_slot;
  logic            [ COMBINE_SLOTS-1:0] alloc;
  fill_t                                fill_q;
  logic                                 fill_write;
  logic            [ COMBINE_SLOTS-1:0] fill_end;

  // Combine
  logic                                 any_match;
  logic            [COMBINE_SLOT_W-1:0] match_slot;
  logic            [ COMBINE_SLOTS-1:0] claim;
  logic                                 claim_hit;
  logic            [ COMBINE_SLOTS-1:0] read_end;

  // Slot RAMs
  logic            [ COMBINE_SLOTS-1:0] ram_we;
  logic            [ COMBINE_SLOTS-1:0] ram_re;
  logic            [ COMBINE_SLOTS-1:0] out_sel_q;
  brc_llr_row_t    [ COMBINE_SLOTS-1:0] ram_rdata;

  // Keep taken words until their verdicts, which come in take order
  brc_fifo #(
      .WIDTH($bits(brc_comb_word_t)),
      .DEPTH(WORDS_IN_FLIGHT)
  ) u_words (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (take_i),
      .data_i (word_i),
      .full_o (word_full),
      .pop_i  (verdict_valid_i),
      .data_o (head),
      .empty_o(word_empty),
      .count_o(word_count)
  );

  // Retain a failed word in the lowest slot free at the start of the cycle
  always_comb begin
    for (int s = 0; s < COMBINE_SLOTS; s++) begin
      free[s] = state[s] == SLOT_FREE;
    end
  end

  assign retain = verdict_valid_i && !verdict_i.ok && head.retain && (free != '0)
      && (verdict_i.reason != REASON_LENGTH) && (verdict_i.reason != REASON_PROFILE);
  assign retain_slot = lowest(free);
  assign retain_soft = SOFT_EN && (verdict_i.reason == REASON_NONE);

  always_comb begin
    alloc = '0;
    alloc[retain_slot] = retain;
  end

  // Follow pass-2 rows from the cycle after the verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else if (verdict_valid_i) begin
      fill_q.valid <= retain;
      fill_q.slot  <= retain_slot;
      fill_q.job   <= verdict_i.job;
    end else if (fill_write && p2_i.eop) begin
      fill_q.valid <= 1'b0;
    end
  end

  assign fill_write = p2_valid_i && fill_q.valid;

  always_comb begin
    ram_we = '0;
    fill_end = '0;
    ram_we[fill_q.slot] = fill_write;
    fill_end[fill_q.slot] = fill_write && p2_i.eop;
  end

  // Tell the scheduler which slot holds the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retain_valid_o <= 1'b0;
    end else begin
      retain_valid_o <= retain;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retain) begin
      retain_job_o  <= verdict_i.job;
      retain_slot_o <= retain_slot;
    end
  end

  // Match a taken word against the armed slots, lowest first
  assign any_match  = armed_match != '0;
  assign match_slot = lowest(armed_match);
  assign hit_o      = any_match && n_match[match_slot];
  assign claim_hit  = hit_o;

  always_comb begin
    claim = '0;
    claim[match_slot] = take_i && any_match;
  end

  // Count a length mismatch once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_o <= 1'b0;
    end else begin
      mismatch_o <= take_i && any_match && !hit_o;
    end
  end

  // Read the claimed slot, then the slot being read
  always_comb begin
    for (int s = 0; s < COMBINE_SLOTS; s++) begin
      ram_re[s] = rd_valid_i && (take_i ? (claim[s] && claim_hit) : reading[s]);
    end
  end

  assign read_end = done_i ? reading : '0;

  // Select the slot read in the last cycle. A slot RAM's output is only valid in the cycle after
  // its read, so the row reads as zero in any other cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_sel_q <= '0;
    end else begin
      out_sel_q <= ram_re;
    end
  end

  always_comb begin
    rd_data_o = '0;
    for (int s = 0; s < COMBINE_SLOTS; s++) begin
      if (out_sel_q[s]) rd_data_o = ram_rdata[s];
    end
  end

  for (genvar s = 0; s < COMBINE_SLOTS; s++) begin : g_slot
    logic             ram_en;
    logic [ROW_W-1:0] ram_addr;

    brc_combine_slot #(
        .INDEX(s)
    ) u_state (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .alloc_i          (alloc[s]),
        .alloc_word_i     (head),
        .alloc_soft_i     (retain_soft),
        .fill_end_i       (fill_end[s]),
        .admit_valid_i    (admit_valid_i),
        .admit_job_i      (admit_i.info.job),
        .admit_admitted_i (admit_i.admitted),
        .final_valid_i    (soft_final_valid_i),
        .final_job_i      (soft_final_job_i),
        .final_corrected_i(soft_final_corrected_i),
        .key_i            (word_i.key),
        .armed_match_o    (armed_match[s]),
        .n_match_o        (n_match[s]),
        .claim_i          (claim[s]),
        .claim_hit_i      (claim_hit),
        .read_end_i       (read_end[s]),
        .cmd_i            (cmd_i),
        .state_o          (state[s]),
        .reading_o        (reading[s]),
        .status_o         (status_o[s])
    );

    assign ram_en   = ram_we[s] || ram_re[s];
    assign ram_addr = ram_we[s] ? p2_i.row : rd_row_i;

    brc_ram_1rw #(
        .DEPTH(SLOT_ROWS),
        .WIDTH(ROW_BITS)
    ) u_rows (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .en_i   (ram_en),
        .we_i   (ram_we[s]),
        .addr_i (ram_addr),
        .wdata_i(p2_i.llr),
        .rdata_o(ram_rdata[s])
    );

    // Check slot RAM access
    `BRC_ASSERT(a_write_pending, ram_we[s] |-> state[s] == SLOT_PENDING, clk_i, rst_ni)
    `BRC_ASSERT(a_read_pending, ram_re[s] |-> (state[s] == SLOT_PENDING) || claim[s], clk_i, rst_ni)
    `BRC_ASSERT(a_one_access, !(ram_we[s] && ram_re[s]), clk_i, rst_ni)
  end

  // Unused fields
  logic unused_inputs;
  assign unused_inputs = ^{verdict_i.err_count, verdict_i.erasures, verdict_i.margin, p2_i.metric,
                           p2_i.sop, admit_i.info.rec, admit_i.info.n, admit_i.info.parity,
                           admit_i.info.rho, admit_i.info.points, admit_i.info.eta_job,
                           admit_i.info.rel_keep, admit_i.info.rel_fix, word_full, word_count};

  // Check word and verdict order
  `BRC_ASSERT(a_verdict_has_word, verdict_valid_i |-> !word_empty, clk_i, rst_ni)
  `BRC_ASSERT(a_verdict_job, verdict_valid_i |-> head.job == verdict_i.job, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_take_known, take_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_verdict_known, verdict_valid_i, clk_i, rst_ni)
  `BRC_ASSERT_KNOWN(a_p2_known, p2_valid_i, clk_i, rst_ni)

  // Check retention
  `BRC_ASSERT(a_alloc_onehot, $onehot0(alloc), clk_i, rst_ni)
  `BRC_ASSERT(a_alloc_free, retain |-> state[retain_slot] == SLOT_FREE, clk_i, rst_ni)
  `BRC_ASSERT(a_retain_message, retain_valid_o |-> $past(retain) && (retain_job_o == $past
                                (verdict_i.job)), clk_i, rst_ni)
  `BRC_ASSERT(a_fill_first_row, verdict_valid_i |=> p2_valid_i && p2_i.sop, clk_i, rst_ni)
  `BRC_ASSERT(a_fill_job, fill_write |-> p2_i.job == fill_q.job, clk_i, rst_ni)
  `BRC_ASSERT(a_fill_done_at_verdict, verdict_valid_i && fill_q.valid |-> fill_write && p2_i.eop,
              clk_i, rst_ni)

  // Check combine reads
  `BRC_ASSERT(a_claim_onehot, $onehot0(claim), clk_i, rst_ni)
  `BRC_ASSERT(a_reading_onehot, $onehot0(reading), clk_i, rst_ni)
  `BRC_ASSERT(a_read_slot, rd_valid_i |-> $onehot(ram_re), clk_i, rst_ni)
  `BRC_ASSERT(a_done_reading, done_i |-> reading != '0, clk_i, rst_ni)
  `BRC_ASSERT(a_claim_alloc, !(claim != '0 && retain && claim[retain_slot]), clk_i, rst_ni)

  `BRC_COVER(c_retain, retain, clk_i, rst_ni)
  `BRC_COVER(c_no_free_slot, verdict_valid_i && !verdict_i.ok && head.retain && (free == '0),
             clk_i, rst_ni)
  `BRC_COVER(c_combine, take_i && hit_o, clk_i, rst_ni)
  `BRC_COVER(c_mismatch, take_i && any_match && !hit_o, clk_i, rst_ni)
  `BRC_COVER(c_two_armed_match, take_i && !$onehot0(armed_match), clk_i, rst_ni)
  `BRC_COVER(c_read_and_fill, (ram_re != '0) && (ram_we != '0), clk_i, rst_ni)

endmodule : brc_combine
