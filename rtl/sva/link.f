rtl/sva/link_sva.sv
