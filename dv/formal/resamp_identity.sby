[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ram_1r1w_contract.v agc_fifo_ram.v agc_resamp_buffer.v resamp_buffer_props.sv -G SAMPLES=0 -G TRACK=1 --top resamp_buffer_props
prep -top resamp_buffer_props

[files]
rtl/agc_defs.vh
dv/formal/ram_1r1w_contract.v
rtl/agc_fifo_ram.v
rtl/agc_resamp_buffer.v
dv/formal/resamp_buffer_props.sv
