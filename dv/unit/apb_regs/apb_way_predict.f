+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_apb_regs.sv
dv/unit/apb_regs/tb_apb_way_predict.sv
