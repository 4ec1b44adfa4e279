`verilator_config
// Push engine waivers
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/push_*.sv"
// The bucket level is read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/push/glc_push.v" -match "*'bucket'*"
// So are the throttle's charged and committed counts and the pushes in the tracker
lint_off -rule UNUSEDSIGNAL -file "*rtl/push/glc_push.v" -match "*'committed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/push/glc_push.v" -match "*'charged'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/push/glc_push.v" -match "*'flight'*"
