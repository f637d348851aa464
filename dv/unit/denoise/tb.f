+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_denoise_gain.v
rtl/agc_denoise_index.v
rtl/agc_denoise_thresh.v
rtl/agc_denoise_cir.v
rtl/agc_denoise.v
dv/checkers/agc_denoise_chk.sv
dv/checkers/agc_denoise_rank_chk.sv
dv/unit/denoise/tb_denoise.sv
