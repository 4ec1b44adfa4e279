`verilator_config
// Socket port waivers
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/sp_*.sv"
// The skid register is the input stage with its second entry left unread
lint_off -rule PINCONNECTEMPTY -file "*rtl/sp/glc_sp_skid.v" -match "*spare_*"
// Only the RT's second entry on a lane takes part in a compare, by its line
lint_off -rule PINCONNECTEMPTY -file "*rtl/sp/glc_sp_lane.v" -match "*spare_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/sp/glc_sp_lane.v" -match "*rt_spare*"
