// Erasure decoder core testbench, V(x) driven

module tb_brc_era_core_vpoly;

  tb_brc_era_core #(.VPOLY_IN(1'b1)) bench ();

endmodule : tb_brc_era_core_vpoly
