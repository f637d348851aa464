[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang agc_frame_seq.v fs_descriptors_props.sv --top fs_descriptors_props
prep -top fs_descriptors_props

[files]
rtl/agc_defs.vh
rtl/agc_frame_seq.v
dv/formal/fs_descriptors_props.sv
