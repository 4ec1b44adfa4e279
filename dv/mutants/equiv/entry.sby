[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D GLC_PNR_SIZE glc_ht_entry.v glc_ht_entry_mut.v entry_miter.sv
prep -top entry_miter

[files]
glc_defines.vh
dir/glc_dir_defines.vh glc_dir_defines.vh
glc_ht_entry.v
glc_ht_entry_mut.v
entry_miter.sv
