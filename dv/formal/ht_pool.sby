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
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D GLC_PNR_SIZE --top glc_ht_pool glc_ht_pool.v glc_arb_rr.v ht_pool_fv.sv
setundef -undriven -anyseq
prep -top glc_ht_pool
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
delete -output
opt_clean

[files]
rtl/glc_defines.vh
rtl/ht/glc_ht_pool.v
rtl/common/glc_arb_rr.v
dv/formal/ht_pool_fv.sv
