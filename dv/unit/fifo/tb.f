+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_fifo.v
rtl/agc_fifo_flop.v
rtl/agc_fifo_ram.v
dv/checkers/agc_fifo_chk.sv
dv/checkers/agc_fifo_order_chk.sv
dv/unit/fifo/tb_fifo.sv
