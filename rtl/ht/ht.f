rtl/ht/glc_ht_entry.v
rtl/ht/glc_ht_pool.v
rtl/ht/glc_ht_pick.v
rtl/ht/glc_ht_lbuf.v
rtl/ht/glc_ht_alloc.v
rtl/ht/glc_ht_free.v
rtl/ht/glc_ht_sched.v
rtl/ht/glc_ht_data.v
rtl/ht/glc_ht_inbound.v
rtl/ht/glc_ht_push.v
rtl/ht/glc_ht.v
