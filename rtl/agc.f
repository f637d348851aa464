+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/agc_ram_1rw.v
rtl/agc_fifo.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_top.v
