rtl/sva/pm_sva.sv
rtl/sva/pm_gate_sva.sv
