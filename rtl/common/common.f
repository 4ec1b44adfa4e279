rtl/common/glc_fifo.v
rtl/common/glc_arb_rr.v
rtl/common/glc_crc32.v
rtl/common/glc_clock_gate.v
rtl/common/glc_bank_gate.v
rtl/common/glc_trk_tick.v
rtl/common/glc_ram_1rw.v
rtl/common/glc_ram_1r1w.v
