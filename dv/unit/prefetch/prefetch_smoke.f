+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_prefetch.sv
dv/unit/prefetch/tb_prefetch_smoke.sv
