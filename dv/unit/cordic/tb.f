+incdir+rtl
rtl/agc_cordic.v
dv/unit/cordic/tb_cordic.sv
