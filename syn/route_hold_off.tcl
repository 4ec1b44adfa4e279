# Output hold target taken off before the constraints are written
source [file join [file dirname $::env(POST_GLOBAL_ROUTE_TCL)] output_hold.tcl]
glc_output_hold_clear
