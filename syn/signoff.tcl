# Routed block sign-off figures

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out_file $::env(BRC_SIGNOFF_FILE)
set block [ord::get_db_block]

# Use the extracted parasitics of the final stage
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "signoff: $spef is missing"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

# Count logic cells and macros
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP" && [$master getType] ne "ENDCAP"} {
    incr cells
  }
}

# Measure the die
set die [$block getDieArea]
set units [$block getDbUnitsPerMicron]
set die_width [expr {double([$die dx]) / $units}]
set die_height [expr {double([$die dy]) / $units}]

# Find signal nets without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    if {$unrouted < 10} {
      puts "signoff: unrouted net [$net getName]"
    }
    incr unrouted
  }
}

# Count the router's remaining violations
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts "signoff: $drc_file is missing"
  exit 1
}
set drc_handle [open $drc_file r]
set drc_count [regexp -all -line {^\s*violation type:} [read $drc_handle]]
close $drc_handle

# Check the final layout again, with what the router leaves uncounted
set check_file $::env(REPORTS_DIR)/6_check_drc.rpt
drt::check_drc -output_file $check_file
set check_handle [open $check_file r]
set check_count [regexp -all -line {^\s*violation type:} [read $check_handle]]
close $check_handle

# Measure the clock tree at each corner. The port delays are taken from the
# clock at the reference pin, so its arrival is the latency that the registers
# outside the block must see.
set reference_pin [get_pins {u_rst_sync.sync_q[1]$_DFF_PN0_/CLK}]
foreach corner $::env(CORNERS) {
  with_output_to_variable arrival_text { report_arrival -scene $corner $reference_pin }
  if {![regexp {\(clk_i \^\) r ([0-9.]+):([0-9.]+)} $arrival_text -> reference_early reference_late]} {
    puts "signoff: no clock arrival at the reference pin at $corner"
    exit 1
  }
  with_output_to_variable latency_text { report_clock_latency -corner $corner }
  if {![regexp -line {^\s*([0-9.]+)\s+([0-9.]+)\s+latency\s*$} $latency_text -> tree_min tree_max]} {
    puts "signoff: no clock latency at $corner"
    exit 1
  }
  set insertion($corner) [format "%.2f %.2f %.2f" $reference_late $tree_min $tree_max]
}

# Report the worst port paths at each corner
proc port_slack {corner delay args} {
  set paths [find_timing_paths -corner $corner -path_delay $delay {*}$args -group_path_count 1]
  if {[llength $paths] == 0} {
    puts "signoff: no port path $args at $corner"
    exit 1
  }
  set slack [get_property [lindex $paths 0] slack]
  foreach path [lrange $paths 1 end] {
    set slack [expr {min($slack, [get_property $path slack])}]
  }
  return $slack
}

set port_report $::env(REPORTS_DIR)/6_signoff_ports.rpt
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set port_ws($corner,$delay) [format "%.2f %.2f" \
      [port_slack $corner $delay -from $inputs] [port_slack $corner $delay -to $outputs]]
  }
}
with_output_to_variable port_text {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      report_checks -corner $corner -path_delay $delay -from $inputs -format full_clock_expanded
      report_checks -corner $corner -path_delay $delay -to $outputs -format full_clock_expanded
    }
  }
}
set port_handle [open $port_report w]
puts $port_handle $port_text
close $port_handle
puts "signoff: worst port paths written to $port_report"

# Write the figures
set handle [open $out_file w]
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle [format "die_um %.2f %.2f" $die_width $die_height]
puts $handle "unrouted_nets $unrouted"
puts $handle "drc_violations $drc_count"
puts $handle "final_drc_violations $check_count"
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $handle [format "setup_ws_ps_%s %.2f" $corner $setup]
  puts $handle [format "hold_ws_ps_%s %.2f" $corner $hold]
  puts $handle "clock_insertion_ps_$corner $insertion($corner)"
  puts $handle "port_setup_ws_ps_$corner $port_ws($corner,max)"
  puts $handle "port_hold_ws_ps_$corner $port_ws($corner,min)"
  puts "signoff: corner $corner setup [format %.2f $setup] ps, hold [format %.2f $hold] ps"
}
close $handle
puts "signoff: figures written to $out_file"
