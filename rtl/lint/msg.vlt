`verilator_config
// Message layer waivers
// Ejected flits no longer need their destination, lookahead and reserved header bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/msg/glc_msg_ej_lane.v" -match "*in_header*"
// Checkers are named after their unit, not their module, and look at parts of wide buses
lint_off -rule DECLFILENAME -file "*rtl/sva/msg_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sva/msg_*"
