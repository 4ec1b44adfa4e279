`verilator_config
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/dir_*.sv"
