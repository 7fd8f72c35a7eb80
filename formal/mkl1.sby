[tasks]
reach_early reset reach
reach_fill reset reach
reach_snoop reset reach
reach_ack reset reach
line_one_way reset second_fill bmc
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
evict_reach start evstart start_cover
evict_refill start evstart start_cover
evict_one_writer start evstart start_bmc bmc
evict_dirty start evstart start_bmc bmc
evict_lines start evstart start_bmc bmc
evict_credits start evstart start_bmc bmc
reach_prefetch_pass start pfstart pf_cover
reach_prefetch_miss start pfstart pf_cover
reach_prefetch_giveback start pfstart pf_cover
prefetch_rules start pfstart pf_bmc bmc
side_room start sidestart side_bmc bmc
side_room_full start sidestart side_cover
evict_aged start evstart aged_bmc bmc
evict_aged_reach start evstart aged_cover
way_read reset wayread bmc
evict_way_read start evstart start_bmc bmc
reach_way_skip start evstart start_cover
prefetch_unit pfunit pfunit_prove
reach_prefetch_unit pfunit pfunit_cover
arb_core_share arb arb_prove
arb_core_quarter arb arb_prove
reach_arb_low_run arb arb_cover
arb_evict_bound arb arb_prove
reach_arb_evict_wait arb arb_cover
arb_snoop_lookup arb arb_prove
arb_snoop_bound arb arb_prove
arb_snoop_total arb arb_prove
reach_arb_snoop_wait arb snoop_cover

[options]
reach: mode cover
reach: vcd off
start_cover: mode cover
start_cover: vcd off
pf_cover: mode cover
pf_cover: vcd off
side_cover: mode cover
side_cover: vcd off
aged_cover: mode cover
aged_cover: vcd off
pfunit_cover: mode cover
pfunit_cover: vcd off
pfunit_prove: mode prove
arb_prove: mode prove
arb_cover: mode cover
arb_cover: vcd off
snoop_cover: mode cover
snoop_cover: vcd off
bmc: mode bmc
unbounded: mode prove
induction: mode prove
multiclock off
reach_early: depth 9
reach_fill: depth 13
reach_snoop: depth 13
reach_ack: depth 17
short: depth 18
second_fill: depth 19
cut: depth 16
tight: depth 15
start_cover: depth 12
start_bmc: depth 14
induction: depth 20
pf_cover: depth 14
pf_bmc: depth 14
side_cover: depth 12
side_bmc: depth 14
aged_cover: depth 16
aged_bmc: depth 16
pfunit_cover: depth 13
pfunit_prove: depth 4
arb_cover: depth 12
snoop_cover: depth 20
wayread: depth 19

[engines]
reach: smtbmc bitwuzla
start_cover: smtbmc bitwuzla
pf_cover: smtbmc bitwuzla
side_cover: smtbmc bitwuzla
aged_cover: smtbmc boolector
pfunit_cover: smtbmc bitwuzla
pfunit_prove: smtbmc bitwuzla
arb_prove: abc pdr
arb_cover: smtbmc bitwuzla
snoop_cover: smtbmc bitwuzla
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
evict_reach: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_REACH=32'h00001e00 -D MKL1_PROPS=32'h00000000 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
evict_refill: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_REACH=32'h00006000 -D MKL1_PROPS=32'h00000000 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
evict_one_writer: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00000100 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
evict_dirty: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00000600 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
evict_lines: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00000007 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
evict_credits: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00000038 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
reach_prefetch_pass: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_CORE_AFTER_START -D MKL1_NO_SNOOP_AFTER_START -D MKL1_REACH=32'h00030000 -D MKL1_PROPS=32'h00000000 -G Start=mkl1_formal_pkg::StartStream --top mkl1_formal_start -f files.f
reach_prefetch_miss: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_NO_SNOOP_AFTER_START -D MKL1_REACH=32'h00040000 -D MKL1_PROPS=32'h00000000 -G Start=mkl1_formal_pkg::StartStream --top mkl1_formal_start -f files.f
reach_prefetch_giveback: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_CORE_AFTER_START -D MKL1_NO_SNOOP_AFTER_START -D MKL1_REACH=32'h00080000 -D MKL1_PROPS=32'h00000000 -G Start=mkl1_formal_pkg::StartStream --top mkl1_formal_start -f files.f
prefetch_rules: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h00fe0000 -G Start=mkl1_formal_pkg::StartStream --top mkl1_formal_start -f files.f
side_room: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h02000000 -G Start=mkl1_formal_pkg::StartSide --top mkl1_formal_start -f files.f
side_room_full: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00300000 -D MKL1_PROPS=32'h00000000 -G Start=mkl1_formal_pkg::StartSide --top mkl1_formal_start -f files.f
evict_aged: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h01000000 -G PrefetchAge=2 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
evict_aged_reach: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_CORE_AFTER_START -D MKL1_NO_SNOOP_AFTER_START -D MKL1_REACH=32'h00800000 -D MKL1_PROPS=32'h00000000 -G PrefetchAge=2 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
way_read: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_PROPS=32'h04000000 --top mkl1_formal_top -f files.f
evict_way_read: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_REACH=32'h00000000 -D MKL1_PROPS=32'h04000000 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
reach_way_skip: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_QUIET_AFTER_START -D MKL1_CORE_AFTER_START -D MKL1_NO_SNOOP_AFTER_START -D MKL1_REACH=32'h01000000 -D MKL1_PROPS=32'h00000000 -G Start=mkl1_formal_pkg::StartEviction --top mkl1_formal_start -f files.f
prefetch_unit: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_UNIT_PROPS=16'h03ff -D MKL1_UNIT_REACH=16'h0000 --top mkl1_formal_prefetch_unit -f files.f
reach_prefetch_unit: read_slang -D FORMAL -D MKL1_NO_SVA -D MKL1_UNIT_PROPS=16'h0000 -D MKL1_UNIT_REACH=16'h0fff --top mkl1_formal_prefetch_unit -f files.f
arb_core_share: read_slang -D FORMAL -D MKL1_NO_SVA --top mkl1_formal_arb -f files.f
arb_core_quarter: read_slang -D FORMAL -D MKL1_NO_SVA -G AgedTurns=0 --top mkl1_formal_arb -f files.f
reach_arb_low_run: read_slang -D FORMAL -D MKL1_NO_SVA --top mkl1_formal_arb -f files.f
arb_evict_bound: read_slang -D FORMAL -D MKL1_NO_SVA -G Loop=1 --top mkl1_formal_arb -f files.f
reach_arb_evict_wait: read_slang -D FORMAL -D MKL1_NO_SVA -G Loop=1 --top mkl1_formal_arb -f files.f
arb_snoop_lookup: read_slang -D FORMAL -D MKL1_NO_SVA -G Loop=1 -G Queue=1 --top mkl1_formal_arb -f files.f
arb_snoop_bound: read_slang -D FORMAL -D MKL1_NO_SVA -G Loop=1 -G Queue=1 -G SnoopCheck=1 --top mkl1_formal_arb -f files.f
arb_snoop_total: read_slang -D FORMAL -D MKL1_NO_SVA -G Loop=1 -G Queue=1 -G SnoopCheck=2 --top mkl1_formal_arb -f files.f
reach_arb_snoop_wait: read_slang -D FORMAL -D MKL1_NO_SVA -G Loop=1 -G Queue=1 --top mkl1_formal_arb -f files.f
reset: prep -top mkl1_formal_top
holds: prep -top mkl1_formal_holds
start: prep -top mkl1_formal_start
start: flatten
start: chformal -lower
start: select -set rules t:$assume
start: chformal -assume2assert @rules
# Each start simulates exactly the StartCycle of its scenario in the harness
evstart: sim -clock clk_i -n 31 -zinit -assert -q -w
pfstart: sim -clock clk_i -n 52 -zinit -assert -q -w
sidestart: sim -clock clk_i -n 34 -zinit -assert -q -w
start: chformal -assert2assume @rules
pfunit: prep -top mkl1_formal_prefetch_unit
arb: prep -top mkl1_formal_arb

[files]
files.f
