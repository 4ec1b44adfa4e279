[tasks]
prove
cover

# Both tasks run with 16 home and 16 requester tracker entries (the formal
# size set). The reserves of up to 15 entries each and a shared pool of up
# to 511 then together exceed the entries, so the free-entry rule still binds.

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
read_slang --single-unit -D GLC_PNR_SIZE --top glc_ht_pool fv_size.vh glc_ht_pool.v glc_arb_rr.v ht_pool_fv.sv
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
dv/formal/fv_size.vh
dv/formal/ht_pool_fv.sv
