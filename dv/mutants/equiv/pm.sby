[options]
mode prove

[engines]
abc pdr

[script]
read -formal glc_pm.v glc_pm_mut.v pm_miter.sv
prep -top pm_miter

[files]
glc_pm.v
glc_pm_mut.v
pm_miter.sv
glc_defines.vh
