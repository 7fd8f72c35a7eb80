# Marikina-L1D

Marikina-L1D is a 32 KiB, 8-way, 64-byte-line private L1 data cache for an eight-thread barrel server core. It sits between the core's thread-select stage and the L2 home agent. The core issues one request a cycle, and the cache answers three cycles later with data, a park or a replay for the requesting thread, while a wake vector restarts parked threads when their lines fill. Towards the L2 it keeps MESI coherence over six credited links, with the data links moving a line in two 256-bit beats. Configuration, error logging and counters sit on APB4. The whole block runs on one clock, 425 MHz in the reference flow on ASAP7.

## Since release 1.0

Release 1.0 had every unit and feature of the requirements. Two items of their later work have been added since, the stride prefetcher and way prediction by partial tag, which Features and Measured results give with their figures (`make perf-stride`, `make perf-hit`, `make way-disable-stride`).

The interface differs from release 1.0 in two rules: the snoop link gives two credits, not four, and the bound on failed SCs of an LR/SC loop needs each SC woken by its own upgrade to be taken within 6 cycles of its wake, not 12 (Marikina-L1D interface, L2 links and Line holds).

These faults of release 1.0 have been found and fixed:

- back-to-back AMOs of seven threads on one word group could overflow the side unit's write-half queue and lose a store
- a queued prefetch could wait for an MSHR without bound, so a way disable never ended and `THREAD_PARK` never read quiesced
- the prefetch room left out the miss of its own cycle, so a prefetch could take an MSHR kept free for demands
- a core prefetch dropped in S2 was not counted in counter 54
- the interface set no limit on the credits a home may give, while the block counts them in five bits
- a tag parity drop of an upgrade's way while the upgrade was still queued left the way unreserved, so one of two lines could be lost
- with two lines under upgrades in one set with bad tag parity, the second tag error was never reported
- a request taken in the outcome cycle of a replay could complete ahead of an older request of its thread, or twice
- a 32-bit AMO extended its old value by the load's `sign_extend` field
- the eviction read of a clean, flush or invalidate could read another line that had taken the way, and two fills could go into one way
- an AMO or SC in the core's forced slot could lock its set so that an eviction read never ran, which hung the parked threads
- an SC could succeed when paired with an older LR of another line
- a snoop of an E line could retry without bound under word locks of its set, and snoop lookups and data passes gave way to the core, so the snoop bounds were missed
- write-back data could go ahead of a snoop's data on the data link
- a misaligned LR could hold another line of its set
- a way disable of a fully dirty way ran past 600 cycles, or kept less than 70% of the access rate, when the threads' dirty victims took write-back buffers from the sweep, also when their misses started around the command
- four dirty snoops sent in consecutive cycles could start the last one's data 13 cycles after its transfer, and an AMO or SC of a held thread could hold a dirty snoop's data pass on its set
- a fill hold was not cut while a snoop waited for its line, so a woken AMO or SC that completed at its end could start a held line's data 25 cycles after the snoop's transfer

## Block diagram

```
                 core thread-select stage
          request, page index  |      ^  response, wake
                               v      |
 +-------------------------------------------------------------------+
 | mkl1_top                                                          |
 |                                                                   |
 |  +--------------+   +----------------------+   +---------------+  |
 |  | thread ctrl  |<->| access pipeline      |<->| store buffers |  |
 |  | park, wake,  |   | arbiter, S0, S1, S2  |   | 8 x 8 words   |  |
 |  | replay, hold |   | line state, PLRU,    |   +---------------+  |
 |  +--------------+   | prefetched bits      |                      |
 |  | stride       |<->| MainPrefetch passes, |                      |
 |  | prefetcher   |   | training events,     |                      |
 |  +--------------+   | way prediction       |                      |
 |                     +----------------------+                      |
 |                      |  ^            |  ^      +---------------+  |
 |                      v  |            v  |      | atomics       |  |
 |             +--------------+  +--------------+ | replacement   |  |
 |             | tag arrays   |  | data arrays  | +---------------+  |
 |             | 8 ways, flops|  | 16 banks     |                    |
 |             +--------------+  +--------------+                    |
 |                                                                   |
 |  +---------------+   +-----------+   +-------------------------+  |
 |  | miss queues   |-->| 16 MSHRs  |-->| coherence, snoop table, |  |
 |  | 4 per thread  |   |           |<--| fill and write-back     |  |
 |  +---------------+   +-----------+   | buffers, link endpoints |  |
 |                                      +-------------------------+  |
 |  +-------------+   +--------------+                 |  ^         |
 |  | APB regs    |<->| reconfig,    |                 |  |         |
 |  |             |   | error/status |                 |  |         |
 |  +-------------+   +--------------+                 |  |         |
 +-----|-----------------------------------------------|--|---------+
       v APB4, irq                                     v  |  credited links
                                                      L2 home agent
```

## Features

Every unit runs under `mkl1_top`, and every test of the top-level list but those that Marikina-L1D known issues lists passes in both simulators on the full build, with the main tests also run on the minimal build. The block has:

- a three-stage access pipeline with a 3-cycle load-to-use hit path, one main and one side operation a cycle, data in single-port SRAM macros and tags in flops, both behind one RAM wrapper
- thread park on a miss, wake on fill, replay of a request whose line is removed under it, and replay of the younger requests of its thread behind every park or stopping replay
- a hold of at most 16 cycles on every filled line and every aligned LR's line, cut to 9 cycles while a snoop waits for its line and never dropped for want of an entry, so a woken thread or an LR/SC pair makes progress while snoops wait a bounded time
- per-thread store buffers of eight coalescing word entries with same-thread forwarding, FENCE drain and no forwarding between threads
- per-thread miss queues of four feeding 16 shared MSHRs that merge same-line misses across threads and upgrade a merged read when a store joins
- MESI coherence with the transient states of the protocol models, a two-entry snoop table, two fill line buffers and four write-back buffers, over six credited links with an activity handshake each way
- a fill capture register per thread, so a woken load completes even if its line has gone
- LR/SC with per-thread reservations and a bounded LR hold, and AMOs executed near the cache
- tree-PLRU replacement with per-thread way-allocation masks
- online way disable and enable, thread park through the registers, and clean, invalidate and flush by set and way, by address and of the whole cache
- SECDED on data with correction, scrub and poison, parity on tags with the tag of a line under an upgrade rewritten, an error log, repeat-error way retirement, and performance counters
- a per-thread stride prefetcher, enabled per thread in `PREFETCH_CTRL`, whose candidates take free pipeline slots as passes of their own and never reach thread control, with a prefetched bit per line for the useful and late counts
- a reserve in the side unit's write-half queue for every AMO and SC already accepted, kept by lowering the core's ready, so no accepted request is replayed for room
- way prediction by partial tag, which reads a word only from the ways that can hold the line, in every build, turned off through `WAY_PREDICT`, with counters of word reads and the ways they read

SECDED, partitioning, the counters and the prefetcher can each be left out at build time (`EnableSecded`, `EnablePartition`, `EnableCounters`, `EnablePrefetch`). The full build has all four and the minimal build has none. Both are shipped, linted, elaborated and tested. The specification is in `doc/`: the interface at the ports and registers, the architecture, the protocol as the models checked it, the unit interfaces, the design review and the verification. The C register header is in `sw/`.

## Running the checks

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and minimal builds, with the waivers in `rtl/lint/` |
| `make elab` | the synthesis tool's design check on both builds: no unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test list `dv/unit/*/tests.list` and the top-level list `dv/tests/top.list` on the simulator, or in Verilator with `SIM=verilator` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` that are marked for CI, each run against its test |
| `make coverage` | the top-level and unit tests in Verilator with line, branch and cover-point counting, reported for the full and the minimal build against the 90% requirement, with the waivers of `dv/tests/coverage_waivers.txt` |
| `make formal` | the SymbiYosys proofs of `formal/proofs.list` on the two-thread, two-set, two-way, two-MSHR build |
| `make synth-area` | the synthesis step of `make pnr`, and a table of each kept unit's cells, flops and area |
| `make pnr` | synthesis, layout on ASAP7 with OpenROAD-flow-scripts (settings in `pnr/`, `FLOW_HOME` set), equivalence of the routed netlist to the RTL, and the synthesized netlist in the simulator |
| `.ci/run` | the CI run: `make lint elab test coverage mutants formal`, ending with one line `N passed, N failed` |

The last `.ci/run` in a fresh clone with an empty HOME, on the 8-core machine, at commit cae2872, took about 1,880 s: lint 13 s, elab 2 s, test 414 s, coverage 881 s, mutants 161 s and formal 404 s (46 of 46 proofs pass). It ended with a closing line of 1,076 passed and 39 failed, and two steps failed. In `make coverage`, `err_random_double_peer` failed in Verilator (Marikina-L1D known issues), and the cover point `PfDropNoVictim`, then listed as a known miss, was reached, so the list no longer names it. In `make mutants`, rows 77 and 78 survived the tests they named and row 84 survived its own. Rows 77 and 78 now name `snoop_stress_seed1` and `snoop_dirty_burst_rmw`, which kill them in `make mutants MUTANT_SELECT=77` and `MUTANT_SELECT=78`, and row 84 is out of the CI set (Marikina-L1D known issues). CI has not run since these changes. The closing line counts as failed each known-issue test or proof that fails, and each listed cover point miss. Every row of the mutant table but the two waived ones and row 84 runs in CI, the equivalent ones as their proofs. Tests, coverage runs, mutants and proofs each run as many at once as the machine has cores, the longest first.

`make model` (the Murphi protocol models, with the Debian package rumur), `make synth`, `make synth-area` and `make pnr` run outside CI. The target measurements run in `make test` as top-level tests, and each also has a make target of its own (`make perf-hit`, `perf-miss`, `snoop-latency`, `park-progress`, `way-disable`, `way-disable-pf`, `way-disable-stride`, `way-disable-dirty`, `way-disable-dirty-minimal`, `perf-stride`) that runs it in Verilator and prints its figure. Build products go under `build/`, or under `BUILD_DIR` when it is set.

Each line of a unit list names a test, its simulation top, its file list, its arguments and `pass`, `known-issue` or `known-issue:verilator`; each line of the top-level list names a test and its plusargs (`+build=minimal` for the minimal build, `+build=ways2` and `+build=small` for two testbench builds that are not shipped, with two ways and at the formal sizes, `+pf_enable=MASK` and `+pf_distance=N` to have the testbench write `PREFETCH_CTRL` after every reset) and may end in either mark. A test fails on a non-zero exit, on an error message in its log, or after `TEST_TIMEOUT` seconds (600 by default). A known-issue test that fails is named and counted, and does not fail the run. `known-issue:verilator` marks a test so in the Verilator runs of `make test SIM=verilator` and `make coverage` only, and elsewhere it must pass. `TEST_FILTER` takes a regular expression on test names.

## Layout

`make pnr` lays out the full build whole, at its shipped sizes, and proves the routed netlist equal to the RTL unit by unit, all from the one config `pnr/config.mk` and the one SDC `pnr/mkl1.sdc`. Synthesis and layout keep the units as modules with the ports of the RTL, and nothing is optimized across their borders. The kept units are the pipeline with its arbiter, S2 stage, fill capture and side unit, the tag, data and line-state arrays, the store buffers, miss queues, MSHRs, thread control, coherence with its links, fill and eviction, the snoop table, atomics, replacement, reconfiguration, error and status, the APB registers and the stride prefetcher. The other stage modules of the pipeline (S0, S1, the S2 hazard and the S2 core decision), FIFOs, link endpoints, the RAM wrapper, the way prediction (`mkl1_way_predict`, in the pipeline) and the reset synchronizer are flattened into the unit that holds them. The equivalence step then proves each module of the routed netlist equal to the RTL of that module, at the parameters its parent gives it, with the modules below it and the SRAM macros compared at their pins. A single proof of the flat block of over 250,000 cells gave no answer within an hour.

The flow is the stock OpenROAD-flow-scripts on ASAP7, timed after routing at the slow (WC) and fast (BC) corners, at 425 MHz with a minimum and a maximum delay on every port. `make pnr` also runs `hit_miss` on the synthesized netlist and checks that the netlist, started from unknown values, leaves reset with every control output known. It fails when a figure misses its requirement, when a module is not proved equal, or when a figure cannot be read from the flow's reports (`pnr/check_layout.py`).

## Measured results

The target figures are of the present design, from the top-level tests of `make test` with seed 1 in the simulator in one run (`perf_hit`, `perf_miss`, `snoop_latency`, `park_progress`, `way_disable_cost`, `way_disable_dirty`, `way_sweep_in_use`, `way_sweep_victims` and `perf_stride`, and the `_pf` runs of the first five with the prefetcher on for every thread), all with the way prediction on as it is after reset, and `perf_hit` also with it off. Each make target named below runs the same tests in Verilator and prints their figures. The snoop figures of `snoop_stress` are from seeds 1 to 3 in the simulator, on the full and the minimal build, and those of the burst and held-line tests from their runs in the list. The way-disable figures with stride streams are from `make way-disable-stride`, which deals the strides to the threads and moves the streams' start lines by the seed, over seeds 1 to 5 in Verilator (seed 1 in the simulator gives 591 cycles and 86.0%). The synthesis, layout and equivalence figures come from `make synth`, `make synth-area` and one call of `make pnr` on the present RTL. The coverage figures are from `make coverage` in the last CI run, and the mutant figures from `make mutants` on the present table. A figure from `make synth` rests on estimated wires and an ideal clock, before any repair and layout.

| target | required | measured | met | make target |
|---|---|---|---|---|
| access rate, all hits, eight threads (70% loads, 30% stores, both word groups) | at least 0.95 per cycle | 0.982 over 3,000 cycles with the way prediction on, also with the prefetcher on, and 0.981 with the prediction off | yes | `make perf-hit` |
| data bank reads per word-reading access, same stream, each thread's lines in a page dealt at random | at most 1.5 with the way prediction on, against 8 off | 1.000 on (3,975 ways for 3,975 word reads) and 8.000 off; a stream over all 512 ways filled from random pages gives 1.000 on and 8.000 off | yes | `make perf-hit` |
| access rate, 10% misses, 30-cycle L2 | at least 0.75 per cycle | 0.809 over 3,000 cycles, 0.808 with the prefetcher on | yes | `make perf-miss` |
| snoop to a clean or absent line, response | within 8 cycles | worst 5 over 117 snoops, also with the prefetcher on; under the random traffic of `snoop_stress`, worst 6 over 4,300 to 4,400 snoops a run | yes | `make snoop-latency` |
| snoop to a dirty line, first data | within 12 cycles | worst 9 over 118 snoops, also with the prefetcher on; under `snoop_stress`, worst 12 over 4,500 to 4,600 snoops a run; worst 11 with the home recalling up to six dirty lines at once (`snoop_dirty_burst`, `snoop_stress_dirty_bursts`); 13 for 3 of 264 snoops when a write half of the snooped line waits behind six others (`snoop_dirty_burst_amo`, Marikina-L1D known issues) | no | `make snoop-latency`, `make test` |
| snoop to a held line, first data | within 24 cycles | worst 13 over 102 snoops, also with the prefetcher on; under `snoop_stress`, worst 16 over 2,400 to 2,500 snoops a run, and 17 with the dirty bursts; worst 14 to 17 in the held-line tests with woken requests taken late in their holds (`held_fill_amo`, `held_fill_sc`, `held_fill_load_store`, `held_lr_four`, `held_random`) | yes | `make snoop-latency`, `make test` |
| parked load, completion after its fill, conflicting peer snoops | within 64 cycles | worst 22 over 464 parked loads, also with the prefetcher on | yes | `make park-progress` |
| way disable of a fully dirty way, duration | within 600 cycles | 591 cycles over seeds 1 to 3, also with the prefetcher on; 576 with every line of every way dirty and the threads' streams over every way, on both builds; 576 to 585 with stride streams that the prefetcher follows, over seeds 1 to 5; 591 with the threads' lines in the way's first sets (`way_sweep_in_use`); 576 to 591 with four threads missing with dirty victims from 20 cycles before the command to 12 after it (`way_sweep_victims`), and 576 to 597 from 10 cycles before or from its cycle (`way_sweep_misses`); 576 to 582 with four lines of the way among each thread's eight (`way_sweep_shared`) | yes | `make way-disable`, `make way-disable-pf`, `make way-disable-dirty`, `make way-disable-dirty-minimal`, `make way-disable-stride`, `make test` |
| way disable, access rate kept meanwhile | at least 70% | 78.2% to 78.3%, also with the prefetcher on; 76.6% to 77.6% with every line dirty; 85.9% to 89.4% with stride streams; 75.9% to 77.1% in `way_sweep_victims` and 74.3% to 77.1% in `way_sweep_misses`; 64.9% to just under 70% with four lines of the way among each thread's eight, and 66.8% to 74.0% with two to four (Marikina-L1D known issues) | no | `make way-disable`, `make way-disable-pf`, `make way-disable-dirty`, `make way-disable-dirty-minimal`, `make way-disable-stride`, `make test` |
| access rate of eight stride streams (+1, +2, -1, +3 lines, one word a line), 30-cycle L2, distance 4, prefetcher on against off | at least 1.5 times | 1.37 times (0.248 against 0.181 accesses per cycle) with the testbench's core; of the lines demands took, 1.9% were found filled, 87.1% joined late and 11.0% missed, with the main slot busy in every cycle | no | `make perf-stride` |
| prefetch fills used by a demand access (a first hit or a late join), same streams | at least 80% | 95.6% (15 first hits and 685 late joins of 732 fills) | yes | `make perf-stride` |
| clock at the ASAP7 slow corner, synthesis | 425 MHz (2.353 ns) | worst setup slack -617.3 ps on the full build, -165.6 ps on the minimal build (`SYN_BUILD=minimal`), before repair | no | `make synth` |
| area of the full build | | 62,075 um2, cells and SRAM macros, of which the way prediction's copy of partial tags is about 3,300 um2 | | `make synth` |
| area of each kept unit | | 63,580 um2 in all with the units kept, the prefetcher 1,208 um2 (7,761 cells), the pipeline with the way prediction 8,922 um2; every unit in Marikina-L1D architecture, Area | | `make synth-area` |
| layout, worst setup slack after routing, slow corner (WC) | no negative slack at 425 MHz | +89.6 ps | yes | `make pnr` |
| layout, worst setup slack after routing, fast corner (BC) | no negative slack | +542.3 ps | yes | `make pnr` |
| layout, worst hold slack after routing, WC and BC | no negative slack | +61.2 ps (WC), +26.9 ps (BC) | yes | `make pnr` |
| layout, nets routed | every net | 373,465 of 373,465 | yes | `make pnr` |
| layout, router DRC violations | none | 0 | yes | `make pnr` |
| layout, ports without a minimum or maximum delay | none | 0 | yes | `make pnr` |
| layout, cells | | 324,388 after synthesis with the units kept, 371,840 placed (with buffers, tie cells and the clock tree), 32 SRAM macros, die of 163,021 um2 | | `make pnr` |
| routed netlist equal to the RTL, one kept module at a time | every module proved | 23 of 23 modules proved against the present RTL, the longest (store buffer) in 514 s beside a CI run; the side unit, which the layout gave two ports of its own, proved inside the pipeline without the check's control rule; 46 input pins of kept modules that their modules never read tied in the top (Marikina-L1D known issues) | yes | `make pnr` |
| synthesized netlist, top-level test `hit_miss` in the simulator | passes | passes | yes | `make pnr` |
| synthesized netlist from unknown values, control outputs after reset | every one known | every one known from the first cycle after reset, over 400 cycles | yes | `make pnr` |
| line and branch coverage of the RTL, full build | at least 90% | 99.1% of lines (844 of 852), 98.1% of branches (1057 of 1078) | yes | `make coverage` |
| line and branch coverage of the RTL, minimal build | at least 90% | 99.0% of lines (759 of 767), 97.9% of branches (952 of 972) | yes | `make coverage` |
| cover points of the test plan | every one reached | 141 of 151; the other 10 are listed as known misses with their reasons | no | `make coverage` |
| mutants | every row killed or proved equivalent, at most two waived | 81 rows, 46 in control and 35 in data logic: 74 killed (rows 77 and 78 in runs of their own), 4 proved equivalent (rows 9, 36, 43 and 60), 2 waived (rows 8 and 30), and row 84 survives every test tried and is out of the CI set (Marikina-L1D known issues) | no | `make mutants` |

The stride figures depend on how the core issues and re-issues. The testbench's core presents a request in every cycle in which one of its threads has one to issue, taking the threads in turn with at most three requests of a thread in flight, and after a replay or park it re-issues from that request only once every younger request of the thread has had its outcome. With a core that presents a request whenever ready allows and re-issues each replayed request in the cycle after its outcome, the same streams gave 1.32 to 1.33 times over six runs that differ only in the random choices of the core and L2 models, measured outside the project's tests. The lowest figure known is 1.32 times (0.234 against 0.177 accesses per cycle).

Marikina-L1D known issues, in `doc/`, lists the missed targets, what is not built yet, and the gaps in our checks.

## Tools

The synthesis, simulation, layout and equivalence tools, their versions, and which tool runs each step are described in `tools/`.
