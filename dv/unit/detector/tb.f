+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_golay_stage.v
rtl/agc_golay_corr.v
rtl/agc_detector.v
dv/checkers/agc_detector_chk.sv
dv/unit/detector/tb_detector.sv
