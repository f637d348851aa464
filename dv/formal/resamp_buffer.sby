[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang agc_ram_1r1w.v agc_fifo_ram.v agc_resamp_buffer.v resamp_buffer_props.sv -G SAMPLES=0 --top resamp_buffer_props
prep -top resamp_buffer_props

[files]
rtl/agc_defs.vh
rtl/agc_ram_1r1w.v
rtl/agc_fifo_ram.v
rtl/agc_resamp_buffer.v
dv/formal/resamp_buffer_props.sv
