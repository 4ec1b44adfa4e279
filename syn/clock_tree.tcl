# Hold repair and clock latency after clock tree synthesis

# Outputs that share their net
# An output whose net also feeds cells inside the unit can only be padded in
# front of all of its loads. The hold repair counts that as taking setup
# slack and takes such buffers back, which left five outputs of glc_ht with
# no hold buffer at all. In the units that ask for it, each such output gets
# a buffer of its own first, so that the repair can pad the port alone.
if {$::env(GLC_OUTPUT_BUFFERS)} {
  set port_buffer BUFx2_ASAP7_75t_R
  set block [ord::get_db_block]
  set shared_outputs 0
  foreach port [all_outputs] {
    set net [[$block findBTerm [get_full_name $port]] getNet]
    if {$net eq "NULL"} {
      continue
    }
    set inner_loads 0
    foreach iterm [$net getITerms] {
      if {[$iterm isInputSignal]} {
        incr inner_loads
      }
    }
    if {$inner_loads > 0} {
      insert_buffer -buffer_cell $port_buffer -load_pins $port \
        -buffer_name port_hold -net_name port_hold
      incr shared_outputs
    }
  }
  puts "Gave $shared_outputs outputs that share their net a buffer of their own"
}

# Hold repair past the flow's cap
# The port clock keeps its latency at both corners, while the tree takes
# only about half as long at BC, so a register that drives an output needs
# some 200 ps more delay there. The flow's own repair adds at most 20% more
# cells, which a unit with many such outputs needs more than.
source [file join [file dirname $::env(POST_CTS_TCL)] output_hold.tcl]
glc_output_hold_aim
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100
glc_output_hold_clear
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
