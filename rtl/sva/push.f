rtl/sva/push_sva.sv
