// Netlist reset from unknown state

module tb_reset_x;
  import brc_pkg::*;

  localparam realtime HALF_PERIOD = 1.5ns;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 256;

  logic clk;
  logic rst_n;

  logic s_dec_tready;
  logic m_dec_tvalid;
  logic m_dec_tlast;
  logic s_enc_tready;
  logic m_enc_tvalid;
  logic m_enc_tlast;
  logic pready;
  logic pslverr;
  logic irq;

  int   errors;

  brc_top dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_dec_tvalid_i(1'b0),
      .s_dec_tready_o(s_dec_tready),
      .s_dec_tdata_i ('0),
      .s_dec_tuser_i ('0),
      .s_dec_tlast_i (1'b0),
      .m_dec_tvalid_o(m_dec_tvalid),
      .m_dec_tready_i(1'b1),
      .m_dec_tdata_o (),
      .m_dec_tuser_o (),
      .m_dec_tlast_o (m_dec_tlast),
      .s_enc_tvalid_i(1'b0),
      .s_enc_tready_o(s_enc_tready),
      .s_enc_tdata_i ('0),
      .s_enc_tuser_i ('0),
      .s_enc_tlast_i (1'b0),
      .m_enc_tvalid_o(m_enc_tvalid),
      .m_enc_tready_i(1'b1),
      .m_enc_tdata_o (),
      .m_enc_tuser_o (),
      .m_enc_tlast_o (m_enc_tlast),
      .psel_i        (1'b0),
      .penable_i     (1'b0),
      .pwrite_i      (1'b0),
      .paddr_i       ('0),
      .pwdata_i      ('0),
      .pstrb_i       ('0),
      .pprot_i       ('0),
      .prdata_o      (),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Report one control output that is not 0 or 1
  task automatic check_known(string name, logic value, int cycle);
    if ($isunknown(value)) begin
      if (errors < 20) $display("reset_x: cycle %0d after reset, %s is %b", cycle, name, value);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;

    // Hold reset with every register unknown
    $display("reset_x: reset held for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #(HALF_PERIOD / 2);
    rst_n = 1'b1;
    $display("reset_x: reset released, checking control outputs for %0d cycles", CHECK_CYCLES);

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("s_dec_tready_o", s_dec_tready, cycle);
      check_known("m_dec_tvalid_o", m_dec_tvalid, cycle);
      check_known("s_enc_tready_o", s_enc_tready, cycle);
      check_known("m_enc_tvalid_o", m_enc_tvalid, cycle);
      check_known("pready_o", pready, cycle);
      check_known("pslverr_o", pslverr, cycle);
      check_known("irq_o", irq, cycle);

      check_known("m_dec_tlast_o", m_dec_tlast, cycle);
      check_known("m_enc_tlast_o", m_enc_tlast, cycle);
    end

    if (errors == 0) begin
      $display("PASS reset_x: every control output known after reset");
    end else begin
      $error("reset_x: %0d unknown control output samples", errors);
    end
    $finish;
  end

endmodule : tb_reset_x
