rtl/sva/rt_sva.sv
rtl/sva/rt_snoop_sva.sv
rtl/sva/rt_pick_sva.sv
rtl/sva/rt_pb_sva.sv
rtl/sva/rt_push_sva.sv
rtl/sva/rt_bank_sva.sv
rtl/sva/rt_skid_sva.sv
