rtl/sva/msg_credit_sva.sv
rtl/sva/msg_inj_sva.sv
rtl/sva/msg_ej_lane_sva.sv
rtl/sva/msg_ej_chan_sva.sv
