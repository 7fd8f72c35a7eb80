+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_store_buffer.sv
dv/unit/store_buffer/tb_store_buffer.sv
