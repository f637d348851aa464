[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang agc_denoise_index.v agc_denoise_gain.v agc_denoise_thresh.v agc_denoise_cir.v denoise_rank_props.sv -G MAX_LEN=2 -G STAGE1=0 --top denoise_rank_props
prep -top denoise_rank_props

[files]
rtl/agc_defs.vh
rtl/agc_denoise_index.v
rtl/agc_denoise_gain.v
rtl/agc_denoise_thresh.v
rtl/agc_denoise_cir.v
dv/formal/denoise_rank_props.sv
