+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_thread_ctrl.sv
dv/tests/tb_thread_ctrl_reset.sv
