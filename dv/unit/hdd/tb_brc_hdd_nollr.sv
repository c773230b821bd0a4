// Hard decoder testbench without kept LLRs

module tb_brc_hdd_nollr;

  tb_brc_hdd #(.KEEP_LLR(1'b0)) u_tb ();

endmodule : tb_brc_hdd_nollr
