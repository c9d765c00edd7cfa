# Timing repair with a larger buffer allowance
# A unit's inputs have a minimum delay of 0.3 ns against an ideal clock, while
# its flops see the clock tree's insertion delay, so thousands of input paths
# need hold buffers. The resizer's default limit of 20 % of the instances
# stopped hold repair of kf_stats short of the margin.
rename repair_timing_helper kf_stock_repair_timing_helper
proc repair_timing_helper { args } {
  kf_stock_repair_timing_helper {*}$args -max_buffer_percent 50
}
