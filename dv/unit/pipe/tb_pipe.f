+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_fifo.sv
rtl/mkl1_sram_sp.sv
rtl/mkl1_tag_array.sv
rtl/mkl1_data_array.sv
rtl/mkl1_line_state.sv
rtl/mkl1_way_predict.sv
rtl/mkl1_line_prefetched.sv
rtl/mkl1_pipe_arb.sv
rtl/mkl1_pipe_rmw.sv
rtl/mkl1_pipe_capture.sv
rtl/mkl1_pipe_s2_core.sv
rtl/mkl1_pipe_s2_pf.sv
rtl/mkl1_pipe_s2.sv
rtl/mkl1_pipe_s2_hazard.sv
rtl/mkl1_pipe_s1.sv
rtl/mkl1_pipe_s0.sv
rtl/mkl1_pipe.sv
dv/unit/pipe/tb_pipe.sv
