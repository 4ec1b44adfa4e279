[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang --top glc_pm glc_pm.v pm_fv.sv
setundef -undriven -anyseq
prep -top glc_pm
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
delete -output
opt_clean

[files]
rtl/glc_defines.vh
rtl/pm/glc_pm.v
dv/formal/pm_fv.sv
