rtl/sva/top_reset_sva.sv
