+incdir+rtl
rtl/agc_timing_regress_fit.v
rtl/agc_timing_regress.v
dv/checkers/agc_timing_regress_chk.sv
dv/unit/timing_regress/tb_timing_regress.sv
