[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D GLC_PNR_SIZE glc_clock_gate.v glc_dir_entry.v glc_dir.v glc_dir_mut.v ram_free.sv dir_miter.sv
setundef -undriven -anyseq
prep -top dir_miter

[files]
glc_defines.vh
dir/glc_dir_defines.vh glc_dir_defines.vh
glc_clock_gate.v
glc_dir_entry.v
glc_dir.v
glc_dir_mut.v
ram_free.sv
dir_miter.sv
