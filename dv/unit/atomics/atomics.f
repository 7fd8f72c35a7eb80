+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_atomics.sv
dv/unit/atomics/tb_atomics.sv
