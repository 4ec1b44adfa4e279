rtl/sva/rtr_in_sva.sv
rtl/sva/rtr_credit_sva.sv
rtl/sva/rtr_sva.sv
rtl/sva/rtr_age_sva.sv
