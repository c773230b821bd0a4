// Interpolator and root counter testbench, two interpolators

module tb_brc_interp_p2;

  tb_brc_interp #(.P(2)) bench ();

endmodule : tb_brc_interp_p2
