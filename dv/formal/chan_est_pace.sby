[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang ram_1r1w_contract.v agc_fifo_flop.v agc_fifo_ram.v agc_fifo.v agc_chan_est_recip.v agc_chan_est_acc.v agc_chan_est_stats.v agc_chan_est.v chan_est_pace_props.sv --top chan_est_pace_props
prep -top chan_est_pace_props
flatten
cutpoint w:dut.timing w:dut.cut_start w:dut.early_end w:dut.early_known w:dut.cef_fail w:dut.noise_done w:dut.u_acc.ram_rd_data
opt_clean

[files]
rtl/agc_defs.vh
dv/formal/ram_1r1w_contract.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_fifo.v
rtl/agc_chan_est_recip.v
rtl/agc_chan_est_acc.v
rtl/agc_chan_est_stats.v
rtl/agc_chan_est.v
dv/formal/chan_est_pace_props.sv
