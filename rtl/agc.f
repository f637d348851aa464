+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/agc_ram_1rw.v
rtl/agc_fifo.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_top.v
rtl/agc_input_cond.v
rtl/agc_golay_stage.v
rtl/agc_golay_corr.v
rtl/agc_sincos_rom.v
rtl/agc_nco.v
rtl/agc_derot_resamp.v
rtl/agc_regs_axil.v
rtl/agc_regs_status_fifo.v
rtl/agc_regs.v
rtl/agc_chan_est_recip.v
rtl/agc_chan_est_acc.v
rtl/agc_chan_est_stats.v
rtl/agc_chan_est.v
