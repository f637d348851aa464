[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang agc_fifo_flop.v agc_fifo_ram.v ram_1r1w_contract.v agc_fifo.v agc_fw_control.v fw_progress_props.sv --top fw_progress_props -G FEED_ROUNDS=2
prep -top fw_progress_props

[files]
rtl/agc_defs.vh
dv/formal/ram_1r1w_contract.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_fifo.v
rtl/agc_fw_control.v
dv/formal/fw_progress_props.sv
