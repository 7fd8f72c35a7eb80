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

[options]
reach: mode cover
bmc: mode bmc
unbounded: mode prove
multiclock off
reach: depth 18
short: depth 18
mid: depth 21
cut: depth 17
long: depth 28

[engines]
reach: smtbmc yices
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
reach: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h00 --top mkl1_formal_top -f files.f
prep -top mkl1_formal_top

[files]
files.f
