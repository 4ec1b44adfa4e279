rtl/sva/ht_entry_sva.sv
rtl/sva/ht_track_sva.sv
rtl/sva/ht_push_sva.sv
rtl/sva/ht_bank_sva.sv
rtl/sva/ht_sched_sva.sv
rtl/sva/ht_data_sva.sv
rtl/sva/ht_pool_sva.sv
rtl/sva/ht_pick_sva.sv
