# Boracite-RS timing constraints (ASAP7, times in ps)

set clock_port clk_i
set reset_port rst_ni
set clock_period 3000
set clock_uncertainty 50

# Insertion delay of the clock tree at the fast corner (about 250; about 430 at
# the slow corner). A larger figure leaves the outputs short of hold time at the
# fast corner, because the tree there is shorter than the registers outside
# are assumed to see. Inputs take a little hold padding at the slow corner.
set clock_insertion 200

# Port budgets
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 0

create_clock -name clk_i -period $clock_period [get_ports $clock_port]
set_clock_uncertainty $clock_uncertainty [get_clocks clk_i]

# Give the flops the tree's delay before the tree is built. Once the clock is
# propagated, the built tree replaces this figure.
set_clock_latency $clock_insertion [get_clocks clk_i]

# Time the ports against the registers outside the block, which are clocked
# through a tree of the same insertion delay. Without it, the port delays are
# taken from the ideal edge, and hold repair pads every input path by the whole
# insertion delay, which leaves those paths short of setup time.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_io]
set_clock_uncertainty $clock_uncertainty [get_clocks clk_io]

# Data ports
set_input_delay -max $input_delay_max -clock clk_io [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk_io [all_inputs -no_clocks]
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]

# rst_ni reaches only the two-flop reset synchronizer, which retimes its release.
# The synchronized reset is timed by recovery and removal checks.
set_false_path -from [get_ports $reset_port]
