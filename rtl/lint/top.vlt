`verilator_config
// The directory's idle output is for clock gating, which is not built
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/glc_top.v" -match "*dir_idle*"
// The push engine's idle output is for the power manager's clock gating, which is not built
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/glc_top.v" -match "*push_idle*"
