// Decoder output stream

interface brc_dec_out_if
  import brc_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                       tvalid;
  logic                       tready;
  logic [      DEC_OUT_W-1:0] tdata;
  logic [DEC_OUT_TUSER_W-1:0] tuser;
  logic                       tlast;

  // AXI4-Stream hold rules on the block output
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("m_dec: tvalid unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tdata, tuser, tlast}
  ))
  else $error("m_dec: beat has unknown bits");

  a_valid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("m_dec: tvalid dropped before the beat was accepted");

  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ))
  else $error("m_dec: beat changed before it was accepted");

  // Invalid and erased lanes carry reliability 0, unless +no_rel_checks runs a release 1.0
  // design
  bit rel_checks;
  initial rel_checks = !$test$plusargs("no_rel_checks");

  brc_dec_out_tuser_t user;
  assign user = brc_dec_out_tuser_t'(tuser);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_rel_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !rel_checks)
        tvalid && (!user.lane_valid[lane] || user.lane_erased[lane]) |-> user.lane_rel[lane] == '0)
    else
      $error("m_dec: lane %0d invalid or erased with reliability %0d", lane, user.lane_rel[lane]);
  end

  // No transfer while the block is in reset
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tvalid)
  else $error("m_dec: tvalid high during reset");

endinterface : brc_dec_out_if
