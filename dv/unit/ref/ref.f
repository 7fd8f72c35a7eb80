rtl/mkl1_pkg.sv
dv/tb/mkl1_tb_api.sv
dv/ref/mkl1_ref_pkg.sv
dv/unit/ref/tb_ref_checker.sv
