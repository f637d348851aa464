[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang agc_frame_seq.v fs_progress_props.sv --top fs_progress_props
prep -top fs_progress_props

[files]
rtl/agc_defs.vh
rtl/agc_frame_seq.v
dv/formal/fs_progress_props.sv
