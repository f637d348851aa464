[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang agc_regs_axil.v axil_props.sv --top axil_props
prep -top axil_props

[files]
rtl/agc_defs.vh
rtl/agc_regs_axil.v
dv/formal/axil_props.sv
