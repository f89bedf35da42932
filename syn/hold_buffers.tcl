# Let hold repair insert buffers up to half the instance count, not the
# default fifth. At the slow corner a unit's clock tree is about twice the
# port latency of the constraints, so every input bit captured straight into a
# flop takes a chain of hold buffers, and a small unit with wide inputs runs
# out of the default allowance.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock {*}$args -max_buffer_percent 50
}
