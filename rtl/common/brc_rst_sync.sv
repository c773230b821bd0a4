// Reset synchronizer

`include "brc_assert.svh"

module brc_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  localparam int STAGES = 2;

  logic [STAGES-1:0] sync_q;

  // Assert at once, release after two edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // Release takes two clock edges
  `BRC_ASSERT(a_release_delay, $rose(rst_no) |-> $past(rst_ni, STAGES), clk_i, rst_ni)
  `BRC_ASSERT(a_reset_follows, !rst_ni |-> !rst_no, clk_i, 1'b1)

endmodule : brc_rst_sync
