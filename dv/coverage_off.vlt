`verilator_config

// Count coverage in the design, not in the testbench around it. The counters of
// a large testbench module make one very long set-up routine that the C++
// compiler takes minutes over. The cover points of brc_tb_pkg.sv and of the
// formal harnesses stay counted.
coverage_off -file "dv/top/tb_brc_top.sv"
coverage_off -file "dv/top/*.svh"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/macros/*"
