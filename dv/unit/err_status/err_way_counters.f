+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_err_status.sv
dv/unit/err_status/tb_err_way_counters.sv
