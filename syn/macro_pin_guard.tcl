# Routing guard at the RAM macro pins

# The register-file macros have a pin on every third M4 track along one side
# edge. A vertical M5 wire routed along that edge leaves the pins no room for
# their vias, and the detailed router stops with hundreds of spacing faults
# there. An M5 obstruction on a band around the pin column makes each pin
# leave on M4 first and turn up outside the band. The band runs on past both
# ends of the column, because the clock pins sit at one end.

set guard_layer_name M5
set guard_band_um 0.6
set guard_end_um 1.0

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set guard_layer [$tech findLayer $guard_layer_name]
set band [expr {int($guard_band_um * [$block getDbUnitsPerMicron])}]
set band_end [expr {int($guard_end_um * [$block getDbUnitsPerMicron])}]
set guards 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Bound the signal pins of the macro
  set first 1
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL" || [$iterm getNet] eq "NULL"} {
      continue
    }
    set box [$iterm getBBox]
    if {$first} {
      lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] x0 y0 x1 y1
      set first 0
    } else {
      set x0 [expr {min($x0, [$box xMin])}]
      set y0 [expr {min($y0, [$box yMin])}]
      set x1 [expr {max($x1, [$box xMax])}]
      set y1 [expr {max($y1, [$box yMax])}]
    }
  }
  if {$first} {
    continue
  }

  odb::dbObstruction_create $block $guard_layer \
    [expr {$x0 - $band}] [expr {$y0 - $band_end}] [expr {$x1 + $band}] [expr {$y1 + $band_end}]
  incr guards
}

puts "macro_pin_guard: $guards $guard_layer_name obstructions of $guard_band_um um at macro pin columns"

# Ask hold repair for more margin at the macro clock pins. The guard makes the
# write-data wires leave the macros on M4 and detour, and after detailed
# routing that took up to 46 ps off hold paths that repair had already met.
# A pin's uncertainty replaces the clock's own, so it is the SDC's value plus
# the margin. The global-route hook after repair takes it off again.
set macro_hold_margin_ps 40

set sdc_file [file join [file dirname [info script]] brc_top.sdc]
set sdc_handle [open $sdc_file r]
if {![regexp -line {^set clock_uncertainty\s+([0-9.]+)} [read $sdc_handle] -> clock_uncertainty]} {
  error "macro_pin_guard: no clock_uncertainty in $sdc_file"
}
close $sdc_handle

set macro_clock_pins [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*"] \
  -filter "is_clock == 1"]
set_clock_uncertainty -hold [expr {$clock_uncertainty + $macro_hold_margin_ps}] $macro_clock_pins

puts "macro_pin_guard: hold uncertainty [expr {$clock_uncertainty + $macro_hold_margin_ps}] ps at [llength $macro_clock_pins] macro clock pins"
