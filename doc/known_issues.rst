Marikina-L1D known issues
=========================

This is the one list of what fails, what misses its target, what is not
built or not run, and what our checks leave open, each with its reason.
Apart from the overflow of the write-half queue under AMO streams, below,
nothing here is known to corrupt data or hang the block in the tests we run.

Tests that fail
---------------

- ``err_scrub_room`` stops on the assertion ``fifo_no_push_full`` of the side
  unit's write-half queue, in both simulators, about 500 cycles into its run.
  Threads 1 to 7 run back-to-back AMOs on the even words of lines they own,
  so every AMO reads word group 0 and every write half waits for a bank of
  that group. Write halves of AMOs enter the queue without a room check and
  arrive faster than the forced main slots take them out, so a ninth write
  half is pushed into the full queue of eight, which writes over its oldest
  entry and loses that AMO's store. With three to six AMO threads
  (``+amo_threads``) the assertion also fails, and with two it passes
  (``err_scrub_room_two``). The fix belongs to the arbiter or to S2, which
  must hold AMOs and SCs back, or replay them, before the queue can
  overflow. It is not made yet.
- ``reach_snoop_behind_fill`` does not reach ``SnoopBehindFill``, a snoop in
  S2 that takes the state a fill of its line wrote one cycle ahead. The home
  sends no snoop for a line between its CompData or Comp and the CompAck,
  and the fill pass queues the CompAck in its S2, so the snoop reaches S2
  several cycles after that pass. The case in ``mkl1_pipe_s2_hazard`` is
  therefore out of reach of the ports, that file shows 3 of 4 lines
  covered, and the point is listed as a known miss of ``make coverage``.
- ``pf_random`` passes in Verilator but in the team simulator reaches only
  13 hardware prefetches of the 20 it requires (seed 1), because random
  traffic of every kind on shared pages seldom trains a stream. Its checks
  of every prefetch and of every read pass.
- ``pf_snoop`` does not reach its cases. In a run with 26 snoops to
  prefetched lines, no snoop arrived while a hardware prefetch's CleanUnique
  waited for its grant. The home now holds the snoop of a peer request for 90
  cycles (``+snoop_delay``) and the peer writes just ahead of a store stream on
  lines held shared, so that the CleanUnique can go out first. That version
  reached 16 snoops to prefetched lines of the 20 it requires and stopped at
  that count, so its count of snoops to waiting prefetches was not seen.
- ``pf_streams_store_distance1`` passes its checks of every prefetch but
  reaches only 5 first hits on prefetched lines of its required 32, because
  a store stream prefetching one stride ahead is almost always late.
- ``way_disable_cost_pf`` fails at its first register access, which the test
  requires to take 3 cycles with no wait states. The testbench's own write of
  ``PREFETCH_CTRL`` after reset (``+pf_enable``) is still on the bus then, so
  the access waits behind it. This is a fault of the testbench, not of the
  block, and the run does not reach the way disable.

Targets missed
--------------

- ``perf_stride`` misses the prefetcher's access-rate target of
  Marikina-L1D interface, section Hardware prefetch: 0.215 accesses per
  cycle with the prefetcher on against 0.181 off, 1.18 times against at
  least 1.5 (seed 1, in both simulators). Its usage target is met: 95.0% of
  the 303 prefetch fills were used, 75 by a first hit and 213 by a late
  join, so only 24.8% came in time. Counters 57 to 61 read 542 passes, 349
  sent, 193 dropped, 75 useful and 259 late. The streams do not run far
  enough ahead of their loads. A probe of the drops on a copy of the design,
  not kept, found 141 of the 193 on lines whose demand miss was already in
  flight, 39 for too few free MSHRs and 12 for a full miss queue. A thread may have at most two hardware
  prefetches queued, a prefetch needs four MSHRs free after the queued
  misses, so with eight threads parked on demand misses only about four
  prefetches can be in flight for the whole block (worked out from those
  limits, not measured), against a 30-cycle L2. A
  second attempt held each candidate back while its thread or the MSHRs had
  no room, so that a pass dropped for room no longer used up a line of its
  stream. It gave 1.17 times with 174 of 503 passes dropped, no better, and
  was not kept. Further gains need a larger budget of prefetches in flight,
  which the plan's limits fix.
- ``make synth`` reports negative setup slack at the ASAP7 slow corner. The
  figure is taken with ideal clocks and wires estimated by fan-out, before
  any repair, and it varies by 100 ps or more from one run of synthesis to
  the next, so it cannot tell whether a small change helped or hurt the
  clock. With the store buffer restructured and no prefetcher it was
  -154.8 ps on the full build and -302.0 ps on the minimal build, the worst
  path running from the APB enable input into the error unit's counters.
  With the prefetcher and the released store buffer it was -390.5 ps and
  -419.9 ps, and at the tool's seeds 1 and 2, set by hand on copies,
  -334.0 and -325.0 ps on the full build, with the worst paths running from
  the store buffer's valid bits through its ownership lookup and the arbiter
  into the tag read registers. The merged design, with both, has not been
  synthesized, and the layout (``make pnr``) has not been run since release
  1.0, which met the clock.
- An all-hit stream confined to one word group, with sub-word stores, reaches
  0.75 accesses per cycle (``dr13_word_group_stores``), because every access
  and every read-modify-write needs the same group's banks. The 0.95 target
  is defined on a stream spread over both word groups, which ``make
  perf-hit`` measures, so this is a limit of the bank layout.

Not built or not run
--------------------

- The stride prefetcher is not finished. It has not been laid out or
  proved equal after layout (``make pnr``), and the merged design with the
  prefetcher and the restructured store buffer has not been synthesized
  (``make synth``). No mutant rows have been drawn in its files, and
  ``make coverage`` has no cover points of its own for the drop reasons,
  late and useful prefetches, the page end, stream replacement and the
  class of a joined entry.
- The test ``model_prefetch_late_join``, which should play the protocol
  model's case of a store joining a hardware prefetch's MSHR one cycle
  ahead of its fill pass, is not written yet. ``mkl1_line_prefetched`` marks
  joins against their MSHR only, so a join that S1 records against a queued
  miss queue entry rather than an MSHR may still let the fill set the bit.
  That would count a late prefetch as useful, which changes counters and
  training, never data. This was found by reading the RTL and has not been
  run.
- CI is aimed at half an hour, and this is not shown for the present
  scripts. Their one CI run shared its machine with other builds (load
  average 15 to 80 on 8 cores) and took 6,650 s. Its longest jobs were the
  two coverage testbench builds (2,227 s side by side), the prefetcher tests
  in the simulator (``pf_join_class`` 414 s), the eqy proof of mutant row 9
  (524 s) and the proofs, of which ``reach_ack``, ``reach_fill`` and
  ``evict_refill`` ran into their 900 s limit and failed on time alone
  (Marikina-L1D verification, CI). In the same run the coverage build of
  ``tb_mshr`` ran into its 1800 s limit, so
  the unit tests ``mshr_full``, ``pf_join_class`` and ``pf_hw_entries``
  added no coverage. Unit builds now have a limit of their own (3600 s).
  That limit, the early start of the longest top-level tests in ``make
  test`` and of three more proofs, and the timing of the coverage builds
  came after the run and have not been through CI.
- A load whose bytes all come from its own thread's store buffer still misses
  and parks when its line is absent. This costs time, never data.
- The routed netlist is proved equal to the RTL one kept module at a time,
  never as a whole, with the modules below each one compared at their pins.
  The top is proved at the parameters of the full build, and the minimal
  build is not laid out or proved.
- Bits that the layout leaves undriven are tied to 0 in both designs of a
  proof where no netlist reads them: five input pins in the top's proof and
  bit 58 of ``maint_result_o`` (the maintenance lookup's hit, which
  reconfiguration does not use) in ``mkl1_pipe_s2`` and ``mkl1_pipe``. The
  release's equivalence figures come from ``make pnr-eqcheck`` on the layout
  of its ``make pnr``, because that call ran before the tie was added and
  rejected those two modules. ``make pnr`` has not been run in one call with
  the tie.
- Kept modules are not optimized across their borders, so logic behind
  outputs that no parent reads stays in the layout (``make synth-area``
  gives the cells of each). The stage modules of the
  pipeline are not kept and are proved inside ``mkl1_pipe`` and
  ``mkl1_pipe_s2``.
- A snoop data read or an eviction read that finds errors in more than one
  word of a line reports only the lowest, and after SnpShared scrubs only
  that word (Marikina-L1D interface, Errors), because a pass has one report
  and one scrub. The other word keeps its error until a later read finds it.
- A tag parity error is acted on only by a core access and by a snoop lookup
  that misses, because the line state has one write port. A snoop lookup
  that hits another way, an ownership lookup and a sweep or maintenance
  lookup leave the bad line to the next core access. A tag rewrite under
  SM_A waits for a cycle in which S0 leaves the tag port free, and only one
  is pending at a time. A second bad tag under another SM_A MSHR is reported
  at once and written by the fill pass of its Comp, and a new error in the
  same tag before that Comp is not reported.

Checks that leave gaps
----------------------

- The removal of the fill hold room register with the hold table sized to
  its proved bound, and the quarter-of-the-MSHRs reserve of a prefetch in
  builds under 16 MSHRs, change the architecture and have not had a design
  review of their own.
- The pipeline protocol model drops a hardware PREFETCH.W that finds its
  line in S, and a hardware prefetch of a line held in a write-back buffer,
  where the RTL sends CleanUnique for the first and queues the second to
  wait for the buffer's WbAck, as a core prefetch does. The model therefore
  does not check those two paths.
- A stream with its count at zero and its candidate for line L still
  waiting keeps both when a demand access to L arrives. When the candidate
  is then taken, the count rises, so the line one stride past L is never
  asked for and misses on demand. This follows the rules of Marikina-L1D
  interface, Hardware prefetch, and costs time only.
- ``pf_join_class`` passes on release 1.0 as well, because the store that
  joins the queued prefetch there got its request out in the one round the
  test reached. The class rule of a joined entry is shown by the miss queue
  unit test ``pf_join_class`` of ``dv/unit/mshr``, which was listed as failing until the
  fix. The same top-level run showed a core PREFETCH.W kept while every MSHR
  was busy at its pass, which the drop rule of Marikina-L1D architecture
  should have dropped. That was not followed up.

- Eleven cover points are reached by no test and are listed in
  ``dv/tests/coverage_known_misses.txt``, each with its reason:
  ``MqDemandBusyThread0`` to ``MqDemandBusyThread7`` (a thread's younger
  requests replay behind its demand park, and its wake comes only after the
  fill has freed the demand entry), ``SnpSharedSmA`` (the home sends
  SnpShared only to the owner it records, and a line under SM_A is held in
  S), ``SnpUniqueBeforeInstall`` (no snoop comes between CompData and
  CompAck), and ``SnoopAfterWbAck`` (a buffer that can no longer give its
  data is met only after a tag parity drop under an open WriteClean, which
  no test plants). ``SnoopBehindFill`` is listed under Tests that fail.
- A transfer that the home holds back for want of a credit is not seen in
  the block, so on the three links into the block the credit cover points
  are the receiver's full queue (``RspInNoCredit``, ``DatInNoCredit`` and
  ``SnoopTableFull``), not a transfer waiting at the home.
- ``snoop_open_miss`` and ``snoop_clean_pending`` reach their cases in one
  round of each kind (4 of 64 and 2 of 48 rounds), since the snoop must
  reach the home just before this cache's request and arrive just after it.
  Each fails when a kind is never reached.

Mutants and test bugs
~~~~~~~~~~~~~~~~~~~~~

- Rows 8 and 30 of the mutant table are waived, because they change only the
  order in which ready requests take the request link, which Marikina-L1D
  interface leaves free. Rows 9 and 36 are proved equivalent. The
  requirements name eqy or mcy for such proofs, and row 9 uses eqy, but row
  36 rests on a reachable-state invariant that eqy's matching of registers
  cuts, so it is proved by a SymbiYosys property on the mutated thread
  control (Marikina-L1D verification, Mutants).
- The mutant table holds 17 rows in control logic and 13 in data logic, not
  15 of each, because the rows drawn in place of removed ones do not keep the
  kind of the row they replace, and a draw of one row takes a control line.
- Of the deliberate test bugs of the reference checker, row 13 fails every
  checker, but the present checker reports fewer errors than the base one,
  and the refused reads have not been compared one by one. Row 16 gave three
  responses that mix captured and array bytes and that no checker refused.
  Such a word can be legal, and we have not checked whether these were. Row
  17 granted snoop data passes on a locked set without a checker error. The
  lock may have been on another line of the set, and we have not analysed
  whether the peer read a value it may not see (Marikina-L1D verification,
  Deliberate test bugs).
- The fault of row 20, a woken load that misses an older store of its own
  thread, is reported only through later reads of the word, never at the
  load itself.
- ``r3_01_woken_load_amo_stream`` has not been run on a design with the fault
  of R3-1, because the design never had it. ``r3_02_masks_one_line_two_ways``
  and ``dr06_one_line_two_ways`` were seen to fail on a copy of the design
  without the join of a miss one cycle behind.

Formal
~~~~~~

- The proofs from reset are bounded at depths 15 to 18, except the two
  outcome properties, which are unbounded. They reach one miss with its fill
  and the snoops around it, but no dirty eviction and no second fill into a
  set. ABC's ``pdr`` gave no answer on the bounded properties.
- The ``evict_*`` tasks prove the line, credit, single-writer and dirty-data
  properties for 14 cycles from one state just before a dirty eviction in
  set 0. An eviction after other traffic (a way sweep, a CBO, a clean victim,
  a snoop before the victim is chosen, two write-back buffers) is not
  covered (Marikina-L1D verification, Formal).
- The harness's home keeps no directory, and the peer is seen only through
  one watched line, the first that misses. The home answers a CleanUnique
  with Comp only while it has sent no SnpUnique, so an upgrade granted by
  Comp after a snoop of another line is not exercised.
- A way reserved by a miss that still waits in its miss queue for an MSHR is
  not covered by ``LinePendingOneWay`` and ``MshrOneLine``.
- ``ScHoldKept`` runs in simulation only, because a hold expiry needs more
  than 30 cycles after reset.
- The formal build has one write-back buffer, so the proofs never see two
  WriteCleans of one line. ``writeclean_twice`` and ``reach_clean_twice``
  test them in simulation.
- ``DataPassUnlocked`` takes the words read and not yet written back from the
  side unit's own list, so a word that the design fails to list is missed by
  both the arbiter and the check. No cover shows an SC or AMO meeting an owed
  snoop data pass within the depth of ``word_lock``, so that task may pass
  only because the case is not reached.
- The prefetch proofs (``prefetch_rules``, ``reach_prefetch_pass``,
  ``reach_prefetch_miss``) start from one state with thread 0's load stream
  trained and look 14 cycles ahead, because no MainPrefetch pass is reached
  within the depths of the proofs from reset. No deliberate fault has been
  run against their five properties.
- ``make formal`` allows each task 900 s of wall-clock time, and
  ``reach_ack`` needs about 400 s of CPU time, so a CI run on a busy machine
  can fail on time alone.
- The pipeline protocol model runs with at most four new events, at most
  one of them a hardware prefetch. It leaves out AMOs, partial drains, core
  prefetches, FENCE, replacement, partition masks, way disable, the hold
  timers, more than one request per thread in flight, link credits and
  activity, and of the prefetcher its training, candidate aging, queue room
  rule and quiesced report. With one way, a prefetch never meets a shortage
  of MSHRs, so the model checks neither the drop before a way is reserved
  nor the allocation class of a joined prefetch (Marikina-L1D protocol,
  Models).
- The fill hold bound of Marikina-L1D architecture, section Holds, rests on
  fill completions being three cycles apart. That spacing comes from the
  install path, which keeps one fill in the pipeline, and thread control
  only asserts it. A change that lets two fills into the pipeline at once
  breaks the bound, and ``FillCompletionsSpaced`` and ``FillHoldFound`` then
  fail in simulation, as does the formal task ``fill_spacing``. The count
  itself is proved on thread control alone with its other inputs free
  (``fill_holds``).

Directed tests
~~~~~~~~~~~~~~

- The protocol model tests cannot put their events into one cycle from the
  ports, so each sweeps the offset between them. ``model_upgrade_loses_copy``
  and ``model_snoop_from_array`` reach their cases in one round each, and
  ``model_capture_own_store`` and ``model_stale_writeclean`` in three.
- ``reach_drain_cancel`` and ``reach_shared_wait_rmw`` reach their windows at
  two of the twelve release offsets they sweep, so a change of a few cycles
  in the drain's timing can move the window out of the sweep. The tests then
  fail on their count.
- Where the colliding event is inside the block, its test infers it from the
  ports. ``model_sc_drain_window`` takes an SC that fails within 8 cycles of
  the other thread's store as the drain winning the race,
  ``model_fill_bypass_data`` counts a load that hits within 4 cycles of the
  last fill beat, and ``evict_snoop_race`` tells its windows apart without
  seeing the eviction read.
- With four write-back buffers the eviction read of ``model_buffer_claim``
  never waits for the WriteClean's buffer, so the test checks only that the
  two read-outs use two buffers. The home model takes no snoop for a line
  whose own WriteClean is open, so ``model_evict_before_fill`` holds every
  buffer with cleans of other lines, and ``model_snoop_from_array`` slows
  the request link instead.
- ``reach_drain_cancel`` removes the line under the queued write half only as
  the clean victim of a miss. A way sweep, a maintenance invalidate or a tag
  parity drop also remove an E line without waiting for word locks, and no
  test aims them at that window. A tag parity drop after the write half loses
  the dirty word (Marikina-L1D interface, Tags), which the reference checker
  does not model.
- ``err_retire_refused`` covers the already-disabled and the busy reasons of
  a refused retirement in one case, because a way whose disable has finished
  holds no line in which an error could be found.
- ``miss_side_write_stream`` applies the 64-cycle progress bound from the
  load's first presentation to its read request, because Marikina-L1D
  interface gives no figure for the time a miss may take to be sent.

Line holds and LR/SC
~~~~~~~~~~~~~~~~~~~~

- The bound of three SC failures in a row holds only when the core has the
  block take an SC woken by its upgrade within 12 cycles of the wake
  (Marikina-L1D interface, Line holds), which the block cannot enforce. The
  testbench core presents such an SC first, and its watch fails a run in
  which the block takes one later. Tests that throttle the core
  (``hold_table``, ``random_mix_2``, ``model_sc_reissue_hold``) give up the
  premise and only count their late SCs. The watch takes an SC as woken by
  its upgrade when a Comp or CompData for its line arrived between park and
  wake, so an SC parked on its store buffer while an unrelated fill of its
  line arrives is held to the bound too.
- The bound is stated for one thread of this cache on a line and counts
  failures across both caches, so a thread may lose every SC to the peer
  while the peer's SCs go through. In ``lrsc_peer_loops`` at seed 1 one
  thread lost 130 SCs in a row that way, and the test passes.
- ``model_lrsc_readunique_livelock`` takes the peer's SC as failed when this
  cache sent an upgrade after the peer's read. An LR that joins a miss
  already in flight, such as an SC's upgrade that lost its copy and went out
  as ReadUnique, is not held to the ReadShared rule.

Reference checker
~~~~~~~~~~~~~~~~~

- A byte that keeps several candidate writes places only the writes before
  all or after all of them. A write that was visible before the read started
  and is unordered with some candidate stays unordered, and an AMO or SC
  whose read of a byte was ambiguous gets no atomicity pair for that byte. A
  byte that a retired write or a reset base may have given places nothing.
- The checker does not see which bytes a load took from its store buffer, so
  while its thread's youngest store to a byte may still be buffered, that
  byte is exempt from the one point rule.
- Poison in this cache's copy is followed as "may be present". A double-bit
  error planted in a way that no longer holds its line, or coalesced partial
  stores that replace a poisoned word together, leave the error flag allowed
  until the next clean fill. Only a fill's poison is held as certain, so the
  error tests check planted errors themselves. A peer read of a word whose
  home copy may hold poison is counted and not checked.
- Tests that run sweeps or maintenance through APB do not hold SC results to
  success, because those operations clear reservations without a trace at
  the ports.
