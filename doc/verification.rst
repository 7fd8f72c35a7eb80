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
Yosys's ``read_slang``, and prints one line per task with its engine, depth,
wall-clock time and CPU time, and the step at which each cover was reached.
CI runs it.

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
once the grant is back to I with no request open and no dirty copy of the
line is held, so a bounded run watches the first lines that miss. A
WriteBack and a snoop answer take the grant back before their data leaves,
so the watch stays on the line until its last data beat is on the link.

Start at an eviction
~~~~~~~~~~~~~~~~~~~~

The proofs from reset reach no dirty eviction within the depth they can
afford. The ``evict_*`` tasks therefore start from a state just before one.
``formal/mkl1_formal_evict.sv`` wraps the harness and drives a fixed run for
its first 31 cycles, all in set 0:

- thread 0 stores to word 0 of line A, and once line A is dirty, thread 1
  loads word 0 of line B, and once that fill is done and thread 1 is awake,
  word 0 of line C, which must evict line A;
- ``l2_active_i`` is high from the first cycle after reset, the home returns
  every request and response credit its rules allow and no credit on the
  L1-to-L2 data link, answers the lowest pending MSHR with CompData as soon
  as it holds a data credit (S for ReadShared, M otherwise) and a write-back
  buffer with WbAck as soon as it holds a response credit;
- no snoop and no APB transfer comes.

The proof script simulates these 31 cycles with Yosys's ``sim`` command, with
the harness's assumptions turned into assertions, so a run that breaks a
rule of the harness stops the task. It then keeps the state the simulation
ends in as the initial state of the proof (``sim -w``). The RAMs and the
flops without reset start at zero in that simulation, which is one legal
choice of their free contents, so the start state is reachable from reset
and a failure found from it is a real one. At the first step of the proof,
``StartWatched``, ``StartDirty`` and ``StartRunDone`` assert that a line of
set 0 is watched (line A, whose ReadUnique was the first request), that a
dirty copy of it is held and that the run has ended. From there every input is free within the rules above, and the depth
of these tasks counts steps from cycle 31.

In the simulation the store is taken at cycle 2, its ReadUnique leaves at 7,
line A is dirty from 13, the load of line B is taken at 14 and filled at 21,
thread 1 is woken at 26, the load of line C is taken at 28, and line A carries
the evicting mark from 31. The start state therefore holds line A dirty and
marked for eviction, line B clean in the other way, thread 1 parked on the
miss of line C, and no credit yet on the L1-to-L2 data link, so the
proof decides when the eviction's data may leave and whether a snoop to line
A comes before, during or after it.

The cover tasks ``evict_reach`` and ``evict_refill`` show what the proofs
reach from this state. They keep the core and the APB master idle after the
start, because a cover found with fewer free inputs is still a run of the
full harness. Their covers are ``EvictWatchedLine`` (the WriteBack of line A), ``EvictBufferTaken`` (a
snoop takes line A's data from the write-back buffer), ``EvictDataLeft``
(the last data beat of line A on the L1-to-L2 data link), ``EvictSnoopAnswer``
(a snoop to line A is answered), and in ``evict_refill`` ``EvictFill`` (a
fill completes, which is the second fill into set 0) and ``EvictRefill`` (a
fill completes while the write-back buffer still owes line A's data).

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
   * - ``evict_lines``
     - ``LineOneWay``, ``LinePendingOneWay``, ``MshrOneLine``
     - as ``line_one_way``, ``line_pending`` and ``mshr_one_line``, from the
       eviction start
   * - ``evict_credits``
     - ``CreditsOutKept``, ``CreditsInKept``, ``CreditsInLimit``
     - as ``credits_out``, ``credits_in`` and ``credits_limit``, from the
       eviction start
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
``pdr``. The other properties are bounded model checking with ABC's
``bmc3``. From reset, a depth counts cycles from the first, reset cycle, and
a property holds in every cycle below it. The ``evict_*`` depths count
cycles from the start state at cycle 31. The ``reach_*``, ``evict_reach``
and ``evict_refill`` tasks are cover runs with Yosys-SMTBMC and Bitwuzla.
Each ends once all its covers are reached, and fails if one is not reached
within its depth.

The reach tasks show the traffic that the proofs from reset reach. Only
``reach_early`` runs the full harness. The others narrow it, because a
cover found with fewer free inputs is still a run of the full harness, so
the step found is an upper bound of the first step at which the full
harness reaches the cover:

- ``MKL1_NARROW_TRAFFIC`` keeps the APB master idle, brings the L2 side up
  at once and sends only doubleword accesses to word 0 of two lines of set
  0 (``reach_fill``, ``reach_snoop``, ``reach_ack``);
- ``MKL1_NO_CORE`` also keeps the core idle (``reach_snoop``);
- ``MKL1_ONE_LOADER`` lets only thread 0 load, and only from one line
  (``reach_ack``).

.. list-table::
   :header-rows: 1

   * - task
     - cover, step reached
   * - ``reach_early``
     - ``ReachTaken`` 4, ``OrderReached`` 8, ``ReachWake`` 8
   * - ``reach_fill``
     - ``ReachRequest`` 9, ``ReachTwoMshrs`` 10, ``ReachCompData`` 11,
       ``WatchExclusive`` 12
   * - ``reach_snoop``
     - ``ReachSnoopAnswer`` 12
   * - ``reach_ack``
     - ``ReachCompAck`` 16
   * - ``evict_reach``
     - ``EvictWatchedLine`` 5, ``EvictBufferTaken`` 5, ``EvictDataLeft`` 7,
       ``EvictSnoopAnswer`` 7
   * - ``evict_refill``
     - ``EvictFill`` 9, ``EvictRefill`` 9

The proofs from reset at depth 18 therefore cover one miss with its fill, a
second busy MSHR, the snoops around them and the first CompAck. Those at
depth 15 and 16 end before the first CompAck. None reaches a dirty eviction
or a second fill into a set. The ``evict_*`` proofs at depth 14 cover the
WriteBack of a dirty line, a snoop that takes its data from the write-back
buffer, the data leaving on the link and a second fill into the set, in
every order the free inputs allow, and four more cycles after the last of
these covers.

The figures below were measured by ``make formal`` on commit b6f7ff7,
eight tasks at a time, while other jobs on the shared machine kept its load
average between 7 and 80 on eight cores. Wall-clock times are therefore up
to several times the CPU times, and a task alone on an idle machine needs
about its CPU time. The CPU time of a task stopped at the limit leaves out
its prover, which was killed. A time includes reading and preparing the
design, about 60 s of CPU time, and for the ``evict_*`` tasks the
simulation of the run. The whole step took 19 min 42 s, with 26 min of CPU
time in all, and ended with 19 tasks passed and 3 failed.

.. list-table::
   :header-rows: 1

   * - task
     - engine
     - depth
     - result
     - wall (s)
     - CPU (s)
   * - ``reach_early``
     - smtbmc, Bitwuzla, cover
     - 9
     - every cover reached
     - 60
     - 58
   * - ``reach_fill``
     - smtbmc, Bitwuzla, cover
     - 13
     - no result: stopped at the 900 s limit
     - 900
     - 25
   * - ``reach_snoop``
     - smtbmc, Bitwuzla, cover
     - 13
     - every cover reached
     - 411
     - 56
   * - ``reach_ack``
     - smtbmc, Bitwuzla, cover
     - 17
     - no result: stopped at the 900 s limit
     - 901
     - 25
   * - ``line_one_way``
     - abc bmc3
     - 18
     - pass
     - 215
     - 69
   * - ``line_pending``
     - abc bmc3
     - 15
     - pass
     - 358
     - 70
   * - ``mshr_one_line``
     - abc bmc3
     - 16
     - pass
     - 677
     - 104
   * - ``credits_out``
     - abc bmc3
     - 18
     - pass
     - 76
     - 78
   * - ``credits_in``
     - abc bmc3
     - 18
     - pass
     - 319
     - 70
   * - ``credits_limit``
     - abc bmc3
     - 18
     - pass
     - 216
     - 71
   * - ``outcome``
     - abc pdr
     - unbounded
     - proved
     - 73
     - 69
   * - ``outcome_order``
     - abc pdr
     - unbounded
     - proved
     - 102
     - 85
   * - ``one_writer``
     - abc bmc3
     - 16
     - pass
     - 574
     - 96
   * - ``side_write``
     - abc bmc3
     - 18
     - pass
     - 216
     - 71
   * - ``word_lock``
     - abc bmc3
     - 16
     - pass
     - 415
     - 74
   * - ``fill_s0``
     - abc bmc3
     - 18
     - pass
     - 104
     - 70
   * - ``evict_reach``
     - smtbmc, Bitwuzla, cover
     - 12
     - every cover reached
     - 617
     - 93
   * - ``evict_refill``
     - smtbmc, Bitwuzla, cover
     - 12
     - no result: stopped at the 900 s limit
     - 900
     - 28
   * - ``evict_one_writer``
     - abc bmc3
     - 14
     - pass
     - 628
     - 108
   * - ``evict_dirty``
     - abc bmc3
     - 14
     - pass
     - 531
     - 111
   * - ``evict_lines``
     - abc bmc3
     - 14
     - pass
     - 488
     - 112
   * - ``evict_credits``
     - abc bmc3
     - 14
     - pass
     - 391
     - 85

An earlier run of the list took 26 min under a load average of 35 to 73.
It had ``line_one_way`` at depth 21, ``credits_in`` and ``credits_limit`` at
28, ``line_pending`` at 17, ``mshr_one_line``, ``one_writer`` and
``word_lock`` at 18, and ``reach_snoop`` and ``reach_ack`` on the two-line
traffic. Eight tasks hit the 900 s limit, every one of these but
``word_lock``, which passed at depth 18 in 651 s (207 s of CPU time). The
``evict_*`` proofs and the eviction covers passed in 400 s to 600 s. A
second run with the credit proofs and
``line_one_way`` at depth 18 still lost seven tasks to the limit, among them
``word_lock`` and the eviction cover task, whose six traces took minutes to
write. We then cut the other proofs from reset to depth 15 and 16, moved the
deeper credit checks to the eviction start (``evict_credits``), narrowed the
two slowest covers further and split the eviction covers into two tasks.
In a trial of ``reach_early`` on the two-line traffic, ``ReachWake`` was not
reached within depth 10, because a wake there needs a fill first, so that
task runs the full harness.

The first run of ``side_write`` failed at cycle 16 on a misaligned AMO: a
thread's AMO completed in S2 while the write half of its own previous AMO to
the same word went out as a side write. A misaligned AMO completes with the
error flag and no effect, so it reads nothing that matters, and the checker
now leaves misaligned passes out. A directed test of back-to-back AMOs and
SCs of one thread to one word (``rmw_back_to_back``) passes, and there each
aligned follower replays until the write half ahead of it is done.

``line_pending`` failed at cycle 17 on the design before commit 6730250: a
store whose S1 matched an MSHR in the cycle of that MSHR's shared fill
became a second MSHR for the line, in an unreserved way, while the line sat
in S in the other way. That commit ignores a miss match on a line whose
fill is in S2, and the proof has passed since, at depth 17 until it was cut
to 15. From reset the case is now reached only by ``evict_lines``, which
proves the same property through the fill of line C.

``credits_out`` failed at cycle 5 on the design before commit 50771b1. A
credit that the home returned in the first cycle that ``l1_active_o`` and
``l2_active_i`` were both high was dropped, because the links counted credits
only from the next cycle, so the home counted one credit more than the block
held, for good. That commit counts the credit.

Before the watch on a line was kept while its dirty data is held, the watch
ended in the cycle of the WriteBack request, so ``DirtyKept`` and
``DirtyOnce`` never followed the data through the write-back buffer to the
link, and a cover of a fill while the buffer still owed the watched line
could not be reached. The eviction covers now show both, and every
top-level test passes with the changed checker (see Not done).

Known issues
~~~~~~~~~~~~

No proof fails on the design. In the run above ``reach_fill``,
``reach_ack`` and ``evict_refill`` stopped at the 900 s limit under the
machine's load, with no result, so that run of ``make formal`` failed.
``evict_refill``'s two covers were reached at step 9 in ``evict_reach``
before the split, and ``reach_fill`` passed alone in 802 s (197 s of CPU
time). ``reach_ack`` reached its cover at step 16 after 4.5 min and then
spent the rest of the limit writing the cover's trace, which the prover
does for every cover reached and which took minutes under the load, so it
has not yet ended within the limit in any run. A failing proof stays in ``formal/proofs.list`` marked
``known-issue``, so ``make formal`` reports it without failing, and fails
once it passes, so that the list gets updated.

Not done
~~~~~~~~

- The line, MSHR, credit and single-writer proofs are bounded. ABC's ``pdr``
  was tried on them outside ``make formal`` on an earlier design:
  ``credits_in`` and ``credits_limit`` had no answer after seven and eight
  minutes, and ``mshr_one_line`` none after two, when it was stopped. That
  counts as no result. It was not tried from the eviction start.
- The ``evict_*`` tasks start from one state. An eviction that follows other
  traffic (a way sweep, a CBO, a clean victim, a line taken by a snoop
  before its eviction is chosen, two write-back buffers) is not covered by
  them, nor is anything later than 14 cycles after the start.
- ``word_lock`` passes, but no cover shows an SC or AMO meeting an owed
  snoop data pass within its depth, and the earlier task of the replaced
  rule passed at depth 18 only because the two never met. The proof may
  hold for the same reason.
- ``DirtyKept`` and ``DirtyOnce`` read the write-back buffers and the snoop
  table through the hierarchy, and name the snoop table's and the buffers'
  states by their encodings, so a change of those encodings needs the
  checker changed with it.
- The home keeps no directory, and the peer is seen only through one
  watched line at a time.
- Every property of ``mkl1_props`` also runs as a concurrent assertion in the
  top-level testbench, through ``formal/mkl1_props_bind.sv`` in
  ``dv/tb/mkl1_tb.f``. With the present checker, before the last merge of
  main, every test of ``dv/tests/top.list`` passed with both simulators
  (``make test-top-poppy`` and ``make test-top-verilator``, 124 tests each).
  After the last merge of main, ``make test-top-poppy`` ran the 133 tests of
  the list with the same checker. Every test passed except
  ``hold_table_full``, which fails as listed on its own progress check, and
  Verilator was not run again.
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
word, and a tag error on a dirty line as the loss of that line. In the
minimal build a flipped data bit is data, so the checker is told that the
word now holds an unknown value, as after a reset, and the test itself
expects the flipped value at the ports. The tests take their expected
registers, link words and outcomes from Marikina-L1D interface, section
Errors, and the backdoor. The rule that a snoop data read or an eviction
read reports only the first bad word of its line, and scrubs only that word
after SnpShared, is taken from Marikina-L1D architecture, section Errors and
counters, because the interface does not state it. The scrub is seen in the
array: the entry must return to its value from before the flip.

Each test counts the case it was written for and fails when the count falls
short: the retirements that met their refusal, the words left without a
scrub, the line read-outs seen on the link, the loads of a line between its
tag error and the rewrite, and the requests taken after the reset.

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
       fifth of them double-bit. The peer reads and writes words of the
       same lines. No bit is planted in a word that is already
       uncorrectable, which would take it past what the code detects
     - passes in both simulators; ``err_random_double`` counted 3 peer
       writes to words that poison had reached in the simulator and 1 in
       Verilator (seed 3)
   * - ``err_retire_refused``
     - way 6 reaches its threshold while a disable of way 1 is busy, while a
       whole-cache clean is busy, while its own disable is busy, and as the
       last enabled way, with every other thread running loads and stores.
       The refused bit is set, ``WAY_ENABLE`` and the disabled ways keep
       their values, ``ERR_STATUS`` bit 4 stays clear, the counts go on past
       the threshold, and no way change starts in the 200 cycles after. Each
       case must see at least one report in way 6 while the other operation
       is still busy
     - passes in both simulators; 3, 3, 3 and 2 reports in way 6 while busy
       (seed 1)
   * - ``err_scrub_full``
     - 24 corrected loads of 24 words in a burst from every thread. Every
       load returns the good word and is reported once, and every word ends
       either scrubbed or exactly as planted. The run fails unless some word
       is left without a scrub. Those keep their error for 200 cycles, then
       a load corrects, reports and scrubs each, or a partial store merges
       over the corrected word and reports it. A last load of every word
       finds no error
     - passes in both simulators; 17 of 24 words left without a scrub, no
       replays (seed 1)
   * - ``err_two_words``
     - errors in two words of a dirty line read out by SnpShared, SnpUnique
       and an eviction (two single-bit, a single-bit and a double-bit in
       either order), and a clean line with a single-bit and a double-bit
       error read by loads. Every word on the link is checked, poison must
       mark exactly the double-bit words, and only the first bad word is
       reported and, after SnpShared, scrubbed when single. The other bad
       word keeps its error until a load finds it, and a load reports only
       the word it reads
     - passes in both simulators; 8 of 8 read-outs seen
   * - ``err_two_words_minimal``
     - one data bit flipped in two words of a dirty line: a load, SnpShared
       data and WriteBack data carry the flipped words without poison,
       nothing is scrubbed, every error register reads zero, a threshold
       write is ignored and ``WAY_ENABLE`` stays full
     - passes in both simulators
   * - ``err_tag_busy``, ``err_tag_busy_minimal``
     - a tag error on a line in SM_A while every other thread streams hits,
       with loads of the line among them, and a slow L2 (300 cycles). The
       loads must hit with the right data, the tag is rewritten, the upgrade
       completes without another read of the line, and the error is
       reported once. Then a clean and a dirty line in two sets get tag
       errors found by back-to-back lookups: both lines are read again, the
       dirty data is lost, kinds 3 and 4 are reported once each and the
       first is logged. Last, a line in SM_A and a clean line get them the
       same way: the first is rewritten and kept, the second read again
     - passes in both simulators. With seed 1 the block took a request in
       every cycle from the tag error to cycle 1596, and the rewrite came in
       the next cycle, 208 cycles after the error was found and 81 before
       the Comp, with 36 loads of the line in between
   * - ``err_tag_two_upgrades``, ``err_tag_two_upgrades_minimal``
     - two lines in SM_A in different sets get tag errors found by
       back-to-back lookups: both tags must be rewritten, neither line read
       again, both stores kept, and two errors of kind 3 reported
     - passes in the simulator with seeds 1 and 2, since the second bad tag
       is reported at once and written by the fill pass of its Comp. It
       failed before that change: the second line was dropped after its
       Comp, its store was lost and the error was reported as kind 4
   * - ``err_reset``, ``err_reset_minimal``
     - errors found and reported (a single-bit, a double-bit and a tag
       error, in the minimal build the tag error only), more planted and
       left unread, then a reset while threads 1 to 7 run loads and stores.
       An APB read set up in the first cycle after the reset, every error
       register, ``COUNTER_CTRL`` and the error counter (3 before the reset)
       read their reset values and ``irq_o`` is low. Thread 0 waits
       for the reset and then loads every planted word, which must return
       the home's data without the error flag, and nothing is reported
       after the reset
     - passes in both simulators; the first request after the reset was
       taken 3 cycles after the release (seed 1)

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
the run below two of either. With the test's own peer operations writing
too, ``make test-top-poppy`` at seed 4 counted 13 and 22, and ``make
test-top-verilator`` 9 and 26.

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
These are deliberate test bugs on a copy, never in the design. Every build of
this set, the unchanged design included, is made with ``MKL1_NO_SVA``, so
that the design's assertions, the bound block properties and the
testbench's port assertions are left out and the checker alone judges the
run. The watchdog stays. A row may
carry a probe, an expression that the runner adds to the copy and that
prints a line in each cycle in which the fault acted. The table's last
column records which checkers reported errors, and ``make checker-bugs``
fails when a run differs from it. A test named ``name:seed`` is the test of
that name run with another seed.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - test
     - acted
     - 941b8ce
     - cd04ae4
     - now
   * - 6
     - every snoop data pass reads a write-back buffer
     - ``order_narrow``
     - no, same run
     - 0
     - 0
     - 0
   * - 7
     - a CBO invalidate does not report the line as removed
     - ``order_narrow_conflict``
     - no, same run
     - 0
     - 0
     - 0
   * - 8
     - an owned-mark clear names way 7
     - ``order_narrow``
     - no, same run
     - 0
     - 0
     - 0
   * - 9
     - the fill capture register keeps word 0
     - ``order_narrow_conflict``
     - the run changed
     - 0
     - 0
     - 0
   * - 10
     - the MSHR request mask is never registered
     - ``order_narrow_conflict``
     - the run changed
     - 0
     - 0
     - 0
   * - 11
     - an eviction's line-state write of I leaves S
     - ``order_narrow_conflict``
     - the run changed
     - 31,822
     - 33,166
     - 33,022
   * - 12
     - a tag parity drop's line-state write of I leaves S
     - ``random_peer_1``
     - no, same run
     - 0
     - 0
     - 0
   * - 13
     - the fill capture stays valid after the woken load completes
     - ``order_narrow``
     - 157 lookups found a capture of a thread no longer parked
     - 21
     - 6
     - 6
   * - 14
     - a load served from the fill capture takes bytes 4 to 7 from the array
     - ``order_narrow``
     - 3 responses equal to neither word
     - 0
     - 16
     - 9
   * - 15
     - the same fault
     - ``random_peer_1``
     - none (1 response before the last merge)
     - 0 (0)
     - 0 (4)
     - 0 (4)
   * - 16
     - the same fault
     - ``order_narrow:5``
     - 3 responses
     - 0
     - 0
     - 0
   * - 17
     - a snoop data pass ignores the word locks
     - ``order_narrow:3``
     - 21 data passes on a locked set
     - 0
     - 0
     - 0
   * - 18
     - an eviction read ignores the word locks
     - ``order_narrow_conflict``
     - 85 eviction reads on a locked set
     - 2
     - 2
     - 2
   * - 19
     - a snoop lookup reports the WriteClean buffer of a line that also has a
       WriteBack buffer
     - ``random_peer_2``
     - none (1 lookup, same run, before the last merge)
     - 0
     - 0
     - 0
   * - 20
     - the fill capture ignores its own thread's drains, so a woken load
       misses an older store of its thread that drained after the fill
     - ``order_narrow:2``
     - 4 drains into a captured word
     - 4
     - 0
     - 10

The numbers are the checker's own error counts. The column for 941b8ce and
the present one come from ``make checker-bugs``, and the column for cd04ae4
from ``make checker-bugs CHECKER_BASE=cd04ae4``, all on the same design.

Row 14 separates the checker of 941b8ce from both later ones, and row 15 did
so until the last merge of main. That merge made the testbench's core
present a woken SC first, and since then the fault of row 15 has not acted
in ``random_peer_1`` with seeds 1 to 4, so the row now records no catch. The
load returns a word made of the captured fill word and the array word. The
first checker reported nothing for these loads, and the later ones refused
them because no single point of the coherence order gives all the bytes.
Row 16 is the same fault in another seed, where three such responses went
unreported by every checker. The probe of rows 14 to 16 counts completed
loads whose response differs from both the captured word and the array
word, and such a word is still legal when every write of bytes 0 to 3 after
the capture came after the writes of bytes 4 to 7 that the array holds. We
have not checked whether that was so for these three. Row 13's probe counts
S2 lookups of any kind, and the probes of rows 17 and 18 count passes
granted while any word of the set was locked, which need not be in the
snooped or evicted line, so these three are upper bounds.

Row 20 separates the checker of cd04ae4 from the present one. The lost
store breaks the rule that one thread's accesses to one address take effect
in program order. The checker of 941b8ce failed the run with four errors on
later reads of the word by the peer and by two other threads, the checker of
cd04ae4 reported nothing, and the present one failed it with ten errors,
also on later reads of the word (a snoop data beat, a peer read and a load
of thread 7). None of the three refused the woken load itself.

Row 13 was also run on seeds 2, 3, 4 and 6 of ``order_narrow``, with the
checker of cd04ae4 as the later one. Both checkers failed every run, but the
later one reported fewer errors in each (21 against 32, 15 against 26, 2
against 3, 28 against 54). We have not compared the refused reads one by
one, so a stale read that only the checker of 941b8ce refuses cannot be
ruled out.

Rows 1 to 5, five store buffer faults, left the table when the store buffer
was rewritten and their lines were gone. Rows 7, 8, 10, 11 and 12 now name
their present lines. Row 7 had named a line that no longer held its text,
so the runner planted it on the nearest line with that text, the tag parity
drop of a snoop lookup, instead of the CBO invalidate it describes. Results
of row 7 before this table are from that other line. We did not plant a store buffer
drain order swapped between two words, because Marikina-L1D interface
(Memory ordering) lets stores of one thread to different addresses become
visible in either order before a FENCE. The runs above are on the design
before the split of the pipeline files and the move of the store buffer and
the side unit to the common FIFO.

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
and only a completed proof counts. A row whose test is ``sby`` is settled by
a SymbiYosys proof on the mutated module, with the row's script
``dv/mutants/m<id>.sby`` and the property bound in by
``dv/mutants/m<id>_check.sv``. The property states that the changed line is
never read in a way that can change the module's state or outputs, so the
mutant and the design take the same steps from reset. A ``waived`` row runs
its test and may survive, and ``make mutants`` then reports it as waived.

The rows still in the table that survived every test tried were settled as
follows.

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
   * - 36
     - the wake condition of a parked thread whose reason is none of the
       five is false instead of true
     - proved equivalent by SymbiYosys (``dv/mutants/m36.sby``, ``abc pdr``,
       unbounded): in every reachable state, a thread that is parked and is
       not parking in that cycle has one of the five reasons. Thread control
       reads the condition only for such a thread, so the default arm is
       never read

After main was merged at commit f47bf25 the table was run again. Every row's
line was still found, so no row was removed and none was drawn. In that run
(``make mutants`` with the simulator, every row but 9) 27 rows were killed, rows 8 and
30 survived as waived, and none survived otherwise. That run took about 8
minutes on the shared machine under a load average of about 50. Row 9's proof
was run on its own (``MUTANT_SELECT=9``): ``eqy`` proved all 2,630
partitions of ``mkl1_pipe_s2`` equal in 1,050 s under the same load, which
``make mutants`` allows 30 minutes (``MUTANT_EQY_TIMEOUT``).

Main was merged again at commit 4cc6300, with the pipeline restructure and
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

Row 36 is settled by a proof, not by a test. We tried ``eqy`` first. With
the changed net left unmatched, the partitions of ``wake_d`` took the park
registers as free inputs and were found not equivalent. With the park
registers unmatched as well, its induction of depth 5 ended without an
answer, because the unmatched registers of the two copies start from
unrelated values. The SymbiYosys proof (``make mutants MUTANT_SELECT=36``)
passed in 15 s. Its property, run by hand on a copy in which a park with no
reason also stays parked, fails at step 2, so it can fail.

Main was merged again with the tightened reference checker and the
progress tests. No RTL line changed in that merge, but 22 rows named lines
that earlier merges had moved, and the runner had planted them on the
nearest line with their text. Every row's text was still found, so no row
left the table and none was drawn. Each row now names its present line, and
the runner prints the line it planted on whenever that differs. Rows 32 and
34 have their text on more than one line. They name the line of the
operation they were drawn on, the LR's wait for an empty store buffer and
the tag parity drop of a core access, which the file at the time of the draw
shows. In the following run (``make mutants``, every row marked ``yes`` or
``waived``) 26 rows were killed, rows 9 (``eqy``) and 36 (SymbiYosys) were
proved equivalent, rows 8 and 30 survived as waived, and none survived
otherwise. Every row was planted on the line it names. The run took 7 min
44 s under a load average of about 45. The split of the pipeline files and
the move of the store buffer and the side unit to the common FIFO had not
reached main when this run was made.

Main then took the split of the pipeline into one module per stage and the
side unit's queues in the common FIFO. Every row's line was found again,
some in the new stage modules, except that of row 24 (the scrub's word),
whose text the FIFO changed. Row 24 left the table, and
``dv/mutants/draw.py --count 1 rtl/mkl1_pipe_rmw.sv`` drew row 39 (the side
unit's write half taken as a read), which ``amo`` kills when run on its own
(``make mutants MUTANT_SELECT=39``). It runs in CI.

Rows 8 and 30 only change the order in which requests that are ready at once
take the request link: write-back buffers against MSHRs in row 8, and MSHRs
among themselves in row 30. Marikina-L1D interface leaves that order free and
gives no bound on the time a miss request waits for the link, so no check
from the specification can fail on either. Both would starve a requester
only while other requests stay ready in every cycle the link has a credit,
which the MSHR count and the write-back buffers' own limits end.

Cover points
------------

``make coverage`` counts the cover points of the RTL and those that the
files of ``dv/cover/`` bind into the units. Each of those files holds one
module, ``mkl1_cover_<unit>``, that takes the unit's ports and a few of its
clearly named signals as inputs, and a ``bind`` statement that places it in
every instance of the unit. The points are ``MKL1_COVER`` properties, so
each is named by its label. ``dv/cover/mkl1_cover.f`` lists the files and is
read by ``dv/tb/mkl1_tb.f``, so both simulators elaborate them in every
top-level test, while the unit testbenches do not. A new file is one line
in that list, and a new point is one line in its file.

A few rules shape the points:

- Verilator merges the points of all passes of a generate loop into one,
  so the points per thread are written out one line each, with the thread
  in the name.
- A point is placed where its collision is decided. A request that finds a
  queue full is seen in S2, where its outcome is made, and a snoop against a
  transient state is seen in the S2 of its lookup pass.
- The three points of a reset in mid-operation look at the reset itself, so
  they are not disabled by it. They count a reset only once the unit has
  run out of reset, because the first reset of a run meets flops that start
  from random values.
- A transfer that the home holds back for want of a credit is not visible in
  the block. On the three links into the block the points are the
  receiver's full queue, which keeps the home's credit count at zero.

``dv/tests/coverage_report.py`` fails the run on a point that no test
reaches unless ``dv/tests/coverage_known_misses.txt`` lists it with its
reason, and also on a listed point that a test reaches or that names no
point, so the list cannot go stale. Every listed miss is also in
Marikina-L1D known issues. The report writes ``cover_points.txt`` into the
coverage folder, with each point's hits over all runs and the top-level
runs that reached it. The tables at the end of this section are taken
from that list after one call of ``make coverage``, one table a unit, and
name at most three runs a point, the test aimed at the point first.

In the run of ``make coverage`` that the tables come from, 101 of the 112
points were reached: every one of the 108 bound points but the 11 known
misses, and the 4 points of thread control in the RTL. The lines and
branches of the RTL stood at 98.6% and 97.5% on both builds.

The tests below were written for points that no earlier test reached, and
the reference checker checks every access in them. The first five count
their case from the core and link transfers and fail when it does not
occur. The scrub test checks its reads, the error count and the stored
word, and the wait of its scrub is seen by the cover point alone, as is
the order in which the links come up in ``reset_l2_down``. The counts are
from seed 1 and were the same in both simulators, except the cycles of the
timed resets.

.. list-table::
   :header-rows: 1

   * - test
     - case counted at the ports
     - counted
   * - ``snoop_open_miss``
     - a SnpShared or SnpUnique of a line that this cache dropped without
       telling the home, arriving after this cache's own ReadShared or
       ReadUnique of the line left and before its grant, and answered I
       without data, in each of the four kinds
     - 4 of 64 rounds, one of each kind
   * - ``snoop_clean_pending``
     - a SnpShared or SnpUnique arriving between a WriteClean and its WbAck,
       answered with the line's dirty data, with each kind of snoop
     - 2 of 48 rounds, one of each kind
   * - ``prefetch_queue_full``
     - a prefetch that completes at once while its thread's three ownership
       requests are still open, for every thread
     - 16 of 16 rounds
   * - ``lr_holds_full``
     - an LR completing less than 14 cycles after every thread's LR, with
       every SC after it succeeding
     - 16 of 16 rounds
   * - ``reset_timed``
     - resets in the cycle after a CompData beat, a WriteBack and a snoop
     - 3 of 3
   * - ``err_scrub_room_two``
     - reads of a word with a single-bit error beside the AMO streams of two
       threads, each returning the corrected word, counted as corrected and
       scrubbed by the end of its round
     - 12 rounds
   * - ``reset_l2_down``
     - the reset test with the L2 side going down with each reset and coming
       back 2 to 11 cycles after it (``+l2_reset``)
     - no count of its own
   * - ``err_tag_parity``
     - among its cases, a dirty line whose bad tag a snoop lookup finds,
       which must be reported as uncorrectable and answered I without data
     - one case

The same scrub test with seven AMO threads, ``err_scrub_room``, fails on an
overflow of the write-half queue and is listed in Marikina-L1D known
issues, section Tests that fail.

S2 decision (``mkl1_pipe_s2``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``SnpSharedIsD``
     - a SnpShared lookup in S2, and an MSHR of the line waits for its data in
       IS_D and the array misses
     - ``snoop_open_miss``, ``order_narrow_conflict``
   * - ``SnpUniqueIsD``
     - a SnpUnique lookup in S2, and an MSHR of the line waits for its data in
       IS_D and the array misses
     - ``snoop_open_miss``, ``err_random_1``
   * - ``SnpSharedImD``
     - a SnpShared lookup in S2, and an MSHR of the line waits for its data in
       IM_D and the array misses
     - ``snoop_open_miss``
   * - ``SnpUniqueImD``
     - a SnpUnique lookup in S2, and an MSHR of the line waits for its data in
       IM_D and the array misses
     - ``snoop_open_miss``, ``random_hot_peer``
   * - ``SnpSharedSmA``
     - a SnpShared lookup in S2, and the line is held in S under an upgrade in
       SM_A
     - none, a known miss
   * - ``SnpUniqueSmA``
     - a SnpUnique lookup in S2, and the line is held in S under an upgrade in
       SM_A
     - ``dr08_upgrade_loses_copy``, ``err_random_1``,
       ``err_random_double_peer`` and 16 more
   * - ``SnpSharedWbA``
     - a SnpShared lookup in S2, and a write-back buffer holds the line for its
       WriteBack (WB_A)
     - ``evict_snoop_race``, ``err_random_double_peer``,
       ``model_snoop_data_after_evict`` and 1 more
   * - ``SnpUniqueWbA``
     - a SnpUnique lookup in S2, and a write-back buffer holds the line for its
       WriteBack (WB_A)
     - ``evict_snoop_race``, ``order_narrow_conflict``, ``random_hot_peer`` and
       1 more
   * - ``SnpSharedWcA``
     - a SnpShared lookup in S2, and a write-back buffer holds a copy of the
       line for its WriteClean (WC_A)
     - ``dr09_store_after_writeclean``, ``model_snoop_from_array``,
       ``model_stale_writeclean`` and 3 more
   * - ``SnpUniqueWcA``
     - a SnpUnique lookup in S2, and a write-back buffer holds a copy of the
       line for its WriteClean (WC_A)
     - ``err_random_1``, ``random_peer_2``, ``snoop_clean_pending``
   * - ``SnpSharedReserved``
     - a SnpShared lookup in S2, and the line is still valid in a way that a
       fill has reserved, as a dirty victim before its eviction read
     - ``evict_snoop_race``, ``model_snoop_data_after_evict``,
       ``model_victim_downgraded`` and 1 more
   * - ``SnpUniqueReserved``
     - a SnpUnique lookup in S2, and the line is still valid in a way that a
       fill has reserved, as a dirty victim before its eviction read
     - ``evict_snoop_race``, ``model_evict_before_fill``,
       ``order_narrow_conflict`` and 1 more
   * - ``SnpSharedEvicting``
     - a SnpShared lookup in S2, and the line carries the evicting mark
     - ``evict_snoop_race``, ``cbo``, ``err_retire`` and 4 more
   * - ``SnpUniqueEvicting``
     - a SnpUnique lookup in S2, and the line carries the evicting mark
     - ``evict_snoop_race``, ``model_evict_before_fill``,
       ``order_narrow_conflict`` and 1 more
   * - ``SnpSharedCleanPending``
     - a SnpShared lookup in S2, and the line carries the clean-pending mark
     - ``snoop_clean_pending``, ``dr09_store_after_writeclean``,
       ``model_snoop_from_array`` and 3 more
   * - ``SnpUniqueCleanPending``
     - a SnpUnique lookup in S2, and the line carries the clean-pending mark
     - ``snoop_clean_pending``
   * - ``SnpUniqueBeforeInstall``
     - a SnpUnique lookup finds both beats of a fill of its line collected and
       not yet installed
     - none, a known miss
   * - ``SnpUniqueOnFillHold``
     - a SnpUnique lookup finds its line in E or S and held by the threads that
       its fill woke
     - ``capture_words``, ``err_random_1``, ``err_random_double`` and 19 more
   * - ``ParkMissJoin``
     - a core request parks on a miss that joins the miss of its line
     - ``amo``, ``capture_words``, ``cbo`` and 75 more
   * - ``ParkMissUpgrade``
     - a core request parks on an upgrade of its line from S
     - ``amo``, ``credit_starve``, ``dr03_chained_holds`` and 36 more
   * - ``ParkMissNewLine``
     - a core request parks on a miss that reserves a victim way
     - ``amo``, ``capture_words``, ``cbo`` and 128 more
   * - ``ParkStoreBufferFull``
     - a store parks because its thread's store buffer is full (the store
       buffer full with a store waiting)
     - ``err_retire``, ``err_retire_refused``, ``maint_random`` and 11 more
   * - ``ParkDrainFence``
     - a FENCE parks until its thread's store buffer drains
     - ``cbo``, ``credit_starve``, ``dirty_evict`` and 99 more
   * - ``ParkDrainAtomic``
     - an LR, SC or AMO parks until its thread's store buffer drains
     - ``credit_starve``, ``dr05_poison_merge``, ``err_random_1`` and 21 more
   * - ``ParkDrainCbo``
     - a CBO operation parks until its thread's store buffer drains
     - ``credit_starve``, ``dr05_poison_merge``, ``err_random_1`` and 21 more
   * - ``ParkMaintBusy``
     - a FENCE or CBO operation parks while its thread's CBO operation is in
       the maintenance engine
     - ``cbo``, ``credit_starve``, ``dr05_poison_merge`` and 32 more
   * - ``ParkConfigStop``
     - a core request parks because the registers park its thread
     - ``thread_park``
   * - ``ReplayDoomed``
     - a core request replays behind an older request of its thread that parked
       or replayed
     - ``amo``, ``cbo``, ``credit_starve`` and 97 more
   * - ``ReplayConflict``
     - a core request replays because the pass ahead changed what its S1 read
     - ``amo``, ``credit_starve``, ``dirty_evict`` and 75 more
   * - ``ReplayTagParity``
     - a core request replays after dropping a line whose tag fails parity
     - ``err_reset``, ``err_tag_busy``, ``err_tag_parity`` and 4 more
   * - ``ReplayLocked``
     - a load, LR, SC or AMO replays on a word locked by a read-modify-write
     - ``amo``, ``credit_starve``, ``dr02_scrub_drain`` and 55 more
   * - ``ReplayEvictingStore``
     - a store replays on a line that carries the evicting mark
     - ``dr05_poison_merge``, ``dr11_empty_partition``, ``err_random_1`` and 22
       more
   * - ``ReplayEvictingRmw``
     - an SC or AMO replays on a line that carries the evicting mark
     - ``credit_starve``, ``dr05_poison_merge``, ``miss_side_write_stream`` and
       10 more
   * - ``ReplayNoVictim``
     - a demand miss replays because every way it may allocate is excluded
     - ``err_correct_link``, ``err_retire``, ``err_retire_refused`` and 13 more
   * - ``WokenLoadLineGone``
     - a woken load completes from its fill capture after its line has left the
       array
     - ``capture_words``, ``err_retire_refused``, ``miss_side_write_stream``
       and 7 more
   * - ``MqDemandBusyThread0``
     - a demand miss of thread 0 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqDemandBusyThread1``
     - a demand miss of thread 1 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqDemandBusyThread2``
     - a demand miss of thread 2 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqDemandBusyThread3``
     - a demand miss of thread 3 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqDemandBusyThread4``
     - a demand miss of thread 4 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqDemandBusyThread5``
     - a demand miss of thread 5 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqDemandBusyThread6``
     - a demand miss of thread 6 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqDemandBusyThread7``
     - a demand miss of thread 7 finds the thread's demand entry of the miss
       queue taken
     - none, a known miss
   * - ``MqOwnFullThread0``
     - a store of thread 0 that needs ownership finds no room in the thread's
       miss queue
     - ``dr04_sweep_progress``, ``dr05_poison_merge``, ``dr11_empty_partition``
       and 18 more
   * - ``MqOwnFullThread1``
     - a store of thread 1 that needs ownership finds no room in the thread's
       miss queue
     - ``credit_starve``, ``dirty_evict``, ``dr01_drain_readout`` and 21 more
   * - ``MqOwnFullThread2``
     - a store of thread 2 that needs ownership finds no room in the thread's
       miss queue
     - ``dr04_sweep_progress``, ``dr11_empty_partition``,
       ``err_retire_refused`` and 13 more
   * - ``MqOwnFullThread3``
     - a store of thread 3 that needs ownership finds no room in the thread's
       miss queue
     - ``dr04_sweep_progress``, ``dr11_empty_partition``, ``err_retire`` and 17
       more
   * - ``MqOwnFullThread4``
     - a store of thread 4 that needs ownership finds no room in the thread's
       miss queue
     - ``dr04_sweep_progress``, ``dr11_empty_partition``, ``err_random_double``
       and 13 more
   * - ``MqOwnFullThread5``
     - a store of thread 5 that needs ownership finds no room in the thread's
       miss queue
     - ``dr04_sweep_progress``, ``dr11_empty_partition``, ``err_reset`` and 19
       more
   * - ``MqOwnFullThread6``
     - a store of thread 6 that needs ownership finds no room in the thread's
       miss queue
     - ``dr04_sweep_progress``, ``dr11_empty_partition``,
       ``err_random_double_peer`` and 18 more
   * - ``MqOwnFullThread7``
     - a store of thread 7 that needs ownership finds no room in the thread's
       miss queue
     - ``dr04_sweep_progress``, ``dr11_empty_partition``,
       ``err_random_double_peer`` and 16 more
   * - ``MqPrefetchFullThread0``
     - a prefetch of thread 0 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``
   * - ``MqPrefetchFullThread1``
     - a prefetch of thread 1 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``, ``random_set_conflict``
   * - ``MqPrefetchFullThread2``
     - a prefetch of thread 2 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``
   * - ``MqPrefetchFullThread3``
     - a prefetch of thread 3 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``
   * - ``MqPrefetchFullThread4``
     - a prefetch of thread 4 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``
   * - ``MqPrefetchFullThread5``
     - a prefetch of thread 5 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``, ``random_mix_2``, ``reset_timed``
   * - ``MqPrefetchFullThread6``
     - a prefetch of thread 6 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``
   * - ``MqPrefetchFullThread7``
     - a prefetch of thread 7 that misses finds no room in the thread's miss
       queue
     - ``prefetch_queue_full``, ``err_random_double_peer``, ``reset_timed``
   * - ``PrefetchFewMshrs``
     - a prefetch that misses finds fewer free MSHRs than it may take
     - ``prefetch``
   * - ``OwnLookupQueueFull``
     - a store buffer ownership lookup finds no room in its thread's miss queue
     - ``credit_starve``, ``dr01_drain_readout``, ``dr04_sweep_progress`` and
       32 more
   * - ``ErrDataCorrectedCore``
     - a core read of the data array finds a single-bit error
     - ``err_code_sweep``, ``err_correct_core``, ``err_random_1`` and 11 more
   * - ``ErrDataUncorrectableCore``
     - a core read of the data array finds a double-bit error
     - ``dr05_poison_merge``, ``err_code_sweep``, ``err_poison_hit`` and 6 more
   * - ``ErrDataCorrectedSnoop``
     - a snoop data read of the data array finds a single-bit error
     - ``err_correct_link``, ``err_random_1``, ``err_random_2`` and 3 more
   * - ``ErrDataUncorrectableSnoop``
     - a snoop data read of the data array finds a double-bit error
     - ``dr05_poison_merge``, ``err_poison_hit``, ``err_random_double`` and 4
       more
   * - ``ErrDataCorrectedEvict``
     - an eviction read of the data array finds a single-bit error
     - ``err_correct_link``, ``err_random_1``, ``err_random_2`` and 3 more
   * - ``ErrDataUncorrectableEvict``
     - an eviction read of the data array finds a double-bit error
     - ``dr05_poison_merge``, ``err_random_double``, ``err_random_double_peer``
       and 3 more
   * - ``ErrTagCleanCore``
     - a core lookup drops a clean line whose tag fails parity
     - ``err_reset``, ``err_tag_busy``, ``err_tag_parity``
   * - ``ErrTagDirtyCore``
     - a core lookup drops a dirty line whose tag fails parity
     - ``err_tag_busy``, ``err_tag_parity``, ``parity_owned``
   * - ``ErrTagCleanSnoop``
     - a snoop lookup that misses drops a clean line whose tag fails parity
     - ``err_tag_parity``
   * - ``ErrTagDirtySnoop``
     - a snoop lookup that misses drops a dirty line whose tag fails parity
     - ``err_tag_parity``
   * - ``ErrTagRewrite``
     - a tag that fails parity under an SM_A upgrade is reported and its
       rewrite registered
     - ``err_tag_busy``, ``err_tag_two_upgrades``, ``err_tag_upgrade``
   * - ``ErrPoisonInFill``
     - a fill brings poisoned words from the L2
     - ``dr05_poison_merge``, ``err_poison``, ``err_poison_hit`` and 3 more

arbiter (``mkl1_pipe_arb``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``WriteQueueFullDrainWaits``
     - a partial drain waits because the write-half queue has no room for its
       read half
     - ``err_random_2``, ``err_retire``, ``err_retire_refused`` and 11 more
   * - ``WriteQueueFullScrubWaits``
     - a scrub waits because the write-half queue has no room for its read half
     - ``err_scrub_room_two``

side unit (``mkl1_pipe_rmw``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``ScrubQueueFullWordDropped``
     - a corrected word asks for a scrub while the scrub queue is full
     - ``err_random_1``, ``err_random_2``, ``err_random_double`` and 3 more
   * - ``ErrDataCorrectedSideRead``
     - the read half of a partial drain finds a single-bit error
     - ``err_random_1``, ``err_random_2``, ``err_random_double`` and 3 more
   * - ``ErrDataUncorrectableSideRead``
     - the read half of a partial drain finds a double-bit error
     - ``dr05_poison_merge``, ``err_poison_hit``, ``err_random_double`` and 2
       more

pipeline (``mkl1_pipe``)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``FillIntoDisabledWay``
     - a fill installs its line in a way whose disable has begun
     - ``way_disable_fill``, ``way_disable_inflight``, ``way_refuse_last``

thread control (``mkl1_thread_ctrl``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``LrHoldsFullNewLr``
     - an LR completes while every thread holds an LR hold
     - ``lr_holds_full``

thread control (``mkl1_thread_ctrl``, in the RTL)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``FillHoldsAtLimit``
     - a fill hold starts while the room register is clear
     - ``hold_table``, ``err_retire_refused``, ``maint_directed`` and 9 more
   * - ``FillHoldTableFull``
     - every fill hold entry is in use
     - unit test ``thread_ctrl_seed1``, ``thread_ctrl_seed5``
   * - ``OwnershipFillHold``
     - a fill hold starts for store ownership alone
     - ``cbo``, ``credit_starve``, ``dirty_evict`` and 109 more
   * - ``LrHoldEveryThread``
     - every thread holds an LR hold
     - ``hold_table``, ``dr03_chained_holds``, ``lr_holds_full`` and 3 more

miss queues (``mkl1_miss_queue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``LoadStoreOneFill``
     - one fill wakes a demand miss of one thread and grants a store of another
       thread ownership
     - ``cbo``, ``credit_starve``, ``dr02_scrub_drain`` and 51 more

MSHRs (``mkl1_mshr``)
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``MshrFullAllocWaits``
     - every MSHR is valid while a miss queue entry asks for one
     - ``dr04_sweep_progress``, ``dr11_empty_partition``, ``err_retire`` and 7
       more
   * - ``MshrStoreJoinsRead``
     - a store, SC or AMO miss joins an MSHR that reads a shared copy of its
       line (IS_D)
     - ``merge``, ``amo``, ``credit_starve`` and 52 more

fill and eviction (``mkl1_fill_evict``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``FillBuffersFull``
     - both fill line buffers hold data while a read MSHR waits for its data
     - ``credit_starve``, ``dirty_evict``, ``dr01_drain_readout`` and 87 more
   * - ``WbbFullVictimWaits``
     - every write-back buffer is busy while a dirty victim waits for one
     - ``dirty_evict``, ``dr04_sweep_progress``, ``dr11_empty_partition`` and
       10 more
   * - ``WbbFullSweepWaits``
     - every write-back buffer is busy while a sweep or maintenance write-back
       waits for one
     - ``dr04_sweep_progress``, ``dr11_empty_partition``, ``err_retire`` and 14
       more
   * - ``ResetMidFill``
     - the reset comes while the fill line buffers hold data of a fill
     - ``reset_timed``, ``reset_mid_traffic``, ``reset_first_access`` and 2
       more
   * - ``ResetMidEviction``
     - the reset comes while a write-back buffer is busy
     - ``reset_timed``, ``reset_mid_traffic``, ``reset_l2_down`` and 2 more

snoop table (``mkl1_snoop_table``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``SnoopTableFull``
     - all four snoop entries are busy, so the snoop link has no credit out
     - ``cbo``, ``credit_starve``, ``dirty_evict`` and 129 more
   * - ``SnoopTakesWbbData``
     - a snoop is answered with the data of a write-back buffer
     - ``evict_snoop_race``, ``err_random_double_peer``,
       ``model_snoop_data_after_evict`` and 3 more
   * - ``SnoopAfterWbAck``
     - a snoop finds its line only in a write-back buffer that can no longer
       give its data
     - none, a known miss
   * - ``ResetMidSnoop``
     - the reset comes while a snoop entry is busy
     - ``reset_timed``

L2 links (``mkl1_coh_links``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``ReqCreditsOut``
     - a request waits on the request link with no credit
     - ``credit_starve``, ``model_snoop_from_array``, ``reset_l2_down`` and 1
       more
   * - ``RspCreditsOut``
     - a snoop response or CompAck waits on the response link with no credit
     - ``credit_starve``, ``model_snoop_from_array``,
       ``rv2_case1_evicting_store``
   * - ``DatCreditsOut``
     - a data beat waits on the L1-to-L2 data link with no credit
     - ``credit_starve``, ``rv2_case1_evicting_store``
   * - ``RspInNoCredit``
     - the response queue is full, so the L2's response link has no credit
     - ``hold_table``
   * - ``DatInNoCredit``
     - the fill line buffers are full, so the L2's data link has no credit
     - ``credit_starve``, ``dirty_evict``, ``dr01_drain_readout`` and 87 more
   * - ``BlockActiveFirst``
     - ``l1_active_o`` is high while ``l2_active_i`` is still low
     - ``reset_l2_down``
   * - ``L2ActiveFirst``
     - ``l2_active_i`` is high while ``l1_active_o`` is still low
     - ``amo``, ``capture_words``, ``cbo`` and 146 more
   * - ``LinkUpRequestWaits``
     - the links come up with a request already waiting
     - ``reset_l2_down``

reconfiguration (``mkl1_reconfig``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``SweepMeetsReservedWay``
     - the way-disable sweep reads an entry of its way that is reserved for a
       fill
     - ``way_disable_fill``, ``way_disable_inflight``, ``way_refuse_last``
   * - ``RetireRefused``
     - a way retirement is refused
     - ``err_retire_refused``
   * - ``RetireRefusedBusy``
     - a way retirement is refused while a disable or maintenance operation is
       busy
     - ``err_retire_refused``
   * - ``RetireRefusedWayOff``
     - a way retirement is refused because its way is disabled
     - ``err_retire_refused``
   * - ``RetireRefusedLastWay``
     - a way retirement is refused because its way is the last one enabled
     - ``err_retire_refused``

across units (``mkl1_top``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - condition
     - reached by
   * - ``FillWithheldForHolds``
     - a fill waits because the fill hold table has too few free entries
     - ``hold_table``, ``err_retire_refused``, ``maint_directed`` and 8 more
   * - ``RsvLostToSnoop``
     - a SnpUnique removes a line that a thread holds a reservation on
     - ``lrsc``, ``credit_starve``, ``dr05_poison_merge`` and 20 more
   * - ``ScAfterRsvLostToSnoop``
     - an SC completes after a SnpUnique took its thread's reservation and
       another thread had an access since its LR
     - ``lrsc``, ``err_random_1``, ``err_random_double_peer`` and 9 more
