+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_thread_ctrl.sv
dv/unit/thread_ctrl/tb_thread_ctrl.sv
