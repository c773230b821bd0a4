// Decoder input stream

interface brc_dec_in_if
  import brc_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                   tvalid;
  logic                   tready;
  logic [   DEC_IN_W-1:0] tdata;
  logic [DEC_TUSER_W-1:0] tuser;
  logic                   tlast;

  // Hold rules for the testbench driver
  property p_hold;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
        tdata
    ) && $stable(
        tuser
    ) && $stable(
        tlast
    );
  endproperty
  a_hold :
  assert property (p_hold)
  else $error("s_dec: driver changed a beat that was not accepted");

  // No transfer while the block is in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("s_dec: tready high during reset");

endinterface : brc_dec_in_if
