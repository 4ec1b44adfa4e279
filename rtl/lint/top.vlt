`verilator_config
// Push settings and the directory's arm output wait for the push engine, which is not built
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/glc_top.v" -match "*cfg_push_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/glc_top.v" -match "*cfg_throttle_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/glc_top.v" -match "*dir_push_arm_*"
