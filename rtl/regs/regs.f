rtl/regs/glc_regs.v
