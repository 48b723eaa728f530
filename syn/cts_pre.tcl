# Hold repair limit

# Raise the buffer limit of repair_timing from 20 to 60 percent of the instances. A unit
# layout sees its reset and many data inputs straight from its ports, whose minimum delay
# carries no clock latency, so every flip-flop and macro input behind them needs hold
# buffers. gd_burst, with its macros spread around the die, needs more than the default
# allows. A unit that repairs within the default gets the same result.
rename repair_timing_helper gd_repair_timing_helper
proc repair_timing_helper { args } {
  gd_repair_timing_helper {*}$args -max_buffer_percent 60
}
