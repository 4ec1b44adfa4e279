`verilator_config
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/ht_*.sv"
// The tracker sends memory-write and consult data on lane 0 only, so lane 1 ready and done are not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'ht_sp_dat_ready'[1]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'sp_ht_dat_done'[1]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'sp_ht_dat_done_tag'[15:8]*"
// REQ and DAT messages to the home define no flags, and RSP flag bit 2 is not assigned
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'msg_ht_req_flags'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'msg_ht_dat_flags'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'msg_ht_rsp_flags'[2]*"
// Push cancel is only meaningful once the push engine feeds the tracker
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'dir_ht_rsp_cancel'*"
// Queue space is guaranteed by construction and checked by the bound checker, not used in logic
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'victim_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'victim_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'dat_fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'beat_fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'order_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'con_order_count'*"
// Pool counters are observed only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'owed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'used'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'shared_used'*"
