rtl/rtr/glc_rtr_age.v
rtl/rtr/glc_rtr_credit.v
rtl/rtr/glc_rtr_in.v
rtl/rtr/glc_rtr.v
