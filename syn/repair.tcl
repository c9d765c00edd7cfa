# Timing repair with a larger buffer allowance, and a hold margin of its own
# after global route where a unit sets one
# A unit's inputs have a minimum delay of 0.12 ns against the port clock, while
# its flops see the clock tree's insertion delay, so thousands of input paths
# need hold buffers. The resizer's default limit of 20 % of the instances
# stopped hold repair of kf_stats short of the margin.
source $::env(KF_ROOT)/syn/port_latency.tcl

rename repair_timing_helper kf_stock_repair_timing_helper
proc repair_timing_helper { args } {
  # Port clock latency measured again in every repair, on the parasitics the
  # step has just estimated. The SDC that the step writes carries it on.
  if { [grt::have_routes] } {
    kf_set_port_latency global_route
    if { [info exists ::env(KF_GRT_HOLD_MARGIN)] } {
      set ::env(HOLD_SLACK_MARGIN) $::env(KF_GRT_HOLD_MARGIN)
    }
  } else {
    kf_set_port_latency placement
  }
  kf_stock_repair_timing_helper {*}$args -max_buffer_percent 50
}
