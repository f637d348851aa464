+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_sincos_rom.v
rtl/agc_nco.v
rtl/agc_resamp_prefilter.v
rtl/agc_fifo_ram.v
rtl/agc_resamp_buffer.v
rtl/agc_resamp_farrow.v
rtl/agc_derot_resamp.v
dv/checkers/agc_derot_resamp_chk.sv
dv/checkers/agc_resamp_buffer_inv_chk.sv
dv/unit/derot/tb_derot.sv
