[tasks]
n4
n8

[options]
mode prove

[engines]
abc pdr

[script]
read -formal glc_rtr_age.v glc_rtr_age_mut.v age_miter.sv
n4: chparam -set N 4 age_miter
n8: chparam -set N 8 age_miter
prep -top age_miter

[files]
glc_rtr_age.v
glc_rtr_age_mut.v
age_miter.sv
