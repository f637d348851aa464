+incdir+rtl
rtl/agc_input_cond.v
dv/checkers/agc_input_cond_chk.sv
dv/unit/input_cond/tb_input_cond.sv
