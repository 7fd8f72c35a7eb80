+incdir+rtl
rtl/mkl1_pkg.sv
rtl/mkl1_fifo.sv
rtl/mkl1_link_tx.sv
rtl/mkl1_link_rx.sv
rtl/mkl1_coh_links.sv
rtl/mkl1_snoop_table.sv
rtl/mkl1_fill_evict.sv
rtl/mkl1_coherence.sv
dv/unit/coherence/tb_mkl1_coherence.sv
