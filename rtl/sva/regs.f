rtl/sva/regs_apb_sva.sv
