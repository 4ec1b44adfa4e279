`verilator_config
// Register block waivers
// Protection attributes are accepted on every access and not checked
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/glc_regs.v" -match "*s_apb_pprot*"
// Write data bits outside the fields of a register are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/glc_regs.v" -match "*'write_ones'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/glc_regs.v" -match "*'merged'*"
// Unused bit positions of the event vector belong to unmapped counter words
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/glc_regs.v" -match "*'event_next'*"
// Checkers are named after their unit, not their module
lint_off -rule DECLFILENAME -file "*rtl/sva/regs_*"
