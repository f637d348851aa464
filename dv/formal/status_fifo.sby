[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang agc_regs_status_fifo.v status_fifo_props.sv --top status_fifo_props
prep -top status_fifo_props

[files]
rtl/agc_defs.vh
rtl/agc_regs_status_fifo.v
dv/formal/status_fifo_props.sv
