[tasks]
prove
bucket
issue
cover

[options]
prove: mode prove
prove: depth 2
bucket: mode prove
issue: mode bmc
issue: depth 24
cover: mode cover
cover: depth 16
timeout 600

[engines]
prove: smtbmc bitwuzla
bucket: abc pdr
issue: smtbmc yices
cover: smtbmc yices

[script]
issue: read_slang -D GLC_PNR_SIZE -D GLC_FV_ISSUE --top glc_push glc_push.v glc_push_adapt.v glc_push_count.v push_fv.sv
bucket: read_slang -D GLC_PNR_SIZE -D GLC_FV_BUCKET --top glc_push glc_push.v glc_push_adapt.v glc_push_count.v push_fv.sv
prove: read_slang -D GLC_PNR_SIZE --top glc_push glc_push.v glc_push_adapt.v glc_push_count.v push_fv.sv
cover: read_slang -D GLC_PNR_SIZE --top glc_push glc_push.v glc_push_adapt.v glc_push_count.v push_fv.sv
setundef -undriven -anyseq
prep -top glc_push
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
delete -output
opt_clean

[files]
rtl/glc_defines.vh
rtl/push/glc_push.v
rtl/push/glc_push_adapt.v
rtl/push/glc_push_count.v
dv/formal/push_fv.sv
