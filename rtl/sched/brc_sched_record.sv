// Scheduler completion record

`include "brc_assert.svh"

module brc_sched_record
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int OBUF_SLOTS = 64,
    parameter bit SOFT_EN    = 1'b1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t time_i,

    // Allocation
    input logic                          take_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] take_slot_i,

    // Word end
    input logic                           end_valid_i,
    input logic  [$clog2(OBUF_SLOTS)-1:0] end_slot_i,
    input time_t                          end_time_i,

    // Hard verdict
    input logic                          verdict_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] verdict_slot_i,
    input logic [         ERASCNT_W-1:0] verdict_erasures_i,

    // End of a soft job
    input logic                                  soft_done_valid_i,
    input logic         [$clog2(OBUF_SLOTS)-1:0] soft_done_slot_i,
    input soft_engine_t                          soft_done_engine_i,
    input logic         [              TV_W-1:0] soft_done_tv_index_i,

    // Retained LLRs of a word
    input logic                          retain_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] retain_word_i,
    input logic [          RETAIN_W-1:0] retain_slot_i,

    // Word data of every slot
    input logic         [  STREAM_W-1:0] slot_stream_i   [OBUF_SLOTS],
    input logic         [     TAG_W-1:0] slot_tag_i      [OBUF_SLOTS],
    input brc_outcome_e                  slot_outcome_i  [OBUF_SLOTS],
    input brc_reason_e                   slot_reason_i   [OBUF_SLOTS],
    input logic         [  ERRCNT_W-1:0] slot_err_count_i[OBUF_SLOTS],
    input logic         [  MARGIN_W-1:0] slot_margin_i   [OBUF_SLOTS],
    input logic                          slot_combined_i [OBUF_SLOTS],
    input logic         [OBUF_SLOTS-1:0] slot_soft_i,
    input logic         [OBUF_SLOTS-1:0] slot_failed_i,

    // Slot freed after its last output beat
    input logic                          done_valid_i,
    input logic [$clog2(OBUF_SLOTS)-1:0] done_slot_i,

    // Completion
    output logic           record_valid_o,
    output brc_record_t    record_o,
    output brc_final_evt_t final_evt_o
);

  localparam int SLOT_W = $clog2(OBUF_SLOTS);
  localparam logic [LATENCY_W-1:0] LATENCY_MAX = '1;

  typedef logic [SLOT_W-1:0] slot_t;

  // Record fields that only the record reads
  time_t                           end_time_q          [OBUF_SLOTS];
  logic           [ ERASCNT_W-1:0] erasures_q          [OBUF_SLOTS];
  logic           [OBUF_SLOTS-1:0] retained_q;
  logic           [  RETAIN_W-1:0] retain_slot_q       [OBUF_SLOTS];
  logic           [      TV_W-1:0] done_tv_index;
  soft_engine_t                    done_engine;

  logic                            done_valid_q;
  logic                            done_failed_q;
  brc_record_t                     done_record_q;
  time_t                           done_end_time_q;
  logic                            record_valid_q;
  brc_record_t                     record_q;
  brc_final_evt_t                  final_evt_q;
  time_t                           done_age;
  brc_record_t                     done_record;
  brc_record_t                     record_d;
  logic                            done_soft_corrected;

  always_ff @(posedge clk_i) begin
    if (end_valid_i) begin
      end_time_q[end_slot_i] <= end_time_i;
    end
    if (verdict_valid_i) begin
      erasures_q[verdict_slot_i] <= verdict_erasures_i;
    end
  end

  // Chosen test vector of a soft-corrected word, and the engine of every soft job
  if (SOFT_EN) begin : g_tv_index
    logic         [TV_W-1:0] tv_index_q[OBUF_SLOTS];
    soft_engine_t            engine_q  [OBUF_SLOTS];

    always_ff @(posedge clk_i) begin
      if (verdict_valid_i) begin
        tv_index_q[verdict_slot_i] <= '0;
        engine_q[verdict_slot_i]   <= '0;
      end
      if (soft_done_valid_i) begin
        tv_index_q[soft_done_slot_i] <= soft_done_tv_index_i;
        engine_q[soft_done_slot_i]   <= soft_done_engine_i;
      end
    end

    assign done_tv_index = tv_index_q[done_slot_i];
    assign done_engine   = engine_q[done_slot_i];
  end else begin : g_no_tv_index
    assign done_tv_index = '0;
    assign done_engine   = '0;

    // No soft job ends in a hard-only build
    logic unused_soft_done;
    assign unused_soft_done = ^{soft_done_valid_i, soft_done_slot_i, soft_done_engine_i,
                                soft_done_tv_index_i};
  end

  // Keep the retained slot of each word for its record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retained_q <= '0;
    end else begin
      if (take_valid_i) begin
        retained_q[take_slot_i] <= 1'b0;
      end
      if (retain_valid_i) begin
        retained_q[retain_word_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (retain_valid_i) begin
      retain_slot_q[retain_word_i] <= retain_slot_i;
    end
  end

  // A soft correction frees the retained slot
  assign done_soft_corrected = slot_soft_i[done_slot_i]
                               && (slot_outcome_i[done_slot_i] == OUTCOME_CORRECTED);

  // Read the word data as the slot frees, one cycle ahead of the record. Nothing writes a
  // released word's entry, and an allocation rewrites it two edges later at the earliest.
  always_comb begin
    done_record = '0;
    done_record.stream = slot_stream_i[done_slot_i];
    done_record.tag = slot_tag_i[done_slot_i];
    done_record.outcome = slot_outcome_i[done_slot_i];
    done_record.reason = slot_reason_i[done_slot_i];
    done_record.path = '{
        combined: slot_combined_i[done_slot_i],
        soft_dec: slot_soft_i[done_slot_i]
    };
    done_record.tv_index = done_tv_index;
    done_record.soft_engine = done_engine;
    done_record.err_count = slot_err_count_i[done_slot_i];
    done_record.margin = slot_margin_i[done_slot_i];
    done_record.erasures = erasures_q[done_slot_i];
    if (retained_q[done_slot_i] && !done_soft_corrected) begin
      done_record.retained    = 1'b1;
      done_record.retain_slot = retain_slot_q[done_slot_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= 1'b0;
      done_failed_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid_i;
      if (done_valid_i) begin
        done_failed_q <= slot_failed_i[done_slot_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i) begin
      done_record_q   <= done_record;
      done_end_time_q <= end_time_q[done_slot_i];
    end
  end

  // Age at the slot free, one cycle back: now - end - 1 is now + ~end
  always_comb begin
    done_age = time_i + ~done_end_time_q;
    record_d = done_record_q;
    record_d.latency = (done_age > time_t'(LATENCY_MAX)) ? LATENCY_MAX : done_age[LATENCY_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
      final_evt_q    <= '0;
    end else begin
      record_valid_q    <= done_valid_q && done_failed_q;
      final_evt_q.valid <= done_valid_q;
      if (done_valid_q) begin
        final_evt_q.outcome <= done_record_q.outcome;
        final_evt_q.reason  <= done_record_q.reason;
        final_evt_q.path    <= done_record_q.path;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_q) begin
      record_q <= record_d;
    end
  end

  assign record_valid_o = record_valid_q;
  assign record_o       = record_q;
  assign final_evt_o    = final_evt_q;

  // Checks
  `BRC_ASSERT(a_record_final, !record_valid_o || final_evt_o.valid, clk_i, rst_ni)
  `BRC_ASSERT(
      a_record_retained,
      !record_valid_o || !record_o.retained || !record_o.path.soft_dec || (record_o.outcome != OUTCOME_CORRECTED),
      clk_i, rst_ni)

  // Records come only from words without a passing hard verdict, whose margin is zero. The proofs
  // leave this check out, because from an arbitrary start state nothing ties a kept margin to its
  // verdict.
`ifndef FORMAL
  `BRC_ASSERT(a_record_margin, !record_valid_o || (record_o.margin == '0), clk_i, rst_ni)
`endif

endmodule : brc_sched_record
