[tasks]
reach_early reset reach
reach_fill reset reach
reach_snoop reset reach
reach_ack reset reach
line_one_way reset short bmc
line_pending reset tight bmc
mshr_one_line reset cut bmc
credits_out reset short bmc
credits_in reset short bmc
credits_limit reset short bmc
outcome reset unbounded
outcome_order reset unbounded
one_writer reset cut bmc
side_write reset short bmc
word_lock reset cut bmc
fill_spacing reset unbounded
fill_holds holds induction
fill_s0 reset short bmc
evict_reach start start_cover
evict_refill start start_cover
evict_one_writer start start_bmc bmc
evict_dirty start start_bmc bmc
evict_lines start start_bmc bmc
evict_credits start start_bmc bmc
reach_prefetch_pass pfstart pf_cover
reach_prefetch_miss pfstart pf_cover
reach_prefetch_giveback pfstart pf_cover
prefetch_rules pfstart pf_bmc bmc
side_room sidestart side_bmc bmc
side_room_full sidestart side_cover
prefetch_unit pfunit pfunit_prove
reach_prefetch_unit pfunit pfunit_cover

[options]
reach: mode cover
reach: vcd off
start_cover: mode cover
start_cover: vcd off
pf_cover: mode cover
pf_cover: vcd off
side_cover: mode cover
side_cover: vcd off
pfunit_cover: mode cover
pfunit_cover: vcd off
pfunit_prove: mode prove
bmc: mode bmc
unbounded: mode prove
induction: mode prove
multiclock off
reach_early: depth 9
reach_fill: depth 13
reach_snoop: depth 13
reach_ack: depth 17
short: depth 18
cut: depth 16
tight: depth 15
start_cover: depth 12
start_bmc: depth 14
induction: depth 20
pf_cover: depth 14
pf_bmc: depth 14
side_cover: depth 12
side_bmc: depth 14
pfunit_cover: depth 13
pfunit_prove: depth 4

[engines]
reach: smtbmc bitwuzla
start_cover: smtbmc bitwuzla
pf_cover: smtbmc bitwuzla
side_cover: smtbmc bitwuzla
pfunit_cover: smtbmc bitwuzla
pfunit_prove: smtbmc bitwuzla
bmc: abc bmc3
unbounded: abc pdr
induction: smtbmc bitwuzla

[script]
reach_early: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=8'h00 -D MKL1_REACH=16'h0091 --top mkl1_formal_top -f files.f
reach_fill: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_NARROW_TRAFFIC -D MKL1_PROPS=8'h00 -D MKL1_REACH=16'h0126 --top mkl1_formal_top -f files.f
reach_snoop: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_NARROW_TRAFFIC -D MKL1_NO_CORE -D MKL1_PROPS=8'h00 -D MKL1_REACH=16'h0040 --top mkl1_formal_top -f files.f
reach_ack: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_NARROW_TRAFFIC -D MKL1_ONE_LOADER -D MKL1_PROPS=8'h00 -D MKL1_REACH=16'h0008 --top mkl1_formal_top -f files.f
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
fill_spacing: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=32'h10000 --top mkl1_formal_top -f files.f
fill_holds: read_slang -D FORMAL -D MKL1_NO_SVA --top mkl1_formal_holds -f files.f
evict_reach: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_START=31 -D MKL1_REACH=16'h1e00 -D MKL1_PROPS=16'h0000 --top mkl1_formal_evict -f files.f
evict_refill: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_START=31 -D MKL1_REACH=16'h6000 -D MKL1_PROPS=16'h0000 --top mkl1_formal_evict -f files.f
evict_one_writer: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_START=31 -D MKL1_REACH=16'h0000 -D MKL1_PROPS=16'h0100 --top mkl1_formal_evict -f files.f
evict_dirty: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_START=31 -D MKL1_REACH=16'h0000 -D MKL1_PROPS=16'h0600 --top mkl1_formal_evict -f files.f
evict_lines: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_START=31 -D MKL1_REACH=16'h0000 -D MKL1_PROPS=16'h0007 --top mkl1_formal_evict -f files.f
evict_credits: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_START=31 -D MKL1_REACH=16'h0000 -D MKL1_PROPS=16'h0038 --top mkl1_formal_evict -f files.f
reach_prefetch_pass: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_CORE_AFTER_START -D MKL1_START=52 -D MKL1_REACH=32'h00030000 -D MKL1_PROPS=32'h00000000 --top mkl1_formal_prefetch -f files.f
reach_prefetch_miss: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_START=52 -D MKL1_REACH=32'h00040000 -D MKL1_PROPS=32'h00000000 --top mkl1_formal_prefetch -f files.f
reach_prefetch_giveback: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_CORE_AFTER_START -D MKL1_START=52 -D MKL1_REACH=32'h00080000 -D MKL1_PROPS=32'h00000000 --top mkl1_formal_prefetch -f files.f
prefetch_rules: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_START=52 -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00fe0000 --top mkl1_formal_prefetch -f files.f
side_room: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_START=34 -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00000000 -D MKL1_SIDE_PROPS=1'b1 -D MKL1_SIDE_REACH=1'b0 --top mkl1_formal_side -f files.f
prefetch_unit: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_UNIT_PROPS=16'h03ff -D MKL1_UNIT_REACH=16'h0000 --top mkl1_formal_prefetch_unit -f files.f
reach_prefetch_unit: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_UNIT_PROPS=16'h0000 -D MKL1_UNIT_REACH=16'h0fff --top mkl1_formal_prefetch_unit -f files.f
side_room_full: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_START=34 -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00000000 -D MKL1_SIDE_PROPS=1'b0 -D MKL1_SIDE_REACH=1'b1 --top mkl1_formal_side -f files.f
reset: prep -top mkl1_formal_top
start: prep -top mkl1_formal_evict
holds: prep -top mkl1_formal_holds
start: flatten
start: chformal -lower
start: select -set rules t:$assume
start: chformal -assume2assert @rules
start: sim -clock clk_i -n 31 -zinit -assert -q -w
start: chformal -assert2assume @rules
pfstart: prep -top mkl1_formal_prefetch
pfstart: flatten
pfstart: chformal -lower
pfstart: select -set rules t:$assume
pfstart: chformal -assume2assert @rules
pfstart: sim -clock clk_i -n 52 -zinit -assert -q -w
pfstart: chformal -assert2assume @rules
sidestart: prep -top mkl1_formal_side
sidestart: flatten
sidestart: chformal -lower
sidestart: select -set rules t:$assume
sidestart: chformal -assume2assert @rules
sidestart: sim -clock clk_i -n 34 -zinit -assert -q -w
sidestart: chformal -assert2assume @rules
pfunit: prep -top mkl1_formal_prefetch_unit

[files]
files.f
