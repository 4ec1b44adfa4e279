`verilator_config
// Message layer waivers
// Ejected flits no longer need their destination, lookahead and reserved header bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/msg/glc_msg_ej_lane.v" -match "*in_header*"
