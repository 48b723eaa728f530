# Repair limits of the unit layouts

# Raise the buffer limit of repair_timing from 20 to 60 percent of the instances. A unit
# layout sees its reset and many data inputs straight from its ports, whose minimum delay
# carries no clock latency, so every flip-flop and macro input behind them needs hold
# buffers. gd_burst, with its macros spread around the die, needs more than the default
# allows.
rename repair_timing_helper gd_repair_timing_helper
proc repair_timing_helper { args } {
  gd_repair_timing_helper {*}$args -max_buffer_percent 60
}

# Give the legalization after each repair the displacement limit of detailed placement,
# because the hold buffers of gd_burst crowd the data pins of its macros. The flow drops
# DETAIL_PLACEMENT_ARGS after placement, so the limit comes from GD_MAX_DISPLACEMENT.
rename detailed_placement gd_detailed_placement
proc detailed_placement { args } {
  if {[lsearch -exact $args -max_displacement] < 0} {
    lappend args -max_displacement $::env(GD_MAX_DISPLACEMENT)
  }
  gd_detailed_placement {*}$args
}

# A unit that repairs and legalizes within the defaults gets the same result.
