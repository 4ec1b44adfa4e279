rtl/ht/glc_ht_entry.v
rtl/ht/glc_ht_pool.v
rtl/ht/glc_ht_lbuf.v
rtl/ht/glc_ht.v
