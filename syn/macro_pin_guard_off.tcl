# Routing guard removal

# The guard bands only steer the router. Removed once routing is done, they
# leave nothing in the layout that a later check could count against the straps.

set guard_layer_name M5

set block [ord::get_db_block]
set removed 0
foreach obstruction [$block getObstructions] {
  if {[[[$obstruction getBBox] getTechLayer] getName] eq $guard_layer_name} {
    odb::dbObstruction_destroy $obstruction
    incr removed
  }
}

puts "macro_pin_guard_off: $removed $guard_layer_name obstructions removed"
