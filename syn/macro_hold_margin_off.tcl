# Hold margin removal at the RAM macro clock pins

# The extra margin only steers hold repair in global routing. Taken off before
# the constraints are written, it leaves the final checks at the SDC's own
# uncertainty.

set macro_clock_pins [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*"] \
  -filter "is_clock == 1"]
unset_clock_uncertainty -hold $macro_clock_pins

puts "macro_hold_margin_off: hold uncertainty of [llength $macro_clock_pins] macro clock pins back to the clock's"
