rtl/sva/top_reset_sva.sv
rtl/sva/top_dat_sva.sv
