`verilator_config
// Router waivers
// An injection lane always requests its own link, so its port field is never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtr/glc_rtr.v" -match "*req_to*"
// A link input requests through its port field, which is zero without a request
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtr/glc_rtr.v" -match "*req_valid*"
// Switch traversal replaces the old set and lookahead port, so those header bits are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtr/glc_rtr.v" -match "*'hdr'*"
// The input port reads only the VC, position and lookahead fields of the header
lint_off -rule UNUSEDSIGNAL -file "*rtl/rtr/glc_rtr_in.v" -match "*in_hdr*"
