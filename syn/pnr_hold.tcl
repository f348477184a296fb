# Hold repair allowance

# Let hold repair insert more buffers than the resizer's default of 20 % of the instances.
# Every input port has a minimum delay of 20 ps against the ideal clock, but the clock reaches
# the flops and macros of a unit about 140 to 190 ps later at the fast corner, so each input bit
# needs a chain of buffers.
rename repair_timing_helper flow_repair_timing_helper
proc repair_timing_helper { args } {
  flow_repair_timing_helper {*}$args -max_buffer_percent 100
}
