// Interpolator and root counter testbench, one interpolator

module tb_brc_interp_p1;

  tb_brc_interp #(.P(1)) bench ();

endmodule : tb_brc_interp_p1
