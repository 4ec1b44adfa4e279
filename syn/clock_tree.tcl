# Hold repair and clock latency after clock tree synthesis

# Hold repair past the flow's cap
# The port clock keeps its latency at both corners, while the tree takes
# only about half as long at BC, so a register that drives an output needs
# some 200 ps more delay there. The flow's own repair adds at most 20% more
# cells, which a unit with many such outputs needs more than.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
detailed_placement
check_placement

# Clock latency
# The figure of tree_insertion_delay in constraints.sdc is read from these
# reports, one per unit and corner.
set latency_path $::env(REPORTS_DIR)/4_clock_latency.rpt
close [open $latency_path w]
foreach corner $::env(CORNERS) {
  set latency_file [open $latency_path a]
  puts $latency_file "corner $corner"
  close $latency_file
  report_clock_latency -clock clk -corner $corner -digits 1 >> $latency_path
}
