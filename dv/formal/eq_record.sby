[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang ram_1r1w_contract.v agc_fifo_flop.v agc_fifo_ram.v agc_fifo.v agc_eq_db_table.v agc_eq_output.v agc_eq_record.v eq_record_props.sv --top eq_record_props
prep -top eq_record_props

[files]
rtl/agc_defs.vh
dv/formal/ram_1r1w_contract.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
rtl/agc_fifo.v
rtl/agc_eq_db_table.v
rtl/agc_eq_output.v
rtl/agc_eq_record.v
dv/formal/eq_record_props.sv
