# Clock and port budgets of the bridge, used from synthesis to sign-off

set clock_period 2778
create_clock -name clk -period $clock_period [get_ports clk]

# Port clock
# In the whole top every port of a unit faces a register of a neighbouring
# unit, which sees the clock through the same tree as the unit's own
# registers. The port budgets are therefore timed from a virtual clock that
# arrives one tree insertion delay after the edge at clk, for the minimum and
# maximum delays of inputs and outputs alike. The top's one tree reaches no
# unit's registers sooner than that unit's own tree does, so the figure is
# the middle of the deepest unit tree, that of glc_rt (411 to 460 ps at the
# slow corner).
set tree_insertion_delay 440
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $tree_insertion_delay [get_clocks clk_ports]

# Port budgets
# The logic outside a port gets 30% of the period on either side. The fastest
# path outside still takes 56 ps into an input, and the receiving flop needs
# 28 ps of hold after the edge, hence the negative minimum output delay.
set io_max_delay [expr {0.3 * $clock_period}]
set input_min_delay 56
set output_min_delay -28

# The reset is left out here because it has no buffer tree before placement
# and would be timed as one net with a fan-out of every register. The layout
# adds the same budgets on rst_n once placement has buffered it, in the hook
# reset_timing.tcl.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay -clock clk_ports -max $io_max_delay $data_inputs
set_input_delay -clock clk_ports -min $input_min_delay $data_inputs
set_output_delay -clock clk_ports -max $io_max_delay [all_outputs]
set_output_delay -clock clk_ports -min $output_min_delay [all_outputs]
