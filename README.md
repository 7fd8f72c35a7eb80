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

The RTL is being written and has not yet been assembled under its top level, so no feature below has yet been shown working by a test. The units are written for:

- a three-stage access pipeline with a 3-cycle load-to-use hit path, and tags and data in single-port SRAM macros behind one wrapper
- thread park on a load miss, wake on fill, and replay when a line is removed under a pending access
- per-thread store buffers of eight coalescing entries with same-thread forwarding and FENCE drain
- per-thread miss queues feeding 16 shared MSHRs that merge same-line misses across threads
- MESI coherence with transient states, a four-entry snoop table, fill buffers and four write-back buffers
- LR/SC reservations and near-cache AMOs
- tree-PLRU replacement with per-thread way-allocation masks
- online way disable and enable, and maintenance by set, way and address
- SECDED on data, parity on tags, error logging and performance counters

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

No target has been measured yet. A figure enters this table only from the make target named beside it.

| target | required | measured | make target |
|---|---|---|---|
| access rate, all hits, eight threads | at least 0.95 per cycle | | |
| access rate, 10% misses, 30-cycle L2 | at least 0.75 per cycle | | |
| snoop to a clean or absent line, response | within 8 cycles | | |
| snoop to a dirty line, first data | within 12 cycles | | |
| snoop to a held line, first data | within 24 cycles | | |
| parked load, completion after its fill | within 64 cycles | | |
| way disable of a fully dirty way | within 600 cycles, threads keep 70% of their rate | | |
| clock at the ASAP7 slow corner | 425 MHz (2.353 ns) | | |

## Tools

The synthesis, simulation, layout and equivalence tools, their versions, and which tool runs each step are described in `tools/`.
