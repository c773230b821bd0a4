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
  puts "signoff: corner $corner setup [format %.2f $setup] ps, hold [format %.2f $hold] ps"
}
close $handle
puts "signoff: figures written to $out_file"
