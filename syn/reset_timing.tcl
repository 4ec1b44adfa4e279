# Reset budgets after placement

# The numbers are those of the data inputs in constraints.sdc, on the same
# port clock. Placement has buffered rst_n by now, so its paths can be timed
# and repaired from clock tree synthesis on.
set reset_port [get_ports rst_n]
set reset_period [get_property [get_clocks clk_ports] period]
set_input_delay -clock clk_ports -max [expr {0.3 * $reset_period}] $reset_port
set_input_delay -clock clk_ports -min 56 $reset_port
