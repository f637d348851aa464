+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_golay_stage.v
rtl/agc_golay_corr.v
dv/checkers/agc_golay_corr_chk.sv
dv/unit/golay_corr/tb_golay_corr.sv
