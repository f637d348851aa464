[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang ram_1r1w_contract.v agc_denoise_index.v agc_denoise_gain.v agc_denoise_thresh.v agc_denoise_cir.v agc_denoise.v denoise_room_props.sv --top denoise_room_props
prep -top denoise_room_props

[files]
rtl/agc_defs.vh
dv/formal/ram_1r1w_contract.v
rtl/agc_denoise_index.v
rtl/agc_denoise_gain.v
rtl/agc_denoise_thresh.v
rtl/agc_denoise_cir.v
rtl/agc_denoise.v
dv/formal/denoise_room_props.sv
