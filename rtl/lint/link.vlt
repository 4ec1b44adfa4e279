`verilator_config
// The wake input and the standby idle timer belong to standby, which the link does not use yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/glc_link.v" -match "*phy_wake_in*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/glc_link.v" -match "*cfg_stby_idle*"
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/link_*.sv"
// The checker reads only the control fields that it checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/sva/link_sva.sv" -match "*tx_ctrl*"
