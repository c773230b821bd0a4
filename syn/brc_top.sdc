# Boracite-RS timing constraints (ASAP7, times in ps)

set clock_port clk_i
set reset_port rst_ni
set clock_period 3000
set clock_uncertainty 50

# Port budgets
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 0

create_clock -name clk_i -period $clock_period [get_ports $clock_port]
set_clock_uncertainty $clock_uncertainty [get_clocks clk_i]

# Measure every port delay from the clock edge at a register of the block, so
# that the registers outside are taken to see a tree of the block's own
# insertion delay at each corner. Once the clock is propagated, the timer
# takes the built tree's arrival at this pin, in repair and sign-off alike.
# The output flop of the reset synchronizer keeps its name through synthesis.
set reference_pin [get_pins -quiet {u_rst_sync.sync_q[1]$_DFF_PN0_/CLK}]
if {[llength $reference_pin] != 1} {
  error "brc_top.sdc: clock pin of the reset synchronizer output flop not found"
}

# Data ports
set_input_delay -max $input_delay_max -clock clk_i -reference_pin $reference_pin [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk_i -reference_pin $reference_pin [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk_i -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i -reference_pin $reference_pin [all_outputs]

# rst_ni reaches only the two-flop reset synchronizer, which retimes its release.
# The synchronized reset is timed by recovery and removal checks.
set_false_path -from [get_ports $reset_port]
