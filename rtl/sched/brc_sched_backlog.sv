// Output backlog ahead of a stream

`include "brc_assert.svh"

module brc_sched_backlog
  import brc_pkg::*;
  import brc_soft_pkg::*;
#(
    parameter int QUERIES = 13
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic     [ STREAMS-1:0] before_i      [STREAMS],
    input  backlog_t                rem_i         [STREAMS],
    input  logic     [STREAM_W-1:0] query_stream_i[QUERIES],
    output backlog_t                backlog_o     [QUERIES],

    // Total of every stream, and its test against the limit
    input  backlog_t limit_i,
    output backlog_t total_o,
    output logic     fits_o
);

  // The first stage selects the row and adds each group of streams, the second adds the group
  // sums. No partial sum can exceed the total, so every sum keeps the width of backlog_t.
  localparam int GROUP = 8;
  localparam int GROUPS = STREAMS / GROUP;

  if (GROUPS * GROUP != STREAMS || (1 << $clog2(GROUPS)) != GROUPS) begin : g_bad_group
    $error("STREAMS must be a power-of-two multiple of %0d", GROUP);
  end

  if (GROUP > TREE_TERMS || GROUPS > TREE_TERMS || BACKLOG_W > TREE_W) begin : g_bad_tree
    $error("The backlog sums need at most %0d terms of %0d bits", TREE_TERMS, TREE_W);
  end

  // Add the beats of one group of streams, those of the streams in the mask only
  function automatic backlog_t group_sum(input logic [STREAMS-1:0] mask,
                                         input backlog_t rem[STREAMS], input int group);
    tree_term_t term[TREE_TERMS];
    for (int i = 0; i < TREE_TERMS; i++) begin
      term[i] = '0;
    end
    for (int i = 0; i < GROUP; i++) begin
      term[i] = mask[group*GROUP+i] ? tree_term_t'(rem[group*GROUP+i]) : '0;
    end
    return backlog_t'(add_tree(term));
  endfunction

  // Add the group sums
  function automatic backlog_t total_sum(input backlog_t group[GROUPS]);
    tree_term_t term[TREE_TERMS];
    for (int i = 0; i < TREE_TERMS; i++) begin
      term[i] = '0;
    end
    for (int g = 0; g < GROUPS; g++) begin
      term[g] = tree_term_t'(group[g]);
    end
    return backlog_t'(add_tree(term));
  endfunction

  // The sums are data and take no reset, to keep the area down
  backlog_t group_q  [QUERIES] [GROUPS];
  backlog_t backlog_q[QUERIES];

  for (genvar q = 0; q < QUERIES; q++) begin : g_query
    logic     [STREAMS-1:0] served_first;
    backlog_t               group_d      [GROUPS];
    backlog_t               backlog_d;

    assign served_first = before_i[query_stream_i[q]];

    // Mask and add each group, then the group sums
    always_comb begin
      for (int g = 0; g < GROUPS; g++) begin
        group_d[g] = group_sum(served_first, rem_i, g);
      end
      backlog_d = total_sum(group_q[q]);
    end

    always_ff @(posedge clk_i) begin
      group_q[q]   <= group_d;
      backlog_q[q] <= backlog_d;
    end
  end

  assign backlog_o = backlog_q;

  // Add every stream in the same two stages, so the total has the lag of the sums above. The
  // total drives control, so its registers are reset.
  backlog_t total_group_d[GROUPS];
  backlog_t total_group_q[GROUPS];
  backlog_t total_d;
  backlog_t total_q;
  logic     fits_q;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      total_group_d[g] = group_sum('1, rem_i, g);
    end
    total_d = total_sum(total_group_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int g = 0; g < GROUPS; g++) begin
        total_group_q[g] <= '0;
      end
      total_q <= '0;
    end else begin
      total_group_q <= total_group_d;
      total_q       <= total_d;
    end
  end

  // Compare against the limit a cycle later, to keep the compare off the adders
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fits_q <= 1'b1;
    end else begin
      fits_q <= (total_q <= limit_i);
    end
  end

  assign total_o = total_q;
  assign fits_o  = fits_q;

  // Check the inputs
  logic [STREAMS-1:0] diagonal;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      diagonal[s] = before_i[s][s];
    end
  end

  `BRC_ASSERT(a_not_before_self, diagonal == '0, clk_i, rst_ni)

  // Keep the total check out of the proofs, because an induction step can start from any
  // remaining beats
`ifndef FORMAL
  int total_rem;

  always_comb begin
    total_rem = 0;
    for (int t = 0; t < STREAMS; t++) begin
      total_rem += int'(rem_i[t]);
    end
  end

  `BRC_ASSERT(a_total_fits, total_rem < 2 ** BACKLOG_W, clk_i, rst_ni)
`endif

endmodule : brc_sched_backlog
