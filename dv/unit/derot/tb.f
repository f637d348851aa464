+incdir+rtl
rtl/agc_sincos_rom.v
rtl/agc_nco.v
rtl/agc_derot_resamp.v
dv/checkers/agc_derot_resamp_chk.sv
dv/unit/derot/tb_derot.sv
