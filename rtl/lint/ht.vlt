`verilator_config
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/ht_*.sv"
// The tracker sends memory-write and consult data on lane 0 only, so lane 1 ready and done are not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'sp_ht_dat_done'[1]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'sp_ht_dat_done_tag'[15:8]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_data.v" -match "*'ht_sp_dat_ready'[1]*"
// REQ messages to the home define no flags, and the home does not need SHARED in a snoop answer
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'msg_ht_req_flags'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'net_dat_flags'[0]*"
// The network input queues are read by their valid, not their count
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'net_*_count'*"
// Queue space is guaranteed by construction and checked by the bound checker, not used in logic
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_alloc.v" -match "*'victim_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_sched.v" -match "*'reply_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_sched.v" -match "*'con_order_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_data.v" -match "*'order_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'victim_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'dat_fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'beat_fifo_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'line_rd_data_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'beat_rd_data_valid'*"
// Pickers whose users take the index only
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_alloc.v" -match "*'free_slot_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_alloc.v" -match "*'slot_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_sched.v" -match "*'dir_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_inbound.v" -match "*'err_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_*.v" -match "*'*_unused'*"
// The bank gates read only the bank bits of the allocated entry
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'alloc_entry'*"
// Allocation, free and pool state observed only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'apply_tail'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'head_match'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'victim_first'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'alloc_head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'head_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'owed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'used'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht.v" -match "*'shared_used'*"
// Push report and disarm queues never fill, which the bound checker asserts
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_push.v" -match "*'queue_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_push.v" -match "*'queue_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_push.v" -match "*'kill_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_push.v" -match "*'kill_count'*"
// The directory issue takes the index of each bank's picker, its grant vector is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/ht/glc_ht_sched.v" -match "*'bank_grant_unused'*"
