[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang ram_1r1w_contract.v agc_fifo_flop.v agc_fifo_ram.v agc_fifo.v agc_eq_output.v eq_output_props.sv --top eq_output_props
prep -top eq_output_props

[files]
rtl/agc_defs.vh
dv/formal/ram_1r1w_contract.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_fifo.v
rtl/agc_eq_output.v
dv/formal/eq_output_props.sv
