[tasks]
skip
consecutive

[options]
mode cover
depth 90

[engines]
smtbmc yices

[script]
skip: read_slang agc_cordic.v agc_cfo_sco_est.v lstf_wait_props.sv -G SKIP=1 --top lstf_wait_props
consecutive: read_slang agc_cordic.v agc_cfo_sco_est.v lstf_wait_props.sv -G SKIP=0 --top lstf_wait_props
prep -top lstf_wait_props
flatten
cutpoint w:dut.inverted_margin w:dut.angle
opt_clean

[files]
rtl/agc_defs.vh
rtl/agc_cordic.v
rtl/agc_cfo_sco_est.v
dv/formal/open/lstf_wait_props.sv
