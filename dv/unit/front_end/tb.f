+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_input_cond.v
rtl/agc_golay_stage.v
rtl/agc_golay_corr.v
rtl/agc_sincos_rom.v
rtl/agc_nco.v
rtl/agc_ram_1r1w.v
rtl/agc_resamp_prefilter.v
rtl/agc_fifo_ram.v
rtl/agc_resamp_buffer.v
rtl/agc_resamp_farrow.v
rtl/agc_derot_resamp.v
rtl/agc_detector.v
rtl/agc_cordic.v
rtl/agc_cfo_sco_est.v
rtl/agc_timing_regress_fit.v
rtl/agc_timing_regress.v
rtl/agc_frame_seq.v
rtl/agc_front_end.v
dv/checkers/agc_input_cond_chk.sv
dv/checkers/agc_golay_corr_chk.sv
dv/checkers/agc_derot_resamp_chk.sv
dv/checkers/agc_resamp_buffer_inv_chk.sv
dv/checkers/agc_detector_chk.sv
dv/checkers/agc_cfo_sco_est_chk.sv
dv/checkers/agc_frame_seq_chk.sv
dv/checkers/agc_front_end_chk.sv
dv/unit/front_end/tb_front_end.sv
