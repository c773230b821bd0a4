// Soft-decision engine testbench, two engines

module tb_brc_interp_p2;

  tb_brc_interp #(.P(2)) bench ();

endmodule : tb_brc_interp_p2
