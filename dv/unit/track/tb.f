+incdir+rtl
rtl/agc_sincos_rom.v
rtl/agc_recip_seed_rom.v
rtl/agc_recip.v
rtl/agc_fw_track_ratio.v
rtl/agc_fw_track_factor.v
dv/checkers/agc_fw_track_factor_chk.sv
dv/unit/track/tb_track.sv
