dv/cover/mkl1_cover_top.sv
dv/cover/mkl1_cover_pipe.sv
dv/cover/mkl1_cover_pipe_arb.sv
dv/cover/mkl1_cover_pipe_s2.sv
dv/cover/mkl1_cover_pipe_rmw.sv
dv/cover/mkl1_cover_thread_ctrl.sv
dv/cover/mkl1_cover_miss_queue.sv
dv/cover/mkl1_cover_mshr.sv
dv/cover/mkl1_cover_coh_links.sv
dv/cover/mkl1_cover_snoop_table.sv
dv/cover/mkl1_cover_fill_evict.sv
dv/cover/mkl1_cover_reconfig.sv
dv/cover/mkl1_cover_prefetch.sv
dv/cover/mkl1_cover_way_predict.sv
