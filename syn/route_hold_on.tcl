# Outputs aimed further by the repairs of global routing (output_hold.tcl)
source [file join [file dirname $::env(PRE_GLOBAL_ROUTE_TCL)] output_hold.tcl]
glc_output_hold_aim
