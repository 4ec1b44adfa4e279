[tasks]
prove
map
cover

[options]
prove: mode prove
prove: depth 3
map: mode prove
map: depth 5
cover: mode cover
cover: depth 8
timeout 600

[engines]
smtbmc yices

[script]
map: read_slang -D GLC_PNR_SIZE -D GLC_FV_MAP --top glc_regs glc_regs.v regs_fv.sv
~map: read_slang -D GLC_PNR_SIZE --top glc_regs glc_regs.v regs_fv.sv
setundef -undriven -anyseq
prep -top glc_regs
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
delete -output
opt_clean

[files]
rtl/glc_defines.vh
rtl/regs/glc_regs.v
dv/formal/regs_fv.sv
