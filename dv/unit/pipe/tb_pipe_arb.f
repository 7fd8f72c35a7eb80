+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_pipe_arb.sv
dv/unit/pipe/tb_pipe_arb.sv
