+incdir+dv/tests
dv/ref/mkl1_ref_pkg.sv
dv/tests/mkl1_tests_pkg.sv
dv/tests/mkl1_tag_flip.sv
