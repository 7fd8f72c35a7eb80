-f rtl/mkl1.f
dv/tb/mkl1_tb_api.sv
dv/tb/mkl1_tb_pkg.sv
dv/tb/mkl1_tb_backdoor.sv
dv/tb/mkl1_pf_pkg.sv
dv/cover/mkl1_cover_reach.sv
-f dv/tests/tests.f
dv/tb/mkl1_perf_pkg.sv
dv/tb/mkl1_snoop_stress_pkg.sv
dv/tb/mkl1_port_sva.sv
dv/tb/mkl1_tb.sv
formal/mkl1_props.sv
formal/mkl1_props_bind.sv
-f dv/cover/mkl1_cover.f
