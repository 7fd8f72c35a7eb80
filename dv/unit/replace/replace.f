+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_replace.sv
dv/unit/replace/tb_replace.sv
