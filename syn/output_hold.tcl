# Hold target of the outputs, for the repairs after the clock tree and after
# global routing

# The port clock is ideal. Where the extracted tree reaches a register sooner
# than the estimate did, a path from it to an output loses that time, while
# a path between two registers loses it at both ends. The repairs therefore
# aim the outputs GLC_OUTPUT_HOLD_MARGIN past the other ends, as a hold
# uncertainty on the port clock. It is taken off before the step writes its
# constraints, so sign-off sees the budgets of constraints.sdc alone.
proc glc_output_hold_aim {} {
  if {$::env(GLC_OUTPUT_HOLD_MARGIN) > 0} {
    set_clock_uncertainty -hold $::env(GLC_OUTPUT_HOLD_MARGIN) [get_clocks clk_ports]
  }
}

proc glc_output_hold_clear {} {
  if {$::env(GLC_OUTPUT_HOLD_MARGIN) > 0} {
    unset_clock_uncertainty -hold [get_clocks clk_ports]
  }
}
