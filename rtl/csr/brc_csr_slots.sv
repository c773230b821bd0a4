// Combine slot registers

`include "brc_assert.svh"

module brc_csr_slots
  import brc_pkg::*;
  import brc_combine_pkg::*;
  import brc_csr_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1
) (
    input  logic                                 write_i,
    input  slot_addr_t                           addr_i,
    input  logic             [   APB_DATA_W-1:0] wdata_i,
    output logic             [   APB_DATA_W-1:0] rdata_o,
    input  brc_slot_status_t [COMBINE_SLOTS-1:0] slot_status_i,
    output brc_slot_cmd_t                        slot_cmd_o
);

  localparam logic [SLOT_REG_W-1:0] SREG_STATE = 2'd0;
  localparam logic [SLOT_REG_W-1:0] SREG_TAG = 2'd1;
  localparam logic [SLOT_REG_W-1:0] SREG_ARM = 2'd2;
  localparam logic [SLOT_REG_W-1:0] SREG_FREE = 2'd3;
  localparam int SLOT_PROFILE_LSB = 2;
  localparam int SLOT_STREAM_LSB = 4;
  localparam int SLOT_REFUSED = 31;
  localparam int ARM_STREAM_LSB = 16;

  if (COMBINE_EN) begin : g_slots
    brc_slot_status_t status;

    assign status = slot_status_i[addr_i.slot];

    // Read slot status
    always_comb begin
      rdata_o = '0;
      case (addr_i.index)
        SREG_STATE: begin
          rdata_o[1:0] = status.state;
          rdata_o[SLOT_PROFILE_LSB+:PROF_W] = status.profile_id;
          rdata_o[SLOT_STREAM_LSB+:STREAM_W] = status.stream;
          rdata_o[SLOT_REFUSED] = status.refused;
        end
        SREG_TAG: rdata_o[TAG_W-1:0] = status.tag;
        default:  rdata_o = '0;
      endcase
    end

    // Pass ARM and FREE writes on in the access phase
    always_comb begin
      slot_cmd_o.valid = write_i && ((addr_i.index == SREG_ARM) || (addr_i.index == SREG_FREE));
      slot_cmd_o.op = (addr_i.index == SREG_FREE) ? SLOT_CMD_FREE : SLOT_CMD_ARM;
      slot_cmd_o.slot = addr_i.slot;
      slot_cmd_o.stream = wdata_i[ARM_STREAM_LSB+:STREAM_W];
      slot_cmd_o.tag = wdata_i[TAG_W-1:0];
    end
  end else begin : g_no_slots
    logic unused_slots;

    assign rdata_o      = '0;
    assign slot_cmd_o   = '0;
    assign unused_slots = ^{slot_status_i, addr_i, write_i, wdata_i};
  end

  logic unused_fields;
  assign unused_fields = ^{addr_i.block, addr_i.byte_sel, wdata_i[APB_DATA_W-1:ARM_STREAM_LSB+STREAM_W]};

endmodule : brc_csr_slots
