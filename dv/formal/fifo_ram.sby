[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang ram_1r1w_contract.v agc_fifo_ram.v fifo_ram_props.sv -G DEPTH_LOG2=5 --top fifo_ram_props
prep -top fifo_ram_props

[files]
dv/formal/ram_1r1w_contract.v
rtl/agc_fifo_ram.v
dv/formal/fifo_ram_props.sv
