[tasks]
reach
line_one_way mid bmc
line_pending cut bmc
mshr_one_line short bmc
credits_out short bmc
credits_in long bmc
credits_limit long bmc
outcome unbounded
outcome_order unbounded
one_writer short bmc
side_write short bmc
word_lock short bmc
fill_s0 short bmc
evict_reach evict
evict_one_writer evict_bmc bmc
evict_dirty evict_bmc bmc

[options]
reach: mode cover
reach: vcd off
evict_reach: mode cover
evict_reach: vcd off
bmc: mode bmc
unbounded: mode prove
multiclock off
reach: depth 18
short: depth 18
mid: depth 21
cut: depth 17
long: depth 28
evict_reach: depth 30
evict_bmc: depth 30

[engines]
reach: smtbmc yices
evict_reach: smtbmc yices
bmc: abc bmc3
unbounded: abc pdr

[script]
line_one_way: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h01 --top mkl1_formal_top -f files.f
line_pending: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h02 --top mkl1_formal_top -f files.f
mshr_one_line: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h04 --top mkl1_formal_top -f files.f
credits_out: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h08 --top mkl1_formal_top -f files.f
credits_in: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h10 --top mkl1_formal_top -f files.f
credits_limit: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h20 --top mkl1_formal_top -f files.f
outcome: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h40 --top mkl1_formal_top -f files.f
outcome_order: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h80 --top mkl1_formal_top -f files.f
one_writer: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=16'h100 --top mkl1_formal_top -f files.f
side_write: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=16'h0800 --top mkl1_formal_top -f files.f
word_lock: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=16'h9000 --top mkl1_formal_top -f files.f
fill_s0: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=16'h2000 --top mkl1_formal_top -f files.f
evict_reach: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PREAMBLE=24 -D MKL1_PROPS=16'h0000 --top mkl1_formal_top -f files.f
evict_one_writer: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PREAMBLE=24 -D MKL1_PROPS=16'h0100 --top mkl1_formal_top -f files.f
evict_dirty: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PREAMBLE=24 -D MKL1_PROPS=16'h0600 --top mkl1_formal_top -f files.f
reach: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h00 --top mkl1_formal_top -f files.f
prep -top mkl1_formal_top

[files]
files.f
