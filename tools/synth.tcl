# Synthesis of one top for ASAP7

proc require_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth: $name is not set"
    exit 2
  }
  return $::env($name)
}

set top [require_env SYNTH_TOP]
set file_list [require_env SYNTH_FILE_LIST]
set sdc [require_env SYNTH_SDC]
set libs [require_env SYNTH_LIBS]
set out_dir [require_env SYNTH_OUT_DIR]
set params [expr {[info exists ::env(SYNTH_PARAMS)] ? $::env(SYNTH_PARAMS) : ""}]
set dont_use [expr {[info exists ::env(SYNTH_DONT_USE)] ? $::env(SYNTH_DONT_USE) : ""}]
set resets [expr {[info exists ::env(SYNTH_RESETS)] ? $::env(SYNTH_RESETS) : ""}]
set stages_dir [expr {[info exists ::env(SYNTH_STAGES_DIR)] ? $::env(SYNTH_STAGES_DIR) : ""}]

file mkdir $out_dir

# Read the file list
set includes {}
set sources {}
set list_handle [open $file_list r]
foreach line [split [read $list_handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {
        lappend includes $dir
      }
    }
  } elseif {[string match "-*" $line] || [string match "+*" $line]} {
    puts stderr "synth: unexpected option in $file_list: $line"
    exit 2
  } else {
    if {![file exists $line]} {
      puts stderr "synth: $line is listed in $file_list but does not exist"
      exit 2
    }
    lappend sources $line
  }
}
close $list_handle
puts "synth: $top from [llength $sources] files"

# Libraries and sources
foreach lib $libs {
  read_liberty $lib
}
if {$dont_use ne ""} {
  set_dont_use $dont_use
}

set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 1}]
set_design_rules -same_polarity

if {$resets ne ""} {
  set_reset_inputs $resets
}

set read_args [list -top $top]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources
link_design $top
read_sdc $sdc

# Build and write
puts "synth: synthesizing"
if {$stages_dir ne ""} {
  file mkdir $stages_dir
  synthesize -stages $stages_dir
} else {
  synthesize
}
write_netlist $out_dir/$top.v

# Reports
puts "synth: writing reports"
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_results > $out_dir/results.txt

set area ""
set area_handle [open $out_dir/area.txt r]
foreach line [split [read $area_handle] "\n"] {
  if {[regexp {^area\s+([0-9.eE+-]+)} $line -> value]} {
    set area $value
  }
}
close $area_handle
if {$area eq ""} {
  puts stderr "synth: no area in $out_dir/area.txt"
  exit 2
}
set slack [worst_slack -max]

set summary [open $out_dir/summary.txt w]
puts $summary "top $top"
puts $summary "parameters $params"
puts $summary "area_um2 $area"
puts $summary "worst_setup_slack_ps $slack"
close $summary
puts "synth: area $area um2, worst setup slack $slack ps"
