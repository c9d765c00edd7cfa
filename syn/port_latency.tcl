# Port clock latency from the unit's own clock tree

# Measure it on the same parasitics as the timing that uses it. port_clk is
# an ideal clock, so an error in the estimated tree moves every port check,
# and the estimates before routing make the tree slower than extraction does.
proc kf_set_port_latency { parasitics } {
  set_propagated_clock [get_clocks core_clk]
  report_clock_latency -clocks core_clk > $::env(REPORTS_DIR)/pnr_clock_tree_$parasitics.rpt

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
  set fh [open $::env(REPORTS_DIR)/pnr_clock_latency_$parasitics.txt w]
  puts $fh [format "sinks %d fast_mean %.3f slow_mean %.3f port_clk_latency %.3f" \
    $sinks $fast $slow $fast]
  close $fh
}
