[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang agc_fifo_flop.v agc_fifo_ram.v ram_1r1w_contract.v agc_fifo.v agc_fw_control.v fw_buffer_props.sv -G BUFFER=0 --top fw_buffer_props
prep -top fw_buffer_props

[files]
rtl/agc_defs.vh
dv/formal/ram_1r1w_contract.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_fifo.v
rtl/agc_fw_control.v
dv/formal/fw_buffer_props.sv
