Marikina-L1D verification
=========================

Formal
------

We prove a first set of block-level properties on the formal build of the
top (the formal column under Parameters and builds in Marikina-L1D interface:
two threads, two sets, two ways, two MSHRs, store buffers and miss queues of
two, one write-back buffer, SECDED, partitioning and counters off). The RAM
wrapper runs its behavioural model, so the tag and data RAMs are memories
with free initial contents. ``make formal`` runs every proof of
``formal/proofs.list`` with SymbiYosys, which reads the design through
Yosys's ``read_slang``, and prints one line per proof. CI runs it.

The properties live in one checker, ``mkl1_props``, which
``formal/mkl1_props_bind.sv`` binds into every ``mkl1_top``. It reads the
line-state flops, the tag RAMs, ``mshr_info`` and the link credit counters
through the hierarchy, so no design file is changed. For the proofs each
property is an immediate assertion over small monitor registers. For
simulation the same checker carries them as concurrent assertions, with the
outcome timing written as a sequence, so the testbench can include the two
files and run them. The design's own concurrent assertions are left out of
the proofs (``MKL1_NO_SVA``), because the proof front end takes none of
them.

Environment
~~~~~~~~~~~

The harness ``formal/mkl1_formal_top.sv`` drives every input of the block
freely, within these rules taken from Marikina-L1D interface:

- ``rst_ni`` is low in the first cycle only. ``l2_active_i`` may rise at any
  time and then stays high.
- The core presents legal threads, operations and AMO functions, and a thread
  presents no request from the cycle after its park outcome up to and
  including its wake. It need not re-issue the parked request first. Data,
  masks, sizes and addresses are free.
- APB transfers follow setup and access with the address and data held.
  Every register may be written, including way, park and maintenance
  commands.
- The home returns a credit on an L1-to-L2 link only while ``l1_active_o``
  and ``l2_active_i`` are both high and it holds fewer than two of that
  link's credits out, and sends on an L2-to-L1 link only on a credit it
  holds. It sinks every message at once.
- The home answers each MSHR request once: ReadShared with CompData S or E,
  ReadUnique with CompData M, CleanUnique with CompData M or, while it has
  sent no SnpUnique since reset, with Comp. A data transfer is beat 0 then
  beat 1 of one message. A write-back buffer's request gets one WbAck, at
  any time after the request.
- At most one snoop is outstanding, and no snoop goes to a line from its
  CompData or Comp until the CompAck. The home serves one transaction per
  line, so no CompData or Comp leaves for a line whose snoop is unanswered.

The last two rules are the home's obligations as far as the line, MSHR and
single-writer properties need them. The credit and outcome properties should
need only the credit rules, but every proof runs with the full harness, and
none was run without the transaction rules. The CleanUnique rule narrows the
home's choice: a real home answers with Comp whenever this cache still holds
its copy, but the harness keeps no directory to know that.

The peer cache is abstract. For one watched line, the checker keeps the
state the home has granted this cache (from CompData and Comp) and not yet
taken back (by a snoop answer or a WriteBack). Whatever the home has not
granted here, the peer may hold, so single writer or multiple readers holds
exactly when this cache never holds more than its grant. The watch takes the
line of the next ReadShared or ReadUnique while no line is watched, and ends
once the grant is back to I with no request open, so a bounded run watches
the first lines that miss.

Eviction start
~~~~~~~~~~~~~~

The proofs from reset reach no dirty eviction within the depth they can
afford. The ``evict_*`` tasks therefore narrow the first 24 cycles
(``MKL1_PREAMBLE``) to the traffic that makes one in set 0, and leave every
input free afterwards:

- thread 0 may only store to word 0 of line A, and thread 1 may only load
  word 0 of lines B and C, all three in set 0;
- ``l2_active_i`` is high from the first cycle after reset, and the home
  returns every credit its rules allow;
- no snoop and no APB transfer comes.

Every run of the narrowed start is a legal run of the full harness, so a
failure found there is a real one. These three tasks are listed in
``formal/evict.list`` and run with ``make formal FORMAL_LIST=formal/evict.list``.
They are not in CI yet, because their run time on an idle machine has not
been measured, and the runs below did not finish. The cover statements ``EvictWatchedLine``
(the watched line leaves by WriteBack), ``EvictBufferAnswers`` (a snoop to
the watched line is answered with data while only a write-back buffer holds
it) and ``EvictRefill`` (a fill completes while a write-back buffer still
holds the watched line) show what the proofs reach and when.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - task
     - property
     - statement
   * - ``line_one_way``
     - ``LineOneWay``
     - no two valid ways of a set hold the same tag
   * - ``line_pending``
     - ``LinePendingOneWay``
     - the line of a valid MSHR is valid in no way of its set but the MSHR's
       own, so a line is never valid in one way and reserved in another
   * - ``mshr_one_line``
     - ``MshrOneLine``
     - no two valid MSHRs hold the same line
   * - ``credits_out``
     - ``CreditsOutKept``
     - on each L1-to-L2 link the block's credit counter plus the message on
       the wire equals the credits the home returned minus the messages it
       received
   * - ``credits_in``
     - ``CreditsInKept``
     - on each L2-to-L1 link the credits the home holds plus the credit pulse
       on the wire equal the receiver's granted count
   * - ``credits_limit``
     - ``CreditsInLimit``
     - each receiver's granted count stays within its free entries, and
       those within the link's capacity (4, 4 beats, 4)
   * - ``outcome``
     - ``OutcomeOnTime``
     - an outcome is presented exactly three cycles after each accepted
       request, for its thread, and at no other time
   * - ``one_writer``
     - ``OneWriter``
     - a valid way holding the watched line means the home has granted it,
       and E or M there means the home has granted E or M
   * - ``outcome_order``
     - ``OutcomeOrder``
     - after a park or replay outcome, every request of its thread taken
       since the stopped request, in the same program order, replays, and so
       does a request of the thread taken in the outcome's own cycle
   * - ``evict_one_writer``
     - ``OneWriter``
     - as ``one_writer``, from the eviction start
   * - ``evict_dirty``
     - ``DirtyKept``
     - once the watched line has a dirty copy here (a way in M that no
       WriteClean has copied since its last write, a write-back buffer that
       has loaded the line and owes its data beats, or a snoop answer that
       owes its data), a cycle
       without any such copy comes only right after the line's last data
       beat to the L2, or after a tag parity error, which drops a dirty line
       by design
   * - ``evict_dirty``
     - ``DirtyOnce``
     - no two write-back buffers hold the watched line's data for a
       WriteBack, and none does while a way holds the line in M without the
       evicting mark
   * - ``side_write``
     - ``SideWriteSparesRmw``
     - no side write goes to the word, in its way, that an SC or AMO in S1 or
       S2 has read, unless that pass replays or parks
   * - ``word_lock``
     - ``SideWriteOwnsLine``
     - a drain or the write half of an SC or AMO writes only a way that
       holds its line in E or M in that cycle (scrubs are left out)
   * - ``word_lock``
     - ``DataPassUnlocked``
     - a snoop data pass reads the data banks, in its S0 slot, only while no
       word lock is held in its set
   * - ``fill_s0``
     - ``FillWritesInS0``
     - a fill with data that the pipeline takes writes its line into the data
       array, at its set and way, in the same cycle
   * - (simulation only)
     - ``ScHoldKept``
     - a fill hold on the line of an SC parked on its miss or upgrade stays
       until that SC is back in S2

The reservation side of the first property is checked through the MSHRs. A
reserved way belongs to an MSHR, which names it, so ``LinePendingOneWay`` and
``MshrOneLine`` together say that a line under an MSHR is never valid or
reserved in a second way. A way reserved by a miss that still waits in its
miss queue for an MSHR is not covered.

``OutcomeOrder`` counts a new program order from each replay outcome and each
wake of the thread, because the core re-issues from there. It therefore
leaves out requests of a later order that are taken in the window, which the
interface also replays only when they are taken in the outcome's cycle.

Rules of the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline model in Marikina-L1D protocol needed four rules that the RTL
must keep, and the third of them is checked as two properties. Each is a
concurrent assertion of ``mkl1_props``, which the top-level testbench binds,
and every one but ``ScHoldKept`` is also in a formal task.

.. list-table::
   :header-rows: 1

   * - rule
     - assertion
     - simulation
     - formal
   * - a hold whose woken access is an SC lasts until that SC re-issues,
       or, as Marikina-L1D interface (Line holds) now states it, until the
       SC completes or the hold's 16 cycles are up
     - ``ScHoldKept``
     - holds in every top-level test, also ``sc_reissue_hold`` and
       ``hold_table``
     - none, a hold expiry needs more than 30 cycles after reset
   * - no side write goes to a word that an SC or AMO in S1 or S2 has read
     - ``SideWriteSparesRmw``
     - holds in every top-level test
     - ``side_write``
   * - an SC or AMO may complete while a snoop data pass is owed on its
       line, and no side write goes to a way whose line is not in E or M
     - ``SideWriteOwnsLine``
     - holds in every top-level test with the team simulator; Verilator
       ran ``amo``, ``lrsc_loop``, ``dr03_chained_holds``,
       ``random_peer_1``, ``random_mix_1``, ``hold_table``,
       ``sc_reissue_hold``, ``rule_word_lock`` and ``rmw_back_to_back``
     - ``word_lock``
   * - no snoop data pass is issued while a word lock in its set is held
     - ``DataPassUnlocked``
     - as ``SideWriteOwnsLine``
     - ``word_lock``
   * - a fill writes its data in its S0 slot
     - ``FillWritesInS0``
     - holds in every top-level test
     - ``fill_s0``

The first rule was settled with the thread control design: a fill hold
ends once every thread it woke has completed a request to the line, a woken
SC by completing, or after 16 cycles. The checker allows the end at 16
cycles. The third rule was settled the other way: the specification takes
the design's word lock ordering. An SC or AMO may complete while a data pass
is owed on its line. Its write half holds the word lock, and no data pass
reads a set while a word lock in it is held, so the data pass reads the
written word and the write half never lands on a line its way has given up.
The model's invariant for this rule (a side write into a way that does not
own its line) is ``SideWriteOwnsLine``, and the ordering itself is
``DataPassUnlocked``. Both are always on. The earlier check that an SC or AMO
replays behind an owed data pass is gone, together with its ``+pipe_rules``
switch.

``SideWriteOwnsLine`` compares the way's state and tag with the line of the
write. A scrub writes back a corrected word with no bytes of its own, so it
is left out, and a write half that its line's removal cancelled writes
nothing. ``DataPassUnlocked`` counts as word locks an SC or AMO pass in S1 or
S2 and the side unit's list of words read and not yet written back (queued
write halves and the two side read halves). That list is read from the
design, so a word that the design forgets to list would go unseen.

Both properties were seen to fail on a copy of the design whose arbiter
ignored the locks in a data pass's set, a deliberate test bug that is not
kept. With the team simulator, ``DataPassUnlocked`` then failed in ``amo``,
``lrsc_loop``, ``random_peer_1`` and ``dr03_chained_holds``. With that
assertion also removed, ``SideWriteOwnsLine`` failed in ``random_peer_1``,
and the reference checker stopped the other three on a stale read first.
On the design before the tag of a line under an upgrade was rewritten from
its MSHR, ``SideWriteOwnsLine`` also failed in ``err_tag_upgrade``, after
the test's own check, on a write into the way whose tag had been left wrong.

Results
~~~~~~~

The outcome timing and order properties are proved unbounded with ABC's
``pdr``. The others are bounded model checking from reset with ABC's
``bmc3``, and their depth counts cycles from the first, reset cycle. The
``reach`` task is a cover run (Yosys-SMTBMC with Yices), listed in
``formal/long.list`` and run with ``make formal FORMAL_LIST=formal/long.list``
outside CI, that shows the harness can
produce the traffic the proofs need within their depth: a taken request at
cycle 4, a wake at 8, two busy MSHRs and the first L2 request at 9, CompData
at 11, a snoop answer and an exclusive grant of the watched line at 12, the
first CompAck at 16, and a request held to the outcome order rule at 8. A
dirty eviction's WriteBack first appears at cycle 21 (the same cover task at
depth 24, which took 506 s, before its depth was cut to 18), so the bounded
proofs at depth 17 and 18 cover one miss with its fill and the snoops around
it, but no eviction and no second fill into a set.

The figures below were measured by ``make formal`` on a clean export of
commit e3fe979, two proofs at a time, 14 min 28 s in all. The depth of each
bounded proof was cut until it finished in about five minutes.
``credits_limit`` took 333 s in this run and 224 s to 307 s in earlier ones,
so it sits at the limit.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - depth
     - result
     - time (s)
   * - ``reach``
     - smtbmc, Yices, cover
     - 18
     - every cover reached
     - 197
   * - ``line_one_way``
     - abc bmc3
     - 21
     - pass
     - 160
   * - ``line_pending``
     - abc bmc3
     - 17
     - pass
     - 141
   * - ``mshr_one_line``
     - abc bmc3
     - 18
     - pass
     - 89
   * - ``credits_out``
     - abc bmc3
     - 18
     - pass
     - 44
   * - ``credits_in``
     - abc bmc3
     - 28
     - pass
     - 275
   * - ``credits_limit``
     - abc bmc3
     - 28
     - pass
     - 333
   * - ``outcome``
     - abc pdr
     - unbounded
     - proved
     - 35
   * - ``outcome_order``
     - abc pdr
     - unbounded
     - proved
     - 70
   * - ``one_writer``
     - abc bmc3
     - 18
     - pass
     - 204

The tasks added with the eviction start and the pipeline rules were run one
by one with ``sby`` on the shared machine under a load average of 30 to 60
from other jobs, so their times below are several times what an idle
machine needs, and the whole ``make formal`` was not timed. They ran on the
design before the pipeline restructure and the new hold tables were merged
(commit 1e5df7d). On the merged design the harness and checker were only
read and elaborated, and no proof was run again. The earlier tasks were not
run again. ``make formal`` now runs up to eight tasks at once
(``FORMAL_JOBS``) and allows each 900 s (``FORMAL_TIMEOUT``).

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - depth
     - result
     - time (s)
   * - ``side_write``
     - abc bmc3
     - 18
     - pass
     - 815
   * - ``rmw_data_pass`` (the replaced rule)
     - abc bmc3
     - 18
     - pass
     - 930
   * - ``fill_s0``
     - abc bmc3
     - 18
     - pass
     - 807
   * - ``evict_reach``
     - smtbmc, Yices, cover
     - 30
     - not finished: stopped at step 21, with the eviction covers not yet
       reached
     - (2,614)
   * - ``evict_one_writer``
     - abc bmc3
     - 30
     - not finished: no failure up to cycle 22, stopped after 3,600 s
     - (3,600)
   * - ``evict_dirty``
     - abc bmc3
     - 30
     - not finished: no failure up to cycle 22 with the first form of
       ``DirtyKept``, stopped after 3,600 s
     - (3,600)

The first run of ``side_write`` failed at cycle 16 on a misaligned AMO: a
thread's AMO completed in S2 while the write half of its own previous AMO to
the same word went out as a side write. A misaligned AMO completes with the
error flag and no effect, so it reads nothing that matters, and the checker
now leaves misaligned passes out. A directed test of back-to-back AMOs and
SCs of one thread to one word (``rmw_back_to_back``) passes, and there each
aligned follower replays until the write half ahead of it is done.

The ``evict_reach`` run had reached, from the narrowed start, a taken
request at cycle 4, the first L2 request and two busy MSHRs at 9, CompData at
11, an exclusive grant of the watched line at 12, and the first CompAck and
wake at 16, when it was stopped while checking step 21. Whether the eviction
covers fall within depth 30 is therefore open. The
first form of ``DirtyKept`` also counted a write-back buffer that had not
loaded its line yet. Simulation showed that such a buffer is dropped when a
snoop takes the line first, so the checker now counts a buffer only once it
has loaded the line. The ``evict_dirty`` run above used the first form, and
the final form has been run in simulation only.

``rmw_data_pass`` passed at depth 18 only because no SC or AMO meets an owed
snoop data pass within 18 cycles of reset. The task now runs the two
properties of the word lock ordering as ``word_lock``, which has not been run
as a proof. Its two assertions were elaborated with the formal front end only.

A time includes reading and preparing the design, about 40 s, and writing the
counterexample trace of a failure. ``line_pending`` needed 580 s at depth 18,
so it runs at 17. Its property failed at cycle 17 on the design before commit
6730250: a store whose S1 matched an MSHR in the cycle of that MSHR's shared
fill became a second MSHR for the line, in an unreserved way, while the line
sat in S in the other way. That commit ignores a miss match on a line whose
fill is in S2, and the proof has passed since.

``credits_out`` failed at cycle 5 on the design before commit 50771b1. A
credit that the home returned in the first cycle that ``l1_active_o`` and
``l2_active_i`` were both high was dropped, because the links counted credits
only from the next cycle, so the home counted one credit more than the block
held, for good. That commit counts the credit. In the run above the proof
passed while ``formal/proofs.list`` still named it a known issue, so ``make
formal`` reported it as a failure; the list has been updated since.

Known issues
~~~~~~~~~~~~

No proof fails. A failing proof stays in ``formal/proofs.list`` marked
``known-issue``, so ``make formal`` reports it without failing, and fails
once it passes, so that the list gets updated.

Not done
~~~~~~~~

- The line, MSHR, credit and single-writer proofs are bounded. ABC's ``pdr``
  was tried on them outside ``make formal``: ``credits_in`` and
  ``credits_limit`` had no answer after seven and eight minutes, and
  ``mshr_one_line`` none after two, when it was stopped. That counts as no
  result.
- The proofs from reset at depth 17 and 18 reach no dirty eviction, no
  second fill into a set and no finished way sweep. Those at 21 and 28 may
  reach some of these, but no cover shows which. The ``evict_*`` tasks reach
  a dirty eviction only through the narrowed start, so an eviction that
  follows other traffic (a sweep, a CBO, a line stolen by a snoop first) is
  not covered by them.
- ``DirtyKept`` and ``DirtyOnce`` read the write-back buffers and the snoop
  table through the hierarchy, and name the snoop table's and the buffers'
  states by their encodings, so a change of those encodings needs the
  checker changed with it.
- The home keeps no directory, and the peer is seen only through one
  watched line at a time.
- Every property of ``mkl1_props`` also runs as a concurrent assertion in the
  top-level testbench, through ``formal/mkl1_props_bind.sv`` in
  ``dv/tb/mkl1_tb.f``. With the team simulator they hold in every test of
  ``dv/tests/top.list`` (``make test-top``, both builds). ``snoop_latency``
  stops early on the design's ``PipeOneHitWay`` assertion, on main as merged
  here too, so the checker is not exercised past that point in it. Verilator ran the full-build tests of the list before
  the last merge of main and the last two changes to the checker (the SCs a
  hold wakes, and the write-back buffer's loaded state), with the same
  result, and sixteen of them again afterwards on a binary that still had the
  earlier checker, where ``hold_table`` fails only on ``ScHoldKept``.
- ``OneWriter`` watches the first line that misses. The harness's home
  answers a CleanUnique with Comp only while it has sent no SnpUnique, so an
  upgrade granted by Comp after a snoop of another line is not exercised.

Error path
----------

Bit errors are planted in the arrays by the testbench's backdoor
(``dv/tb/mkl1_tb_backdoor.sv``). It reads and writes the behavioural array of
the RAM wrapper in every data bank and tag RAM, after the falling clock edge,
and changes no port or behaviour of the design. Simulation always runs the
behavioural array, because the SRAM macros are used in synthesis only, so
the backdoor needs no path into a macro model. A test finds a stored word by
its value, which must occur exactly once in the banks of its word group, and
takes its way from the bank (word i of a group for way v lives in bank
(i + v) mod ways), which the tag of that way must confirm. A tag is found by
its value among the ways of its set.

A single-bit error changes nothing that the reference checker expects, so the
checker is not told of it. A double-bit error is told to it as poison of the
word, and a tag error on a dirty line as the loss of that line. The tests
take their expected registers, link words and outcomes from Marikina-L1D
interface, section Errors, and the backdoor. The scrub is seen in the array:
the entry must return to its value from before the flip.

The tests are in ``dv/tests/mkl1_err_tests.svh`` and run on the full build
unless the name says minimal. Results are from ``make test-top-poppy`` and
``make test-top-verilator`` with ``TEST_FILTER='^err_'``.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - planted and checked
     - result
   * - ``err_correct_core``
     - single-bit errors (data and check bits) read by a load, an LR, an AMO
       and an SC that merges over the word: corrected result, scrub within 64
       cycles, counts, status, log, ``irq_o``
     - passes in both simulators; kills mutant row 24
   * - ``err_correct_link``
     - single-bit errors read by SnpShared, SnpUnique and an eviction:
       corrected word on the link, report, scrub after SnpShared
     - passes in both simulators
   * - ``err_scrub_race``
     - DR-2: a store of another thread leads or trails a corrected load by
       -8 to +5 cycles over 28 rounds; the word must end with the store and a
       good check code, and the run fails unless some round drains the store
       between the corrected read and the scrub and some round scrubs first
     - passes in both simulators; 4 of 28 rounds put the drain between the
       read and the scrub (seed 1)
   * - ``err_uncorrectable_core``
     - double-bit errors read by a load, an LR, an AMO and an SC: error flag,
       the word still uncorrectable on the next read, report and interrupt
     - passes in both simulators
   * - ``err_uncorrectable_link``
     - double-bit errors read by SnpShared and by an eviction: poison on the
       word alone, report and interrupt
     - passes in both simulators
   * - ``err_tag_parity``
     - a tag bit and the parity bit of clean lines, a tag bit of a dirty
       line, and a clean line found by a SnpUnique lookup: the line fetched
       again or lost, snoop answers, report
     - passes in both simulators
   * - ``err_tag_parity_minimal``
     - the same on the minimal build, where nothing may be reported
     - passes in both simulators
   * - ``err_tag_upgrade``, ``err_tag_upgrade_minimal``
     - R2-3: a tag error on a line in SM_A; the tag rewritten from the MSHR,
       no new read of the line, the store seen after FENCE
     - passes in both simulators
   * - ``err_retire``
     - threshold 4 written with a low-byte strobe, four corrected errors in
       clean lines of way 6 while every thread runs and the peer snoops, 24
       dirty lines in the way; the way leaves ``WAY_ENABLE``, dirty lines are
       written back, busy falls, status, interrupt, counts; no tag of the way
       changes under misses until it is enabled, then misses allocate in it
     - passes in both simulators
   * - ``err_registers``, ``err_registers_minimal``
     - ``PSTRB`` on ``MAINT_ADDR``, ``ERR_RETIRE_THRESHOLD``,
       ``ERR_IRQ_ENABLE`` and ``ERR_STATUS``; the log keeping its first
       error, freed by a write of ``ERR_STATUS``, and the next error logged;
       ``irq_o`` masked and unmasked; in the minimal build every error
       register reads zero
     - passes in both simulators
   * - ``err_poison_hit``
     - every word of every fill poisoned, half of the lines shared with the
       peer; loads of every word from the array and after a byte store merged
       into one word must all carry the error flag
     - passes in both simulators
   * - ``err_code_sweep``
     - all 2,556 double-bit and 72 single-bit errors of one stored word, each
       read by a load: error flag for every double, the good value and a
       scrub for every single, exact counts
     - passes in both simulators
   * - ``err_random_1``, ``err_random_2``, ``err_random_double``
     - random traffic of every kind with the peer, and single-bit errors
       planted blind in the busy sets every 4 to 12 cycles; the last with a
       fifth of them double-bit and the peer reading only. No bit is planted
       in a word that is already uncorrectable, which would take it past
       what the code detects
     - passes in both simulators

Reference checker
-----------------

The checker in ``dv/ref`` keeps, for every word that the tests touch, the
writes that may still be read, a partial coherence order between them and a
window of cycles in which each became visible. Every load, LR and AMO result,
every peer read, every CompData beat and every word of write-back or snoop
data is a read that must be explained by these writes. We check each read by
these rules:

.. list-table::
   :header-rows: 1

   * - rule
     - what it refuses
   * - candidates
     - a byte whose value no write that the reader may still see produced
   * - visibility
     - a write older than one that was visible before the read started, or
       one that became visible only after the read ended (a load's own
       buffered store excepted)
   * - program order
     - a read by a thread or the peer of a write older than its own last
       write to the byte. A load that does not return its thread's last
       store to a byte shows that this store was visible by the load's end
       and is older than what the load returned.
   * - one point
     - an aligned read whose bytes cannot all come from one point of the
       coherence order, so a single-copy atomic read never mixes a newer
       write on one byte with an older one on another. Only a byte that a
       load may have taken from its store buffer is exempt, and that is the
       thread's youngest store to the byte while it may still be buffered.
   * - lower bound
     - a read by a thread or the peer of a write that is older than every
       write its last read of that byte may have returned, so once a value
       has been seen an older one never is
   * - atomicity
     - a write of another source between an AMO's or SC's read and its write
   * - poison
     - the error flag on a read while no poison may stand in this cache's
       copy of the word, a poison bit on write-back or snoop data for a word
       that no poison reached, and data without the error flag from a word
       whose fill carried poison and that no later full-word write can have
       replaced (bytes of the reader's own pending stores excepted)

A byte matched by several writes keeps all of them as candidates. The one
point rule narrows the candidates of every byte against those of the other
bytes, and the lower bound is the set that remains. A byte with one
candidate left is picked. A byte with several still places writes, as long
as none of its candidates can be a retired write, a reset base or a buffered
store: the writes at or before all of its candidates lie at or before the
read's point and were visible by the read's end, the writes after all of
them lie after the point, and the picked writes of the read's other bytes
lie between. A later write or read of the same thread or the peer follows
every write that lies before all that its last read may have returned. The
end-of-test line of every run prints how many reads were checked and how many
bytes stayed ambiguous.

Poison is followed per copy of the word, from what the ports show and from
the tests that plant double-bit errors:

- This cache's copy may hold poison from a fill whose word carries the poison
  bit, or from a planted error, until a clean fill replaces the copy or a
  full-word write made after the poison is visible. A read may complete with
  the error flag only while its copy may hold poison, or when a clean fill
  replaced a poisoned copy after the read started.
- The home's copy, which the peer reads, follows the last poison bit of the
  word on either data link, and a full-word peer write makes it good. The
  peer model has no error flag, so a peer read of a word whose home copy
  may be poisoned is counted and not checked.
- Every peer write is kept as a write, also after poison. A partial peer
  write leaves the word poisoned, so the next fill carries poison again and
  a read completes with the error flag. A full-word peer write replaces the
  poison, and reads after it must return that write or a later one.

A run that accesses memory and checks no read fails. A run that accesses no
memory at all (``err_registers_minimal``) prints that no read was checked.
In a Verilator run of the whole top-level list, every test printed the
checker's count line, and only that test printed the note.

Besides the list, we ran 47 probes in the simulator: ``random_hot``,
``random_mix``, ``random_long``, ``random_stores``, ``random_set_conflict``,
``random_peer``, the order tests, ``amo``, ``lrsc_loop``, ``maint_random``,
``reset``, ``err_poison_hit`` and the random error tests at other seeds,
most with the random peer, poisoned fills or both, two on the minimal
build. All passed except seed 8 of ``random_hot`` with the peer,
with and without poisoned fills, which lost a store in the design and is
now in the list as two known-issue tests (Marikina-L1D known issues).

``err_random_double_peer`` runs the random double-bit error test with the
testbench's random peer (``+peer_pct=10``), which writes whole or partial
words of the lines this cache has seen while the plants go on. The checker
counts the peer writes to words that poison had reached and the core reads
of those words after such a write, and ``+ref_poison_peer_writes=2`` fails
the run below two of either. ``make test-top-poppy`` at seed 4 counted 7 and
17, and ``make test-top-verilator`` 6 and 24.

The ambiguous bytes below come from single runs in the simulator on the same
design and seeds, with the checker before the present rules (commit cd04ae4)
and with the present one.

.. list-table::
   :header-rows: 1

   * - test
     - ambiguous bytes before
     - ambiguous bytes now
   * - ``order_narrow``
     - 6,638
     - 6,498
   * - ``order_narrow_conflict``
     - 11,399
     - 11,287
   * - ``order_same_word``
     - 86
     - 29
   * - ``random_long``
     - 151
     - 151
   * - ``amo``
     - 289
     - 289
   * - ``random_mix_1``
     - 16
     - 16

The ``order_narrow`` and ``order_same_word`` tests write only the bytes 5A
and A5, so nearly every byte matches many writes and only the order rules
tie a read to its write. In ``order_narrow`` the checker before dropped 24
writes for lack of room, and the present one none, because the added order
lets it retire overwritten writes sooner.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``make checker-bugs`` runs two sets of checks, each once with the checker
before the order rules (commit 941b8ce) and once with the present one. It is
outside CI.

The first set is hand-made traces fed straight into the checker
(``dv/unit/ref``, also the unit test ``ref_checker``). The numbers are the
checker's own error counts. Commit cd04ae4 holds the checker before the
program order, placement and poison rules. Its column and the present one
come from ``make checker-bugs CHECKER_BASE=cd04ae4``, and the column for
941b8ce from the same traces run by hand in Verilator.

.. list-table::
   :header-rows: 1

   * - trace
     - expected
     - 941b8ce
     - cd04ae4
     - now
   * - thread 1 stores A, B, A, B, thread 0 reads B, A, B, A
     - refused
     - 0
     - 8
     - 8
   * - the same stores, thread 0 reads A, B, A, B
     - taken
     - 0
     - 0
     - 0
   * - stores A, B, A, a read of B on the low half and A on the high half
     - refused
     - 0
     - 4
     - 4
   * - the same stores, whole reads of B and then A
     - taken
     - 0
     - 0
     - 0
   * - A, then B on the low half, a read of B low and A high
     - taken
     - 0
     - 0
     - 0
   * - B, A, then B on the low half, a read of A low and B high
     - refused
     - 0
     - 4
     - 4
   * - a thread's own buffered byte next to another thread's visible store
     - taken
     - 0
     - 0
     - 0
   * - thread 0 stores A, loads A (its own or thread 1's visible A), stores
       B, and loads A again
     - refused
     - 8
     - 0
     - 8
   * - thread 0 stores A and loads thread 1's visible B, then thread 2
       loads A
     - refused
     - 8
     - 8
     - 8
   * - the same, with thread 2 loading B
     - taken
     - 0
     - 0
     - 0
   * - stores A, B, A, a read of A, then a read of the initial value
     - refused
     - 0
     - 0
     - 8
   * - the same, with the second read of A
     - taken
     - 0
     - 0
     - 0
   * - stores A, A over the word and B on the low half, a read of A high
       and B low, then a read of the initial high half with B low
     - refused
     - 0
     - 0
     - 4
   * - a poisoned fill, a full-word peer write, a clean fill and a load of
       the peer's value
     - taken
     - 8
     - 8
     - 0
   * - the same, with the load completing with the error flag
     - refused
     - 0
     - 0
     - 1
   * - a poisoned fill, a peer write of the low half, a poisoned fill and a
       load with the error flag
     - taken
     - 0
     - 0
     - 0
   * - write-back data with a poison bit on a word that no poison reached
     - refused
     - 0
     - 0
     - 1
   * - a store and a FENCE with no read before the end of the run
     - refused
     - 0
     - 0
     - 1
   * - no access before the end of the run
     - taken
     - 0
     - 0
     - 0

The trace of a thread's own buffered store and thread 1's B was already
refused, because the earlier checker ordered a thread's store before its
next read. The trace of thread 0's two stores was refused by the checker of
941b8ce and taken by that of cd04ae4, which lost the order of a thread's
stores once a read in between had several candidates.

The second set is the one-line faults of ``dv/ref/checker_bugs.tsv``, each
planted in a copy of ``rtl/`` by the mutant runner and run against one test.
These are deliberate test bugs on a copy, never in the design. "Same run"
means the run took exactly the cycles and counts of the unchanged design, so
the fault never acted in that test.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - test
     - checker before
     - checker now
   * - 1
     - store buffer drains any ready entry, not the oldest
     - ``order_narrow``
     - fails on a store buffer assertion, 0 checker errors
     - the same
   * - 2
     - store buffer drains the youngest ready entry first
     - ``order_same_word``
     - passes, same run
     - passes, same run
   * - 3
     - the same fault
     - ``order_narrow_conflict``
     - watchdog
     - watchdog
   * - 4
     - same-thread forwarding takes the oldest entry's byte
     - ``order_narrow``
     - passes, same run
     - passes, same run
   * - 5
     - a store coalesces into the oldest entry of its word
     - ``order_same_word``
     - passes, same run
     - passes, same run
   * - 6
     - every snoop data pass reads a write-back buffer
     - ``order_narrow``
     - passes, same run
     - passes, same run
   * - 7
     - no replay when a line is removed under a pending access
     - ``order_narrow_conflict``
     - passes, same run
     - passes, same run
   * - 8
     - an owned-mark clear names way 7
     - ``order_narrow``
     - passes, same run
     - passes, same run
   * - 9
     - the fill capture register keeps word 0
     - ``order_narrow_conflict``
     - passes, 0 checker errors
     - the same
   * - 10
     - the MSHR request mask is never registered
     - ``order_narrow_conflict``
     - passes, 0 checker errors
     - the same
   * - 11
     - a line-state write of I leaves S
     - ``order_narrow_conflict``
     - fails on a line-state assertion and 46,825 checker errors
     - fails, 47,646 checker errors
   * - 12
     - another line-state write of I leaves S
     - ``random_peer_1``
     - passes, same run
     - passes, same run

The traces show that the new rules refuse what the old checker took. None of
the faults tried on the design separates the two checkers: where a fault acts
in its test, a design assertion or the watchdog stops the run, or both
checkers find its data wrong, and most of them never act in these tests.

Corner cases
------------

Each corner case of the requirements has a test that counts, from the core
and link transfers alone, how often its case happened, and fails below a
stated count. The counts are printed at the end of the run as ``corner:``
lines. The figures below are from ``make test-top-poppy`` at seed 1 unless
the list gives another.

.. list-table::
   :header-rows: 1

   * - test
     - what is counted
     - required
     - counted
   * - ``snoop_fill_race``
     - a SnpUnique to a line that arrives after the line's CompData and
       before a load parked on the line and woken by that fill has completed
     - 4
     - 17 (5 with ``+l2_latency=12``)
   * - ``merge``
     - a load parked on a line and a later store of another thread to it,
       both before the fill, with one read request; and the store's
       ownership shown as that read being ReadUnique or as a CleanUnique
       after the fill
     - 6 and 6
     - 12 and 12 (the same on the minimal build)
   * - ``merge_busy``
     - the same, with four MSHRs busy at once
     - 16 and 16
     - 32 and 32
   * - ``way_disable_fill``
     - a way disable written while a read of a thread that may allocate only
       in that way is out with no data back
     - 4 (every round)
     - 4
   * - ``lrsc``
     - an LR, a request of another thread, a SnpUnique answered, and the SC
       failing; and the same with only SnpShared and the SC succeeding
     - 4 and 4
     - 4 and 4
   * - ``lrsc_loop``
     - the same, in the LR/SC loops of eight threads
     - 2 and 2
     - 28 and 7
   * - ``evict_snoop_race``
     - a snoop to the dirty victim of thread 0, which may allocate only in
       way 0, after the evicting load is taken: before the victim's read
       shows (no WriteBack follows, and the snoop came no later than the
       evicting read request), in a write-back buffer before WriteBack, and
       between WriteBack and WbAck
     - 2, 2 and 2
     - 2, 14 and 4
   * - ``hold_table``
     - a snoop to a held line that arrives while every thread holds an LR
       line taken less than 16 cycles before and not yet followed by its SC;
       a snoop to a held line while at least five fill holds are live (an
       upgrade pass less than 16 cycles before, shown by its wake, whose
       woken SC has not completed)
     - 4 and 2
     - 8 and 3

The home sends no snoop between CompData and CompAck, so the snoop that
``snoop_fill_race`` counts comes after the CompAck, while the woken loads
are still in flight and the line is held. The eviction windows are told
apart by what the links show: the eviction read itself is not visible.

The merge tests have the peer read every line first, so the home grants the
load's fill in S and the store's upgrade shows on the links. With an E grant
the store upgrades silently. The ``lrsc_loop`` test sends a peer read in the
cycle after an LR completes once an SC has succeeded since its last read.

``hold_table`` also checks that every snoop to a held line starts its answer
(SnpResp without data, or the first data beat) within 24 cycles of its
arrival, and that every parked load completes within 64 cycles of its fill.
In the run above the worst were 18 and 12 cycles. It alternates two kinds
of round. In one, eight LRs on eight lines in consecutive cycles give eight
LR holds. In the other, the peer reads every thread's line first, so each
thread's LR and SC make eight upgrades, and once all eight SCs have parked
the test lets the core offer a request in only one cycle in twenty, so no
woken SC ends its hold early. The peer's access is sent once a round has
its holds. The progress bound is not applied in the upgrade rounds, where
the test holds the core back.

At the ports the upgrade passes come about one every three cycles, and fills
with data about one every 3.5 cycles, so no more than six 16-cycle fill
holds were live at once. By the rework's rule that a new pass leaves four
entries free, five live holds is where new passes wait. In a Verilator
coverage run of ``hold_table`` on this branch merged with the hold table
rework, ``LrHoldEveryThread`` was hit 144 times, ``FillHoldsAtLimit`` 16
times and ``FillHoldTableFull`` never. On the design before that rework its
one cover point, every hold entry in use, was never hit either.

Progress and holds
------------------

These tests take the progress bounds of Marikina-L1D interface, section Line
holds, and the hold tables of Marikina-L1D architecture, section Holds, to
the ports. Each counts its case from the core and link transfers alone and
fails below a stated count. The counts are printed at the end of the run as
``progress:`` or ``review3:`` lines. The figures below are from ``make
test-top-poppy`` at seed 1, and ``make test-top-verilator`` gave the same.

.. list-table::
   :header-rows: 1

   * - test
     - what is counted
     - required
     - counted
   * - ``hold_table_full``
     - rounds in which the ports show eight fill holds live at once (a wake
       less than 12 cycles ago whose woken request has not completed), and
       woken upgrade SCs that succeeded
     - 8 and 96
     - 0 and 96, a known issue
   * - ``lrsc_peer_loops``
     - SCs of this cache that failed with a SnpUnique of their line between
       their LR and their outcome, and peer SCs that went through
     - 24 and 24
     - 167 and 193
   * - ``miss_side_write_stream``
     - rounds in which the miss was taken while a side write of the stream
       was in flight on its victim way (an AMO taken up to four cycles
       before, a store up to twelve)
     - 18 of 36
     - 36
   * - ``r3_01_woken_load_amo_stream``
     - woken loads, and their re-issues taken one to three cycles, and
       exactly two cycles, after a completed AMO of the line
     - 48, 36 and 24
     - 48, 42 and 27

``hold_table_full`` parks four loads whose threads wait 20 cycles after their
wake (``wake_delay``) and four SCs on their CleanUnique. The home holds every
answer of a round until all eight requests are in, sends the four CompData,
and then the four Comps in consecutive cycles. The wakes of two fills still
that woke a thread still came at least three cycles apart, and at most four
fill holds were live at once as the ports show them. Marikina-L1D known
issues gives the reason.

``lrsc_peer_loops`` gives each thread its own line, because the bound is
stated for one thread of this cache on a line. The peer visits the eight
lines in turn. The longest run of failed SCs on a line across both caches
was one. One thread lost 130 SCs in a row to the peer, whose SCs all went
through, and finished 62 of its 64 increments in its 200 tries. The bound
of the interface allows this.

``miss_side_write_stream`` disables ways 1 to 7, so every miss of a set
evicts way 0, and runs a stream of AMOs or sub-word stores from threads 1
to 3 to line X in way 0 while thread 0 misses on another line of the set.
X is clean in two rounds of three. The read of the miss went out at most 47
cycles after the load was first presented, with up to eight replays while
an ownership request of the stream for X was out, and every woken load
completed at most 15 cycles after its fill. The reference checker saw the
stream's data survive the eviction. The minimal build gives the same
figures.

SC re-issue
~~~~~~~~~~~

The bound of three SC failures in a row holds only while the block takes
every SC woken by its own upgrade within 12 cycles of the wake. The
testbench core presents a woken SC ahead of its round robin, and a watch in
the testbench checks the premise in every test. It counts an SC as woken by
its upgrade when a Comp or CompData for its line arrived between its park
and its wake, and fails the run when the block has not taken it 12 cycles
after the wake. A test that throttles the core (``issue_pct`` below 100)
delays woken requests on purpose. Its core keeps the plain round robin, and
the watch only counts its late SCs. Each run prints the figures as an
``sc_reissue:`` line. On a copy of the testbench whose core held every woken
SC back for 14 cycles, the watch failed ``lrsc_loop`` and
``lrsc_peer_loops`` at their first such SC with the team simulator.

.. list-table::
   :header-rows: 1

   * - test
     - SCs woken by their upgrade
     - latest re-issue after the wake
     - late, with the core throttled
   * - ``lrsc_loop``
     - 159
     - 10 cycles
     - none
   * - ``dr03_chained_holds``
     - 20
     - 8 cycles
     - none
   * - ``lrsc_peer_loops``
     - 193
     - 3 cycles
     - none
   * - ``hold_table_full``
     - 96
     - 2 cycles
     - none
   * - ``hold_table``
     - 80
     - 1 cycle
     - 69, up to 224 cycles
   * - ``model_sc_reissue_hold``
     - 28
     - none unthrottled
     - 5, up to 22 cycles

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, planted as deliberate
test bugs in a copy of ``rtl/`` and never in the design. Each row gives the
file and line, half of them in control logic, the operator, the old and new
text, the test that must catch the fault and its CI mark. The lines were drawn
once with ``shuf`` by ``dv/mutants/draw.py`` from a fixed random source, and
later draws only add rows. A row leaves the table only when its mutant does not
build or its line is gone. ``make mutants`` runs every row marked ``yes`` or
``waived`` with ``dv/mutants/run_mutants.sh``: it runs each row's test on the
unchanged design first, applies the row to its own copy, runs the test again
and prints one line per row and a summary. A build error or a wall-clock
time-out is no kill. The testbench's cycle watchdog is.

A row whose test is ``eqy`` is not run. Instead, ``eqy`` proves the mutated
module equal to the design's with the row's script ``dv/mutants/m<id>.eqy``,
and only a completed proof counts. A ``waived`` row runs its test and may
survive, and ``make mutants`` then reports it as waived.

The eight rows that survived every test tried were settled as follows.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - settled by
   * - 8
     - the request link's turn between write-back buffers and MSHRs also
       flips in cycles without a send
     - waived
   * - 9
     - the park flag of the fill capture is set in every pass, not only in a
       core pass
     - proved equivalent by ``eqy`` (``dv/mutants/m9.eqy``): the capture takes
       the flag only together with a park, which only a core pass makes
   * - 12
     - the two wake-history entries of thread control come out of reset
       valid
     - ``thread_ctrl_reset``, a unit test of thread control with a wake event
       on its inputs through a one-cycle reset and a park on the same line
       right after it. At the top it cannot fail, because the reset
       synchronizer holds the block in reset for two clock edges, while the
       miss queue drives no thread in its wake event
   * - 15
     - the fill capture records word 0 instead of the parked load's word
     - ``capture_words``: eight threads park on one line, each on a word other
       than word 0, the peer writes the line near its fill and the core
       re-issues at half rate against an 80-cycle L2. Every parked load must
       complete within 64 cycles of its line's fill
   * - 24
     - the scrub records word 0
     - ``err_correct_core``, one of the error-path tests
   * - 30
     - the MSHRs' request pick is fixed-priority instead of round robin
     - waived
   * - 31
     - a CBO invalidate of a clean line does not report the line as removed
     - ``removal_refill``: LR, a CBO invalidate of the line by another thread,
       a load that brings the line back, then the SC, which must fail
   * - 34
     - a tag parity drop clears the owned marks of way 7 instead of the
       dropped way
     - ``parity_owned``: a write prefetch brings the line in M, owned stores
       wait behind a missing store, a tag parity error drops the line, and
       the stores must still be visible after the thread's FENCE. The test
       flips the parity bit in the behavioural tag RAM through
       ``dv/tests/mkl1_tag_flip.sv``

After main was merged at commit f47bf25 the table was run again. Every row's
line was still found, so no row was removed and none was drawn. In that run
(``make mutants`` with the simulator, every row but 9) 27 rows were killed, rows 8 and
30 survived as waived, and none survived otherwise. That run took about 8
minutes on the shared machine under a load average of about 50. Row 9's proof
was run on its own (``MUTANT_SELECT=9``): ``eqy`` proved all 2,630
partitions of ``mkl1_pipe_s2`` equal in 1,050 s under the same load, which
``make mutants`` allows 30 minutes (``MUTANT_EQY_TIMEOUT``).

Main was merged again at commit 1e5df7d, with the pipeline restructure and
the new hold tables, and the table was run once more (every row, with row
9's proof cut short). The lines of rows 6 and 18 in ``mkl1_thread_ctrl.sv``
are gone, so both rows left the table, and ``dv/mutants/draw.py --count 2
rtl/mkl1_thread_ctrl.sv`` drew rows 35 and 36 in their place. Row 35 is
killed by ``rv2_case5_merged_park`` (watchdog) and runs in CI. Row 36 (the
default wake condition of a thread with no park reason stuck at 0) survives
that test and has no killing test yet, so it is not run in CI. Row 15 no longer runs
in CI, because its test ``capture_words`` now fails on the design itself
(parked loads completing up to 130 cycles after their fill) and is listed as
a known issue. Row 9's proof was not repeated on the merged design.

The cause was a woken load that had its captured word but replayed on the
pass ahead of it, and lost the capture with the replay. Once that was fixed,
``capture_words`` passed again (worst 31 cycles after the fill) and row 15,
run on its own (``make mutants MUTANT_SELECT=15``), was killed by it, so it
runs in CI again.

In the CI run of the integrated design, after the error paths, the hazard
fixes and the faster miss and error units joined, the lines of rows 11
(``mkl1_err_status.sv``) and 26 (``mkl1_apb_regs.sv``) were gone, so both rows
left the table, and ``dv/mutants/draw.py --count 2 rtl/mkl1_err_status.sv
rtl/mkl1_apb_regs.sv`` drew rows 37 and 38. Run on their own, row 37 was
killed by ``err_retire`` and row 38 by ``err_registers``, and both run in CI.
Row 31 survived that CI run because a new line with the same text had been
added nearer to its old line number, so the runner planted the fault there.
Its line number now names the line it was drawn on, and run on its own it is
killed by ``removal_refill`` again.

Rows 8 and 30 only change the order in which requests that are ready at once
take the request link: write-back buffers against MSHRs in row 8, and MSHRs
among themselves in row 30. Marikina-L1D interface leaves that order free and
gives no bound on the time a miss request waits for the link, so no check
from the specification can fail on either. Both would starve a requester
only while other requests stay ready in every cycle the link has a credit,
which the MSHR count and the write-back buffers' own limits end.
