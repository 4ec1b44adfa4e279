[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 48
timeout 600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D GLC_PNR_SIZE --top glc_link glc_link.v glc_link_rx.v glc_link_stby.v stubs.sv link_fv.sv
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
dv/formal/stubs.sv
dv/formal/link_fv.sv
