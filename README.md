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
 |             | 8 SRAMs      |  | 16 SRAMs     |                    |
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

Every unit is assembled under `mkl1_top`, and both builds pass lint and the elaboration check. The design contains:

- a three-stage access pipeline with a 3-cycle load-to-use hit path, and tags and data in single-port SRAM macros behind one wrapper
- thread park on a load miss, wake on fill, and replay when a line is removed under a pending access
- per-thread store buffers of eight coalescing entries with same-thread forwarding and FENCE drain
- per-thread miss queues feeding 16 shared MSHRs that merge same-line misses across threads
- MESI coherence with transient states, a four-entry snoop table, fill buffers and four write-back buffers
- LR/SC reservations and near-cache AMOs
- tree-PLRU replacement with per-thread way-allocation masks
- online way disable and enable, and maintenance by set, way and address
- SECDED on data, parity on tags, error logging and performance counters

Not all of it works yet. A test that fails stays in its list as a known issue, and `make test` names each one. In the CI run on the commit measured below, 63 tests passed and 15 top-level tests failed in this way, among them reset in mid-traffic, the long random mixes with and without a peer, poison merging, refusal of the last way and random maintenance. Timing at 425 MHz is not met (see below).

SECDED, partitioning and the counters can each be left out at build time (`EnableSecded`, `EnablePartition`, `EnableCounters`). The full build has all three and the minimal build has none. Both are shipped, so lint, elab and the tests take both.

## Running the checks

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and minimal builds, with the waivers in `rtl/lint/` |
| `make elab` | the synthesis tool's design check on both builds: no unintended latch, combinational loop, undriven or multiply driven net |
| `make test` | every test of `dv/tests.list`, of each unit's `dv/unit/*/tests.list` and of the top-level list, on the simulator, or in Verilator with `SIM=verilator` |
| `make lint elab test` | the CI run, also started by `.ci/run` |

Build products go under `build/`, or under `BUILD_DIR` when it is set. Lint and elab check `mkl1_top` in both builds. With `EACH=1` they check every module of `rtl/mkl1.f` on its own instead, in the full build, with the rest of `rtl/` as a library.

Each line of `dv/tests.list` and of the unit lists names a test, its simulation top, its file list, its arguments (`+plusarg` words, `-GName=Value` top parameters, `+seed=N` for the seed, or `-` for none) and `pass` or `known-issue`. A test fails on a non-zero exit, on an error message in its log, or after `TEST_TIMEOUT` seconds (600 by default). A known-issue test that fails is named and counted, and does not fail the run. `TEST_FILTER` takes a regular expression on test names. The run ends with a line `N passed, N failed` that adds up every list.

`make synth`, `make model`, `make formal`, `make coverage` and `make mutants` run outside CI. Each fails with a message while no make fragment defines it.

## Measured results

The figures below were measured on the tree of one commit ("Prove the outcome timing and order properties unbounded with PDR") by the make target named beside each. The test targets ran in Verilator with seed 1. A figure from synthesis rests on estimated wires and an ideal clock, before layout.

| target | required | measured | met | make target |
|---|---|---|---|---|
| access rate, all hits, eight threads | at least 0.95 per cycle | 0.981 over 3,000 cycles | yes | `make perf-hit` |
| access rate, 10% misses, 30-cycle L2 | at least 0.75 per cycle | 0.808 over 3,000 cycles, with 11.4% of accesses sending a request to the L2 | yes | `make perf-miss` |
| snoop to a clean or absent line, response | within 8 cycles | worst 6 (only 4 such snoops in the run) | yes | `make snoop-latency` |
| snoop to a dirty line, first data | within 12 cycles | worst 10 over 125 snoops | yes | `make snoop-latency` |
| snoop to a held line, first data | within 24 cycles | worst 16 over 54 snoops | yes | `make snoop-latency` |
| parked load, completion after its fill | within 64 cycles | worst 24 over 490 parked loads | yes | `make park-progress` |
| way disable of a fully dirty way, duration | within 600 cycles | 636 cycles | no | `make way-disable` |
| way disable, access rate kept meanwhile | at least 70% | 79.9% | yes | `make way-disable` |
| clock at the ASAP7 slow corner | 425 MHz (2.353 ns) | worst setup slack -1,263 ps | no | `make synth` |
| area of the full build | | 53,407 um2, cells and SRAM macros | | `make synth` |

## Tools

The synthesis, simulation, layout and equivalence tools, their versions, and which tool runs each step are described in `tools/`.
