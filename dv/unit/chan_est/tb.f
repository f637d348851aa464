+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_fifo.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_chan_est_recip.v
rtl/agc_sincos_rom.v
rtl/agc_recip_seed_rom.v
rtl/agc_recip.v
rtl/agc_chan_est_sincos.v
rtl/agc_chan_est_taps.v
rtl/agc_chan_est_align.v
rtl/agc_chan_est_acc.v
rtl/agc_chan_est_stats.v
rtl/agc_chan_est.v
dv/checkers/agc_fifo_chk.sv
dv/checkers/agc_chan_est_chk.sv
dv/unit/chan_est/tb_chan_est.sv
