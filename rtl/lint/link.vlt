`verilator_config
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/link_*.sv"
// The checker reads only the control fields that it checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/sva/link_sva.sv" -match "*tx_ctrl*"
// The settled flag of the standby controller is observed only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/link/glc_link.v" -match "*'stby_settled'*"
