[tasks]
age
credit_link
credit_ej
in_link
in_inject
cover_age
cover_credit
cover_in

# The input port runs with an 8-flit buffer (the formal size set), which
# still fills, shares its slots among several VCs and wraps its free list.
# The link output's counts run with a pool of 4 flits and 4-bit counts. The
# space test looks at most four flits ahead and a charge is at most two, so
# every reserve and pool flag still takes both values. The ejection lane runs
# at its own sizes.

[options]
age: mode prove
credit_link: mode prove
credit_link: depth 2
credit_ej: mode prove
credit_ej: depth 2
in_link: mode prove
in_link: depth 3
in_inject: mode prove
in_inject: depth 3
cover_age: mode cover
cover_age: depth 4
cover_credit: mode cover
cover_credit: depth 8
cover_in: mode cover
cover_in: depth 12
timeout 600

[engines]
age: abc pdr
credit_link: smtbmc bitwuzla
credit_ej: smtbmc bitwuzla
in_link: smtbmc bitwuzla
in_inject: smtbmc bitwuzla
cover_age: smtbmc yices
cover_credit: smtbmc yices
cover_in: smtbmc boolector

[script]
age: read_slang --top glc_rtr_age glc_rtr_age.v rtr_age_fv.sv
cover_age: read_slang --top glc_rtr_age glc_rtr_age.v rtr_age_fv.sv
credit_link: read_slang -D GLC_PNR_SIZE --top glc_rtr_credit -G RET_REG=1 -G POOL=4 -G CNT_W=4 glc_rtr_credit.v rtr_credit_fv.sv
cover_credit: read_slang -D GLC_PNR_SIZE --top glc_rtr_credit -G RET_REG=1 -G POOL=4 -G CNT_W=4 glc_rtr_credit.v rtr_credit_fv.sv
credit_ej: read_slang -D GLC_PNR_SIZE --top glc_rtr_credit -G RESERVE=4 -G RESERVE_DAT=8 -G POOL=0 -G CNT_W=4 glc_rtr_credit.v rtr_credit_fv.sv
in_link: read_slang --single-unit -D GLC_PNR_SIZE --top glc_rtr_in fv_size.vh glc_rtr_in.v glc_rtr_age.v stubs.sv rtr_in_fv.sv
cover_in: read_slang --single-unit -D GLC_PNR_SIZE --top glc_rtr_in fv_size.vh glc_rtr_in.v glc_rtr_age.v stubs.sv rtr_in_fv.sv
in_inject: read_slang --single-unit -D GLC_PNR_SIZE --top glc_rtr_in -G INJECT=1 -G LANE=1 fv_size.vh glc_rtr_in.v glc_rtr_age.v stubs.sv rtr_in_fv.sv
setundef -undriven -anyseq
age: prep -top glc_rtr_age
cover_age: prep -top glc_rtr_age
credit_link: prep -top glc_rtr_credit
cover_credit: prep -top glc_rtr_credit
credit_ej: prep -top glc_rtr_credit
in_link: prep -top glc_rtr_in
cover_in: prep -top glc_rtr_in
in_inject: prep -top glc_rtr_in
flatten
techmap -map +/techmap.v t:$shiftx
setundef -anyseq
delete -output
opt_clean

[files]
rtl/glc_defines.vh
rtl/rtr/glc_rtr_in.v
rtl/rtr/glc_rtr_age.v
rtl/rtr/glc_rtr_credit.v
dv/formal/fv_size.vh
dv/formal/stubs.sv
dv/formal/rtr_age_fv.sv
dv/formal/rtr_credit_fv.sv
dv/formal/rtr_in_fv.sv
