+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_miss_queue.sv
rtl/mkl1_mshr.sv
dv/unit/mshr/tb_mshr.sv
