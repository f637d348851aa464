[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang agc_fifo_flop.v fifo_flop_props.sv --top fifo_flop_props
prep -top fifo_flop_props

[files]
rtl/agc_fifo_flop.v
dv/formal/fifo_flop_props.sv
