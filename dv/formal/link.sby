[tasks]
prove
cover

# The proof runs at the layout size and closes by k-induction at depth 8.
# The covers run with an 8-flit replay buffer (the formal size set), so
# that a full buffer is reached in 14 cycles.

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc yices

[script]
prove: read_slang -D GLC_PNR_SIZE --top glc_link glc_link.v glc_link_rx.v glc_link_stby.v stubs.sv link_fv.sv
cover: read_slang --single-unit -D GLC_PNR_SIZE --top glc_link fv_size.vh glc_link.v glc_link_rx.v glc_link_stby.v stubs.sv link_fv.sv
setundef -undriven -anyseq
prep -top glc_link
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
delete -output
opt_clean

[files]
rtl/glc_defines.vh
rtl/link/glc_link.v
rtl/link/glc_link_rx.v
rtl/link/glc_link_stby.v
dv/formal/fv_size.vh
dv/formal/stubs.sv
dv/formal/link_fv.sv
