[options]
mode prove

[engines]
abc pdr

# The pipeline of the formal build without the prefetcher, every input free
[script]
read_slang -D FORMAL -D MKL1_NO_SVA --top mkl1_pipe -G EnablePrefetch=0 -G NumThreads=2 -G NumSets=2 -G NumWays=2 -G NumMshrs=2 -G SbDepth=2 -G MqDepth=2 -G NumWbb=1 -f design.f check.sv
prep -top mkl1_pipe
async2sync

[files]
design.f
check.sv
