# Timing repair with a larger buffer allowance
# A unit's inputs have a minimum delay of 0.3 ns against the port clock, while
# its flops see the clock tree's insertion delay, so thousands of input paths
# need hold buffers. The resizer's default limit of 20 % of the instances
# stopped hold repair of kf_stats short of the margin.
rename repair_timing_helper kf_stock_repair_timing_helper
proc repair_timing_helper { args } {
  kf_set_port_latency
  kf_stock_repair_timing_helper {*}$args -max_buffer_percent 50
}

# Port clock latency from the built tree
# The first repair after clock tree synthesis sets it and writes the figures
# beside the reports. The SDC that the stage writes carries it to the later
# stages, so a later call finds the report and leaves the latency alone.
proc kf_set_port_latency { } {
  set report $::env(REPORTS_DIR)/pnr_clock_latency.txt
  if { [file exists $report] } {
    return
  }
  set_propagated_clock [get_clocks core_clk]
  report_clock_latency -clocks core_clk > $::env(REPORTS_DIR)/pnr_clock_tree.rpt

  # The minimum arrival at a clock pin is the fast corner's, the maximum the
  # slow corner's
  set sinks 0
  set fast_sum 0.0
  set slow_sum 0.0
  foreach pin [all_registers -clock_pins] {
    incr sinks
    set fast_sum [expr { $fast_sum + [get_property $pin arrival_min_rise] }]
    set slow_sum [expr { $slow_sum + [get_property $pin arrival_max_rise] }]
  }
  if { $sinks == 0 } {
    error "kf_set_port_latency: no register clock pin"
  }
  set fast [expr { $fast_sum / $sinks }]
  set slow [expr { $slow_sum / $sinks }]

  set_clock_latency -source $fast [get_clocks port_clk]
  set fh [open $report w]
  puts $fh [format "sinks %d fast_mean %.3f slow_mean %.3f port_clk_latency %.3f" \
    $sinks $fast $slow $fast]
  close $fh
}
