+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_miss_queue.sv
rtl/mkl1_mshr.sv
dv/cover/mkl1_cover_miss_queue.sv
dv/cover/mkl1_cover_mshr.sv
dv/unit/mshr/tb_mshr.sv
