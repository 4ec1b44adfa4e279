[tasks]
prove
bucket
issue
cover

# Every task runs with four slots (the formal size set). The slot, issue
# and expiry-order properties are over pairs and triples of slots, which
# four slots hold, and the throttle bucket does not depend on the slot count.
# The throttle proof takes the issue properties along, because its committed
# count needs the slot under issue to be valid. k-induction closes at depth
# 2, and at depth 3 with the issue order.

[options]
prove: mode prove
prove: depth 2
bucket: mode prove
bucket: depth 3
issue: mode prove
issue: depth 3
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc yices

[script]
issue: read_slang --single-unit -D GLC_PNR_SIZE -D GLC_FV_ISSUE --top glc_push fv_size.vh glc_push.v glc_push_adapt.v glc_push_count.v stubs.sv push_fv.sv
bucket: read_slang --single-unit -D GLC_PNR_SIZE -D GLC_FV_BUCKET -D GLC_FV_ISSUE --top glc_push fv_size.vh glc_push.v glc_push_adapt.v glc_push_count.v stubs.sv push_fv.sv
prove: read_slang --single-unit -D GLC_PNR_SIZE --top glc_push fv_size.vh glc_push.v glc_push_adapt.v glc_push_count.v stubs.sv push_fv.sv
cover: read_slang --single-unit -D GLC_PNR_SIZE --top glc_push fv_size.vh glc_push.v glc_push_adapt.v glc_push_count.v stubs.sv push_fv.sv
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
dv/formal/fv_size.vh
dv/formal/stubs.sv
dv/formal/push_fv.sv
