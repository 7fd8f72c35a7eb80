+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_sram_sp.sv
rtl/mkl1_fifo.sv
rtl/mkl1_rst_sync.sv
rtl/mkl1_tag_array.sv
rtl/mkl1_data_array.sv
rtl/mkl1_line_state.sv
rtl/mkl1_way_predict.sv
rtl/mkl1_line_prefetched.sv
rtl/mkl1_replace.sv
rtl/mkl1_store_buffer.sv
rtl/mkl1_miss_queue.sv
rtl/mkl1_mshr.sv
rtl/mkl1_link_tx.sv
rtl/mkl1_link_rx.sv
rtl/mkl1_coh_links.sv
rtl/mkl1_coherence.sv
rtl/mkl1_fill_evict.sv
rtl/mkl1_atomics.sv
rtl/mkl1_thread_ctrl.sv
rtl/mkl1_prefetch.sv
rtl/mkl1_reconfig.sv
rtl/mkl1_err_status.sv
rtl/mkl1_apb_regs.sv
rtl/mkl1_pipe_arb.sv
rtl/mkl1_pipe_capture.sv
rtl/mkl1_pipe_rmw.sv
rtl/mkl1_pipe_s2_core.sv
rtl/mkl1_pipe_s2_pf.sv
rtl/mkl1_pipe_s2.sv
rtl/mkl1_pipe_s2_hazard.sv
rtl/mkl1_pipe_s1.sv
rtl/mkl1_pipe_s0.sv
rtl/mkl1_pipe.sv
rtl/mkl1_snoop_table.sv
rtl/mkl1_top.sv
