[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D MKL1_NO_SVA --top {top} mkl1_pkg.sv {top}.sv check.sv
prep -top {top}
async2sync

[files]
mkl1_pkg.sv
mkl1_assert.svh
{top}.sv
check.sv
