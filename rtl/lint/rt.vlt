`verilator_config
// Requester tracker waivers
// Checker files are named rtl/sva/<unit>_*.sv while their modules carry the glc_ prefix
lint_off -rule DECLFILENAME -file "*rtl/sva/rt_*.sv"
// Messages carry the home in the line address, so the own socket id is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*strap_socket_id*"
// Snoops wait on the socket's answer, not on the acceptance of m_snp
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*sp_rt_snp_done*"
// No message toward the requester tracker carries flags until push is built
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*msg_rt_*_flags*"
// At the layout size a tag is wider than the entry index, and the top bits are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt*.v" -match "*_tag*"
// The checkers read only the fields that they check
lint_off -rule UNUSEDSIGNAL -file "*rtl/sva/rt_*.sv"
// Read by the bound checker only
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*'bypass'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*'need_data'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*'hit_open'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt_push.v" -match "*'addr_flat'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*'link_valid'*"
// The flat picks of the snoop slots and the send pick need no staleness test
lint_off -rule PINCONNECTEMPTY -file "*rtl/rt/glc_rt_*.v" -match "*held*"
// Only the CompAck queue toward the homes has its second entry compared
lint_off -rule PINCONNECTEMPTY -file "*rtl/rt/glc_rt_*.v" -match "*spare_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt_ack_out.v" -match "*'spare'*"
// The second entry of a data input register is read for its WriteBack bank only
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt.v" -match "*'spare'*"
// The acknowledgement pick needs no check of its held winners, and the
// others read the bank bits of a held index only
lint_off -rule PINCONNECTEMPTY -file "*rtl/rt/glc_rt_*.v" -match "*group_*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/rt/glc_rt_ack_out.v" -match "*choice*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt_sock_out.v" -match "*_group_low*"
// A group pick that takes its winners at once has no late skip
lint_off -rule UNUSEDSIGNAL -file "*rtl/rt/glc_rt_group_pick.v" -match "*'skip'*"
