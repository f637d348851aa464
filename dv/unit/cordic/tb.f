+incdir+rtl
rtl/agc_cordic.v
dv/checkers/agc_cordic_chk.sv
dv/unit/cordic/tb_cordic.sv
