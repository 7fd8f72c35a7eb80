# Marikina-L1D

Marikina-L1D is a 32 KiB, 8-way, 64-byte-line private L1 data cache for an eight-thread barrel server core. It sits between the core's thread-select stage and the L2 home agent. The core issues one request a cycle, and the cache answers three cycles later with data, a park or a replay for the requesting thread, while a wake vector restarts parked threads when their lines fill. Towards the L2 it keeps MESI coherence over six credited links, with the data links moving a line in two 256-bit beats. Configuration, error logging and counters sit on APB4. The whole block runs on one clock, 425 MHz in the reference flow on ASAP7.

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
 |  | replay, hold |   | line state, PLRU     |   +---------------+  |
 |  +--------------+   +----------------------+                      |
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

Every unit runs under `mkl1_top`, and every test of the top-level list passes in both simulators on the full build, with the main tests also run on the minimal build. The block has:

- a three-stage access pipeline with a 3-cycle load-to-use hit path, one main and one side operation a cycle, data in single-port SRAM macros and tags in flops, both behind one RAM wrapper
- thread park on a miss, wake on fill, replay of a request whose line is removed under it, and replay of every younger request of its thread
- per-thread store buffers of eight coalescing word entries with same-thread forwarding, FENCE drain and no forwarding between threads
- per-thread miss queues of four feeding 16 shared MSHRs that merge same-line misses across threads and upgrade a merged read when a store joins
- MESI coherence with the transient states of the protocol models, a four-entry snoop table, two fill line buffers and four write-back buffers, over six credited links with an activity handshake each way
- a fill capture register per thread, so a woken load completes even if its line has gone
- LR/SC with per-thread reservations and a bounded LR hold, and AMOs executed near the cache
- tree-PLRU replacement with per-thread way-allocation masks
- online way disable and enable, thread park through the registers, and clean, invalidate and flush by set and way, by address and of the whole cache
- SECDED on data with correction and poison, parity on tags, an error log with way retirement requests, and performance counters (the scrub of a corrected word is built but no test reaches it)

SECDED, partitioning and the counters can each be left out at build time (`EnableSecded`, `EnablePartition`, `EnableCounters`). The full build has all three and the minimal build has none. Both are shipped, linted, elaborated and tested. The specification is in `doc/`: the interface at the ports and registers, the architecture, the protocol as the models checked it, the unit interfaces, the design review and the verification. The C register header is in `sw/`.

## Running the checks

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and minimal builds, with the waivers in `rtl/lint/` |
| `make elab` | the synthesis tool's design check on both builds: no unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test list `dv/unit/*/tests.list` and the top-level list `dv/tests/top.list` on the simulator, or in Verilator with `SIM=verilator` |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` that are marked for CI, each run against its test |
| `make formal` | the SymbiYosys proofs of `formal/proofs.list` on the two-thread, two-set, two-way, two-MSHR build |
| `.ci/run` | the CI run: `make lint elab test mutants formal`, ending with one line `N passed, N failed` |

`make model` (the Murphi protocol models, with the Debian package rumur), `make coverage`, `make synth`, and the target measurements below run outside CI. Build products go under `build/`, or under `BUILD_DIR` when it is set.

Each line of a unit list names a test, its simulation top, its file list, its arguments and `pass` or `known-issue`; each line of the top-level list names a test and its plusargs (`+build=minimal` for the minimal build). A test fails on a non-zero exit, on an error message in its log, or after `TEST_TIMEOUT` seconds (600 by default). A known-issue test that fails is named and counted, and does not fail the run. `TEST_FILTER` takes a regular expression on test names.

## Measured results

The test targets ran in Verilator with seed 1 on the design as landed, except `make perf-hit` and `make perf-miss`, which last ran in the simulator (`TB_TARGET_SIM` set to it) with seed 1. A figure from synthesis rests on estimated wires and an ideal clock, before layout.

| target | required | measured | met | make target |
|---|---|---|---|---|
| access rate, all hits, eight threads (70% loads, 30% stores, both word groups) | at least 0.95 per cycle | 0.983 over 3,000 cycles | yes | `make perf-hit` |
| access rate, 10% misses, 30-cycle L2 | at least 0.75 per cycle | 0.809 over 3,000 cycles | yes | `make perf-miss` |
| snoop to a clean or absent line, response | within 8 cycles | worst 6 (only 4 such snoops) | yes | `make snoop-latency` |
| snoop to a dirty line, first data | within 12 cycles | worst 10 over 125 snoops | yes | `make snoop-latency` |
| snoop to a held line, first data | within 24 cycles | worst 16 over 54 snoops | yes | `make snoop-latency` |
| parked load, completion after its fill, conflicting peer snoops | within 64 cycles | worst 24 over 490 parked loads | yes | `make park-progress` |
| way disable of a fully dirty way, duration | within 600 cycles | 636 cycles | no | `make way-disable` |
| way disable, access rate kept meanwhile | at least 70% | 79.9% | yes | `make way-disable` |
| clock at the ASAP7 slow corner | 425 MHz (2.353 ns) | worst setup slack -286.9 ps on the full build, -147.3 ps on the minimal build (`SYN_BUILD=minimal`) | no | `make synth` |
| area of the full build | | 53,407 um2, cells and SRAM macros | | `make synth` |
| line and branch coverage of the RTL, and the cover points | at least 90%, every cover point | 96.1% of lines, 96.2% of branches; the one cover point is never reached | no | `make coverage` |

Marikina-L1D known issues, in `doc/`, lists the missed targets, what is not built yet, and the gaps in our checks.

## Tools

The synthesis, simulation, layout and equivalence tools, their versions, and which tool runs each step are described in `tools/`.
