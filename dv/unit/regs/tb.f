--timescale 1ns/1ps
+incdir+rtl
rtl/agc_ram_1r1w.v
rtl/macros/agc_macro_regfile.v
rtl/macros/fakeregfile_32x46.v
rtl/macros/fakeregfile_64x64.v
rtl/agc_regs_axil.v
rtl/agc_regs_status_fifo.v
rtl/agc_regs_fold.v
rtl/agc_fold_queue.v
rtl/agc_regs.v
dv/checkers/agc_regs_chk.sv
dv/checkers/agc_fold_queue_chk.sv
dv/checkers/agc_regs_axil_inv_chk.sv
dv/checkers/agc_fifo_order_chk.sv
dv/unit/regs/tb_regs.sv
