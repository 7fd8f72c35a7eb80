Marikina-L1D known issues
=========================

This is the one list of what fails, what misses its target, what is not
built or not run, and what our checks leave open, each with its reason.
Nothing here is known to corrupt data or hang the block in the tests we run.
Release 1.0 had two faults that could corrupt data and one that could hang
the block, all fixed now (Marikina-L1D architecture, Write-half room and
Misses, MSHRs and fills). A tag parity drop of the way of an upgrade still
waiting in its miss queue left the way unreserved, so a miss of another line
could take it while the entry filled it as a ReadUnique, and one of the two
lines was lost. The drop now keeps the way reserved. ``tb_pipe`` checks
it, and ``tag_parity_queued_upgrade``, which lost a store in 18 of its 24
rounds before the fix, passes in both simulators. With AMOs of
three or more threads on one word group, the side unit's write-half queue
was pushed while full, which wrote over a queued write half and lost an
AMO's store. The core's ready now falls a cycle ahead while the queue has no
room for another AMO or SC, and ``err_scrub_room`` with two to seven AMO
threads, its SC, mixed and partial-store runs and ``room_lrsc_amo`` (AM-2)
pass in both simulators. A queued prefetch could wait for an MSHR for as
long as other threads kept demand misses and ownership requests queued, and
its reserved way then kept a way disable from ending (AM-3). A prefetch
queued for 64 cycles is now served as an ownership request, and
``room_aged_prefetch`` and ``pf_aged`` pass.

Tests that fail
---------------

- ``reach_snoop_behind_fill`` does not reach ``SnoopBehindFill``, a snoop in
  S2 that takes the state a fill of its line wrote one cycle ahead. The home
  sends no snoop for a line between its CompData or Comp and the CompAck,
  and the fill pass queues the CompAck in its S2, so the snoop reaches S2
  several cycles after that pass. The case in ``mkl1_pipe_s2_hazard`` is
  therefore out of reach of the ports, that file shows 3 of 4 lines
  covered, and the point is listed as a known miss of ``make coverage``.

Targets missed
--------------

- ``perf_stride`` misses the prefetcher's access-rate target of
  Marikina-L1D interface, section Hardware prefetch, after two attempts.
  Its usage target is met in every run below (93% to 97% of prefetch fills
  used). All figures are seed 1 in the team simulator, which gave the same
  figures as Verilator where both were run.

  .. list-table::
     :header-rows: 1

     * - design
       - on / off (accesses a cycle)
       - gain
       - lines found filled, joined late, missed
       - main slots a cycle (core, fill, prefetch)
     * - before the amended limits
       - 0.216 / 0.181
       - 1.19
       - 13.3%, 37.0%, 49.8%
       - 1.000 (0.613, 0.216, 0.171)
     * - first attempt: amended limits, offer held for room, give-back
       - 0.213 / 0.181
       - 1.17
       - 0.9%, 46.7%, 52.3%
       - 0.993 (0.646, 0.213, 0.133)
     * - second attempt, not kept: prefetch wait of 2 cycles in the arbiter
       - 0.248 / 0.181
       - 1.37
       - 1.9%, 87.1%, 11.0%
       - 1.000 (0.525, 0.248, 0.227)

  The first attempt is held by the main slot. The core
  takes every slot it is ready for, and a waiting candidate gets a slot
  only when the arbiter ages it, once in nine cycles, so MainPrefetch passes
  stay near 0.13 a cycle while the streams need about one a line. The
  streams never get ahead, and most lines are missed. A held candidate is
  not offered, which restarts the arbiter's wait, so the attempt gives
  slightly fewer passes than the design before it. The second attempt
  attacked that bound by shortening the arbiter's wait
  (``PrefetchWaitCycles``) from 8 cycles to 2, which gave 1.37 times on
  this branch and on a copy before the amended port monitor. Copies in
  which a waiting candidate outranks the core outright, and with a wait of
  2 and one spare MSHR instead of two, gave 1.37 times as well. The prefetcher then keeps up, but almost every line is joined late,
  and a late line costs four main slots (prefetch pass, fill pass, the
  joining pass that parks and the woken load's pass), which caps the
  workload near 0.25 lines a cycle, the bound of review finding AM-4. With
  the wait of 2, ``perf_hit_pf`` (0.983), ``perf_miss_pf`` (0.808),
  ``snoop_latency_pf`` (6, 11 and 19 cycles) and ``park_progress_pf`` (22
  cycles) still met their targets, as did ``way_disable_cost_pf`` and, with
  the prefetcher off, ``perf_hit`` and ``perf_miss``. The same change on
  this branch fails three tests that pass without it, so it is not kept:
  the arbiter's unit test ``tb_pipe_arb``, whose model holds the wait of
  eight cycles, ``pf_streams_store``, whose check that counter 61 agrees
  with the joins seen at the ports fails (68 late against 52 and 34), and
  ``pf_useful_count``, which reaches 7 useful prefetches of the 20 it
  requires because nearly every line is now joined late. The route past
  this bound is a cheaper
  late join, in which the fill pass completes the parked load, so its
  thread does not issue it again. That changes the core interface and
  thread control's park and wake rules and has not been designed. It would
  also meet the MSHR budget: in the second attempt 12.4 MSHRs were busy for
  0.248 lines a cycle, about 50 cycles a line, so the 14 MSHRs that
  prefetches may fill carry at most about 0.28 lines a cycle, 1.55 times.
  The figures of both attempts are from this branch with the port monitor
  at the amended limits. The other copies were taken before that monitor
  landed, with their own monitor's limit of queued prefetches raised from
  two to three.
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
  into the tag read registers. Before the tag parity fix of a queued
  upgrade's way the design gave -341.2 ps on the full build and -217.1 ps
  on the minimal build. The present design gives -530.4 ps and -248.0 ps,
  the worst paths running from S1 into the tag read registers on the full
  build and into the S2 result register on the minimal build. Its layout meets the clock at both
  corners (``make pnr``, +34.5 ps at the slow corner after routing).
- An all-hit stream confined to one word group, with sub-word stores, reaches
  0.75 accesses per cycle (``dr13_word_group_stores``), because every access
  and every read-modify-write needs the same group's banks. The 0.95 target
  is defined on a stream spread over both word groups, which ``make
  perf-hit`` measures, so this is a limit of the bank layout.

Not built or not run
--------------------

- The stride prefetcher misses its access-rate target (Targets missed). It
  has been synthesized and laid out with the rest of the block, and its
  cover points are counted by ``make coverage``.
- CI is aimed at half an hour. Its last run took 2,915 s on the 8-core
  machine while a layout and a synthesis ran beside it, and an earlier run
  beside a layout alone took 1,684 s (Marikina-L1D verification, CI). A
  machine of two cores would take longer.
- A load whose bytes all come from its own thread's store buffer still misses
  and parks when its line is absent. This costs time, never data.
- The routed netlist is proved equal to the RTL one kept module at a time,
  never as a whole, with the modules below each one compared at their pins.
  The top is proved at the parameters of the full build, and the minimal
  build is not laid out or proved.
- Input pins of kept modules that the layout leaves undriven are tied to 0
  in both designs of a proof where no netlist reads them, 11 in the top's
  proof of the present layout. A pin that the reference connects through a
  part-select of a wider signal is tied bit by bit.
- Kept modules are not optimized across their borders, so logic behind
  outputs that no parent reads stays in the layout (``make synth-area``
  gives the cells of each). The stage modules of the
  pipeline are not kept and are proved inside ``mkl1_pipe`` and
  ``mkl1_pipe_s2``.
- A snoop data read or an eviction read that finds errors in more than one
  word of a line reports only the lowest, and after SnpShared scrubs only
  that word (Marikina-L1D interface, Errors), because a pass has one report
  and one scrub. The other word keeps its error until a later read finds it.
- The way of a queued upgrade is kept reserved at a tag parity drop only
  from the first lookup of its set after the upgrade's own S2, which passes
  the set's queued upgrades to S2. A stored tag that turned bad between the
  upgrade's S2 and that next lookup, one pass of the set, would be dropped
  unreserved as before the fix. No test or proof plants an error in that
  window.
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

- Marikina-L1D protocol (Decisions and the maintenance table) has a sweep or
  maintenance remove a line in S under a queued upgrade and reserve its way
  for the entry, which is sent as a ReadUnique. The RTL skips such a line and
  tries it again after the upgrade, as under an MSHR in SM_A (Marikina-L1D
  architecture, Misses, MSHRs and fills). Both orders keep the interface, but
  the model checks only its own, and we have not looked for a test that
  reaches a sweep or CBO beside a queued upgrade.
- The random, reset, error and reconfiguration tests of release 1.0 send no
  hardware prefetch with ``+pf_enable``, because each of their lines has a
  page of its own and no stream becomes confident (Marikina-L1D
  verification, Stress with the prefetcher on). Their runs with the
  prefetcher on, ``random_mix_1_pf``, ``random_peer_1_pf`` and
  ``random_hot_peer_pf`` and ``lrsc_peer_loops_pf`` among them, check only
  that none is sent. The stress tests cover resets (also under credit
  starvation and poisoned fills), errors and reconfiguration beside stride
  streams, but not maintenance by address or CBOs on stream lines.
- ``pf_stress_reset`` offers requests from the first cycle after each reset
  and requires the first one to be taken within 16 cycles of the release.
  The interface lets the core's ready rise later than that first cycle, so
  the bound is the testbench's. In the runs we made the first request was
  taken at most 3 cycles after the release.
- ``pf_stress_errors`` reports the set of each tag error it plants to the
  monitor as active for 300 cycles, which excuses the skip check there,
  because a prefetch pass that meets the bad tag is dropped without giving
  its line back.
- ``reg_reset_mid`` cannot run with ``+pf_enable``, since the testbench then
  starts the program only after its own write of ``PREFETCH_CTRL``, and the
  test requires its first register read in the release cycle.

- The prefetch room of release 1.0 (``prefetch_ok``) was written from the
  miss queue as it stood a cycle earlier, without the miss that arrived in
  that cycle, so a prefetch one cycle behind another thread's miss could
  take an MSHR that the rule keeps free (Marikina-L1D design review, R4-2).
  The amended spare count includes that miss, which the miss queue unit
  tests ``mshr_full`` and ``mshr_small`` check in every cycle. It cost time,
  never data.
- ``mkl1_line_prefetched`` marks joins against their MSHR only. Reading the
  RTL had suggested that a join that S1 records against a queued miss queue
  entry could then let the fill set the prefetched bit. By the
  specification it cannot. An entry or MSHR stops being ``hw_only`` when
  any other request joins it (Marikina-L1D architecture, Stride
  prefetcher), and a join in the cycle its entry is granted an MSHR is
  applied by the MSHR to its new entry (Marikina-L1D unit interfaces, Miss
  queues and MSHRs), so the MSHR is not ``hw_only`` either. S1's record
  is one cycle old in S2, while the fill of that MSHR is offered only after
  its request and the CompData, so the fill path copies a ``hw_only`` that
  already holds the join. The mark is needed only for a join that reaches S2
  after the fill was offered, and S1 records such a join against the MSHR.
  The pipeline unit test ``tb_pipe`` shows that window: a load joins an
  MSHR whose fill is then offered as prefetched, and the fill leaves the
  line unmarked, while the fill of an unjoined MSHR marks it. The join
  against a queued entry needs the miss queue, the MSHRs and the fill path
  together, and no unit test has them.
  ``model_prefetch_late_join`` passes on this branch in the team simulator
  (64 of 192 rounds counted late, none late and useful), but the ports do
  not show in
  which cycle a join was recorded, so the test cannot show that the window
  was reached. ``pf_random`` at seed 1 in Verilator, which stopped in the
  port monitor on a design before the amended room rules, was rerun there
  with the prefetched mark and the MSHR arrivals of its line printed. The
  line was thread 0's own hardware prefetch, granted ``hw_only`` with no
  join, and no request joined it before its fill set the mark. A store of
  another thread then sent CleanUnique for the line, which as an upgrade
  miss leaves the mark alone, and thread 0's next load hit cleared it and
  trained, as the interface's rule for a first hit reads. So that stop is
  not this case. Marikina-L1D interface, Hardware prefetch, now says that a
  store's upgrade does not use the fill, so that hit is a first hit. The
  port monitor does not follow that rule yet (below). The file is unchanged.
  Its set-index helper is kept rather
  than replaced by the package's ``set_of``, which takes a line and returns
  a set index of full width, because indexing the array of a small build with
  that width draws lint warnings that the helper's integer result avoids.
- The thread room of a store's ownership request, two free entries, leaves
  a formal-build thread (two entries) room for one only while its queue is
  empty. No proof or test looks for a store that waits longer for ownership
  because of it.
- ``pf_join_class`` passed on release 1.0 as well, because the store that
  joined the queued prefetch there got its request out in the one round the
  test reached. The class rule of a joined entry is shown by the miss queue
  unit test ``pf_join_class`` of ``dv/unit/mshr``, which was listed as
  failing until the fix. The test takes a prefetch as kept when counter 54
  did not rise, and that counter counts a core prefetch dropped in S2 only
  since the amended room rules. Its line B is made dirty again before each
  round, because the other threads' stores of the earlier rounds had
  evicted it, so that the CBO found nothing to write back and the
  PREFETCH.W went out at once. At seed 1, in both simulators, 9 of the 16
  rounds counted no drop, and the store's ReadUnique went out after the
  WbAck, at most 215 cycles after the store (bound 1,000). The test counts
  these 9 rounds as stores that joined a queued PREFETCH.W, but in each of
  them the PREFETCH.W was taken 9 to 19 cycles before the CBO's WriteBack
  with no FENCE between. By Marikina-L1D interface, Requests that meet, such
  a prefetch may find B still in M and send nothing, and the rounds of
  ``pf_join_class_alone`` at gaps 0 and 3 with delay 12 show that it does. So
  the store may well have missed on its own, and ``pf_join_class`` does not
  show a store joining a queued PREFETCH.W. It now prints how many of its
  joins had the PREFETCH.W taken after the WriteBack (none at seed 1).
  ``pf_join_class_after_writeback`` takes the PREFETCH.W after the
  WriteBack and shows the join in its 4 rounds. The rounds of
  ``pf_join_class`` whose other threads start their stores at once, and
  every round with the PREFETCH.W 6 cycles after the CBO, dropped it for
  MSHR room.
- ``pf_join_class_alone`` accepts a ``PREFETCH.W`` that sends nothing and
  counts no drop when it was taken before the CBO's WriteBack with no FENCE
  between, as Marikina-L1D interface, Requests that meet, allows. There it
  cannot tell a prefetch that found B present from one that was lost. Its
  rounds with a FENCE after the CBO, and those that take the
  ``PREFETCH.W`` after the WriteBack, hold each ``PREFETCH.W`` to being
  dropped or sending exactly one ownership request (4 kept and 7 dropped at
  seed 1).
- The prefetcher port monitor checks the MSHR room of hardware prefetches
  only when the one allocated last among those waiting cannot have aged.
  It dates a prefetch's queue entry from the access that let its stream
  ask for the line, and later only where the ports show a full room. A
  candidate also waits for its turn at the main slot, one prefetch pass in
  nine cycles while the core is busy, and the ports do not show that wait.
  So in most stride tests most requests stay unchecked, for example 642 of
  679 in ``pf_streams_load`` and 1,604 of 1,701 in ``pf_quiesce`` (team
  simulator, Marikina-L1D verification, Monitor at the ports, gives every
  test). The thread room holds a thread's demand misses and ownership
  requests against it only when the ports tie them to that thread alone, so
  a miss joined by several threads, an LR or AMO parked while its stores
  drain, a core prefetch and any request still queued are not counted.
- The monitor sees a skipped stream line only when it costs a demand miss
  behind a prefetch two or more strides further along that went out at
  least 32 cycles earlier. Any link message of the line's set, or core
  access of the line, since its stream could first ask for it excuses the
  gap, because a hazard drop or a full set cannot be ruled out at the
  ports. With the amended prefetcher the prefetch front seldom runs that far
  ahead, so in the top-level prefetch tests the check met two such misses,
  both excused (``pf_quiesce``, ``pf_snoop``, team simulator, seed 1). On
  the prefetcher before the amendment, with the amended miss queue, it
  failed nine of those tests, by the stream states it printed on lines
  dropped for room and never asked for again, and on the line past a demand
  that met its candidate at count zero.
- A store whose thread had too little queue room for its ownership request
  waits in its store buffer, and a hardware prefetch of its line may be
  sent meanwhile. The store joins it only if a later lookup finds room
  before the fill (Marikina-L1D interface, Hardware prefetch), and the
  ports show neither the room nor the join. The port monitor therefore
  takes a read or upgrade of a line that only such a store waits for as of
  unclear cause whenever a stream of some thread could have asked for the
  line, and does not check it as a prefetch. In store streams that is most
  ownership requests, 672 of the 1,290 requests of ``pf_streams_store`` and
  216 of the 996 of ``pf_room_pressure`` (seed 1, the same in both
  simulators). The counter checks take at most as many of them for
  prefetches that were never late as there were passes whose miss went out
  as a demand's (counter 58 less the hardware prefetches seen, 102 and 44
  in those runs), so their lower bound on counter 61 is loosened by that
  many. A later access of such a line is an unclear first use and leaves
  its thread's table inexact.
- When a store, AMO or SC upgrades a prefetched line held in S, the
  monitor cannot tell whether a load taken between the upgrade's Comp and
  its CompAck found the prefetched mark, so it counts that first use as
  unclear and leaves the thread's table inexact. An SC that completes on a
  prefetched line is also counted as an unclear first use, because the
  interface does not say whether an SC that fails uses the fill. ``pf_upgrade_hit`` keeps its loads
  out of that window and checks the rest of the rule exactly.
- The prefetcher's unit testbench cannot observe the give-back rule for a
  take whose thread was disabled or parked, or whose entry was renewed,
  since the take. An emptied or renewed entry keeps a count of zero until it
  is confident again and one of its candidates is taken, at least two events
  and a take later, which is after the give-back, and a renewal in the
  give-back's own cycle overwrites the count. Such a give-back therefore
  always meets a count of zero or a renewal, and a unit without that part of
  the rule looks the same at its ports.
  ``prefetch_giveback_stale`` runs each case (the enable low, a new stride
  and a new page in each cycle from the take to the give-back) and checks
  the state that follows, but it cannot fail on that rule alone. A copy of
  the testbench whose model left the rule out still matched the unit in that
  test and in 200,000-cycle random runs on seeds 1, 2 (random rooms) and 4
  (two threads). The rule for a take cancelled by an earlier give-back is
  observed (``prefetch_giveback``).
- The unit testbench's model of the miss queues and MSHRs leaves out joins,
  the wait for a write-back buffer and every hold of an MSHR after its fill,
  so its rooms fall only by new misses and rise only at fills. The smoke
  testbench runs with the rooms open and no give-back.
- The monitor checks the age rule only for prefetches that a thread sends
  after it is turned off or held, since only then do the ports show when
  the last one was queued. Its bound adds three times the home's latency
  and 16 cycles for the ownership request's turn, a margin of the
  testbench that the specification does not give. The stride tests time
  two such prefetches in all (``pf_quiesce``).

- ``pf_snoop`` reaches snoops to a line whose hardware ReadShared or
  ReadUnique waits for its CompData through a home that orders a peer
  request ahead of the prefetch and snoops this cache for it although its
  directory holds no copy here. ``pf_snoop_exact`` reaches the same cases
  with a home that snoops only as its directory requires, on lines that
  this cache loaded and then dropped with a clean CBO invalidate before the
  stream prefetched them. A copy dropped by a clean victim choice would
  serve as well, but no test aims one at a stream's lines.
- ``way_disable_cost_pf`` (``make way-disable-pf``) runs the way-disable
  target with the prefetcher on for every thread and meets it: the disable
  ends within 576 cycles and keeps 77.8% of the access rate at seed 1 in
  Verilator, and 77.4%, 77.8% and 77.8% at seeds 1 to 3 in the team
  simulator. Its all-hit stream trains no stream, so no hardware prefetch
  is sent while the way is disabled. ``pf_way_disable_cost`` (``make
  way-disable-stride``) disables the same way while every thread runs a
  stride stream with the prefetcher on, and meets the target by a narrow
  margin on the duration. In the test list (seed 1, strides +1, +2, -1 and
  +3 by thread, fixed start lines) the disable ends within 597 cycles
  (limit 600) and keeps 93.4% of the access rate (0.198 against 0.212
  accesses a cycle), with 46 hardware prefetches sent during it. The make
  target runs it with ``+moved_streams``, where the seed deals the four
  strides to the threads, two threads each, and moves each stream's start
  line by up to 511 lines. At seeds 1 to 5 the disable ended within 588 to
  597 cycles and kept 89.0% to 105.4% of the access rate, with 44 to 62
  hardware prefetches during it, the same figures in the team simulator
  and in Verilator. The worst duration, 597 cycles at seed 5, leaves 3
  cycles of margin, so another seed may miss the target.

- ``room_aged_prefetch`` reaches the case of AM-3 only through a prefetch
  of a line that waits in a write-back buffer. A prefetch kept by the room
  rule of its pass was granted in the first cycle in which it could be in
  every other round. With one miss arriving a cycle and one grant a cycle,
  no demand miss or ownership request is ready ahead of such a prefetch
  unless one is released in that cycle. ``room_aged_busy`` releases a load
  miss queued behind a write-back buffer with the WbAck, swept around the
  prefetch's turn. In rounds where the WbAck comes one or two cycles after
  the prefetch's turn, the kept prefetch's request goes out about 180
  cycles after it was taken, about 20 cycles after the home lets the held
  grants go and while the store loops still run. Only 3 requests went out
  between that release and the prefetch's, and 8 to 23 ownership requests
  of stores taken before the release went out after it. The ports do not
  show which of those stores had their request queued rather than still in
  the store buffer, so that the prefetch was allocated in the ownership
  class ahead of queued ownership requests is inferred, not seen. The reach
  rests on a one- or two-cycle window that a change in the miss queue's
  timing would move.

- Ten cover points are reached by no test in ``make coverage`` (131 of 141
  reached in the CI run of the present design) and are listed in
  ``dv/tests/coverage_known_misses.txt``, each with its reason:
  ``MqDemandBusyThread0`` to ``MqDemandBusyThread7`` (a thread's younger
  requests replay behind its demand park, and its wake comes only after the
  fill has freed the demand entry) and ``SnpUniqueBeforeInstall`` (no snoop
  comes between CompData and CompAck). A snoop that the home sent before
  the CompData belongs to another transaction of the line, which the home
  ends only after this cache's SnpResp, so that snoop's lookup is over
  before the CompData is sent. ``SnoopBehindFill``, the tenth, is listed
  under Tests that fail.
- ``demand_behind_joined_prefetch`` tries the only other route to the
  ``MqDemandBusyThread`` points that we found. Another thread's load joins
  a thread's core prefetch while it waits in the miss queue behind a
  write-back buffer, so the entry is served as a demand miss, and the
  thread then loads a line of another set. In a coverage run of that test
  alone the loads joined (``ParkMissJoin``), but no ``MqDemandBusyThread``
  point was reached and the thread's own load never replayed, so such a
  join does not take the thread's demand entry.
- ``SnpSharedSmA`` was listed because the home snoops for a peer read only
  an owner that its directory records, and a line under SM_A is held in S.
  The home's obligations in Marikina-L1D interface do not require that, and
  ``snoop_shared_upgrade`` reaches the point with a peer read that the home
  puts ahead of this cache's CleanUnique and snoops this cache for. A
  coverage run of that test alone showed the point reached, and it has left
  the list.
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
  interface leaves free. Rows 9, 36, 43 and 60 are proved equivalent. The
  requirements name eqy or mcy for such proofs, and row 9 uses eqy. Rows 36
  and 43 rest on reachable-state invariants that eqy's matching of registers
  cuts, and row 60 rests on the units around S2, since the kind of a pass is
  an input of the S2 module. These three are proved by SymbiYosys properties
  on the mutated thread control, prefetcher and pipeline (Marikina-L1D
  verification, Mutants). We did not try eqy on the whole pipeline for row
  60.
- Row 60's proof runs on the pipeline of the formal build (two threads,
  two sets, two ways, two MSHRs) without the prefetcher, not on the shipped
  sizes. Its argument, that the arbiter offers no MainPrefetch pass in such
  a build, does not depend on the sizes, but the full-size pipeline was not
  proved.
- An eqy script for row 43 that kept two registers out of the matching, as
  row 9's script keeps three, reported equivalent a copy of the prefetcher
  that is not equivalent (its training store flag loaded with one). That
  script was dropped. Row 9's script, run once on a copy of S2 with the
  fault of row 16 (the miss's upgrade flag stuck at zero), reported it
  different, but that is one copy only and its fault is not in the
  partitions that the script leaves unmatched.
- The table holds 27 rows in control logic and 27 in data logic. The first
  30 rows hold 17 and 13, because the rows drawn in place of removed ones do
  not keep the kind of the row they replace, and a draw of one row takes a
  control line. Rows 53 to 64 were drawn 4 control and 8 data to even the
  table out.
- Rows 53 to 64 cover the changed lines of the side unit, the S2 stage, its
  hazard part and the MSHRs. The S2 core part has no new row, because its
  one changed line (``end else if (own_room_i[thread])``) is a line the draw
  script never takes.
- Rows 57, 58, 61 and 63 name ``pf_room_pressure_loads``, the load-only form
  of ``pf_room_pressure``. ``pf_room_pressure`` now passes and kills rows
  57, 58 and 61 as well, but not row 63, whose counter 61 falls one short
  within the bound that the monitor's rule for a store waiting for room
  loosened by 44 (Marikina-L1D verification, Mutants). Rows 56, 57,
  58 and 61 are killed by assertions of the design and the bound
  properties, not by a check of the testbench. Row 49 is killed only by the
  miss queue's assertion ``HeldPrefetchWaits``, and the checks of
  ``pf_mshr_room`` itself pass on it.
- The last run of the whole table (54 rows) was in the team simulator on the
  present design, with 48 rows killed, 4 proved equivalent and 2 waived. In
  Verilator, rows 1, 10, 21, 23, 35, 45 to 49, 53 and 64 were run on the
  present design, and rows 2, 3, 7, 12, 40 to 42, 50, 51, 54 to 58 and 61
  to 63 on the design before the ``PrefetchAge`` parameter, which at its
  default changes no logic. Rows 16, 31, 32, 34, 38, 39, 52 and 59, drawn or
  moved since the prefetcher, were run in the team simulator only.
  Each Verilator run of a top-level test builds the whole testbench, and we
  did not have the time for all of them (Marikina-L1D verification,
  Mutants).
- Of the deliberate test bugs of the reference checker, row 13 fails every
  checker, but the present checker reports fewer errors than the base one,
  and the refused reads have not been compared one by one. Row 17 granted
  snoop data passes on a locked set without a checker error. Row 18, an
  eviction read that ignores the word locks, was caught by both checkers
  when the table was first run and is caught by neither now, with 78
  eviction reads on a locked set. In both rows the lock may have been on
  another line of the set, and we have not analysed whether the peer or the
  home received a value it may not see (Marikina-L1D verification,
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

- ``side_room`` proves that the write-half queue is never pushed while
  full for 14 cycles from one state (line A in M, a load miss to line B of
  the same set open), on the small build with the queue cut to two entries.
  The queue of eight is checked only by the same assertions in simulation
  (``RmwRoomKept``, ``RmwNoPushFull``). On a copy whose arbiter ignores the
  room, the task found a failure at step 3, but the tool then stopped on its
  conversion of the trace, so a real failure of this task shows as an error
  rather than a trace.
- The bound of four cycles with ready held low for room, plus one for each
  snoop in the main slot, is derived by reasoning and asserted in simulation
  (``ArbRoomLowBounded``). No proof covers it.
- Every task of ``formal/proofs.list`` but four is bounded. ``outcome``,
  ``outcome_order`` and ``fill_spacing`` are proved unbounded by ABC's
  ``pdr``, and ``fill_holds`` by induction of depth 20 on thread control
  alone. ABC's ``pdr`` gave no answer on the bounded properties. Their
  depths, in cycles from reset or from the end of a scripted start, are:

  - from reset, ``line_one_way`` at 19, ``credits_out``, ``credits_in``,
    ``credits_limit``, ``side_write`` and ``fill_s0`` at 18,
    ``mshr_one_line``, ``one_writer`` and ``word_lock`` at 16, and
    ``line_pending`` at 15
  - the covers from reset, ``reach_ack`` at 17, ``reach_fill`` and
    ``reach_snoop`` at 13, and ``reach_early`` at 9
  - from the eviction start, ``evict_aged`` and the cover
    ``evict_aged_reach`` at 16, ``evict_one_writer``, ``evict_dirty``,
    ``evict_lines`` and ``evict_credits`` at 14, and the covers
    ``evict_reach`` and ``evict_refill`` at 12
  - from the stream start, ``prefetch_rules`` and the covers
    ``reach_prefetch_pass``, ``reach_prefetch_miss`` and
    ``reach_prefetch_giveback`` at 14
  - from the side start, ``side_room`` at 14 and the cover
    ``side_room_full`` at 12

  The proofs from reset reach one miss with its fill and the snoops around
  it, but no dirty eviction. On a copy with a planted fault the second fill
  into a set came at step 18, so only ``line_one_way`` can see one, at its
  last step (Marikina-L1D verification, Formal).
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
- The prefetch proofs (``prefetch_rules`` and the three ``reach_prefetch_*``
  covers) start from one state with thread 0's load stream trained and look
  14 cycles ahead, because no MainPrefetch pass is reached within the depths
  of the proofs from reset.
- The aging rule is proved only with ``PrefetchAge`` cut to 2
  (``evict_aged``), for 16 cycles from the eviction start. The first aged
  prefetch is reached at step 15, so the proof checks only its first aged
  cycle. The prefetch that the cover reaches is a core prefetch waiting
  behind the write-back buffer of the evicted line. The miss queue ages core
  and hardware prefetches alike, but no proof reaches an aged hardware
  prefetch. The age of 64 is checked only by ``AgedPrefetchAsksGrant`` in
  simulation, which no run has been seen to fail. ``room_aged_prefetch``
  reaches the case of AM-3 through a prefetch that waits behind a
  write-back buffer, and ``room_aged_busy`` keeps a core prefetch queued
  past that age behind busy MSHRs with no write-back of its line. Both
  passed with the property in both simulators at seed 1. The aging itself
  is tested by the miss queue unit test ``pf_aged``.
- ``LineOneWay``, ``LinePendingOneWay`` and ``OneWriter`` count a way whose
  tag fails parity as holding no line, or the line of its MSHR under an
  upgrade. The proofs never see a bad tag, because the harness plants no
  error, so that part of the three properties is checked in simulation only
  (``pf_stress_errors_alias`` and the ``err_tag_*`` tests).
- ``prefetch_unit`` proves the prefetcher's give-back and offer rules on
  the unit alone, with two threads and two MSHRs. The stale rule for a
  disabled thread cannot be seen at the unit's ports, for the reason given
  above for the unit testbench, and the rule for a renewed entry is seen
  only together with the count test. So no fault in the give-back logic
  alone can fail ``DisabledGivebackIgnored``. It was seen to fail on a fault
  that keeps a disabled thread's entries (Marikina-L1D verification,
  Prefetcher unit alone).
- The stream table model of ``prefetch_unit`` was written with
  ``rtl/mkl1_prefetch.sv`` open, and its candidate choice, eligibility test
  and round robin repeat the unit's code line for line under other names.
  ``UnitMatchesModel`` therefore shows that the unit matches that
  transcription, not an independent reading of Marikina-L1D unit
  interfaces, section Prefetcher. A slip common to both would pass it. The
  independent checks of those rules are the port properties of the same
  task (``OfferHasRoom`` and the give-back properties, stated from the port
  history) and the prefetcher unit testbench, whose model was written from
  the specification alone.
- The properties of ``prefetch_unit`` are also written as concurrent
  assertions, and the harness elaborates without its formal define in
  Verilator and slang. No testbench instantiates it, so they have not run in
  either simulator.
- When ABC's ``bmc3`` finds a counterexample, from a scripted start or from
  reset, SymbiYosys stops with an internal error while it writes the trace,
  so the task ends as ERROR, not FAIL. It still fails ``make formal``. For
  the faults of Marikina-L1D verification, Formal, we read the failing
  property from the engine's output number and the model's witness map.
- ``PrefetchGivenBack`` takes the drop reasons other than room from the
  lookup results that S2 hands its prefetch decision, so a fault in the
  lookup itself is left to the other properties and the tests.
- ``make formal`` allows each task 900 s of wall-clock time, and
  ``reach_ack`` needs 300 s to 400 s of CPU time, so a CI run on a busy
  machine can fail on time alone. The whole step has been timed only with
  two jobs on a shared machine since the aging tasks were added, not on 8
  cores (Marikina-L1D verification, Formal).
- The pipeline protocol model runs with at most four new events, at most
  one of them a hardware prefetch, and its run with a prefetch and no misses
  of other sets has no maintenance request. It leaves out AMOs, partial
  drains, core prefetches, FENCE, replacement, partition masks, way disable,
  the hold timers, more than one request per thread in flight, link credits
  and activity, and of the prefetcher its training, the candidate register
  with the offer rule and the give-back of a pass dropped for room, the wait
  of a candidate, the count of the 64-cycle age (a queued prefetch may age
  at any time), the queue room rule, ownership requests of other sets and
  the quiesced report. MSHRs run short only through abstract misses of other
  sets. The rule that a PREFETCH.W is dropped beside a miss already queued on
  its line in S is not checked, because the case needs five events and the
  model could not tell it apart (Marikina-L1D protocol, Models).
- Marikina-L1D architecture and unit interfaces do not say what a queued
  upgrade does when its line in S is removed before it has its MSHR. The
  protocol's rule (Marikina-L1D protocol, Decisions) keeps the way reserved
  and sends the entry as ReadUnique, and the pipeline model checks it for
  stores, SCs and hardware PREFETCH.W, but it has not been compared with the
  RTL, and none of the tests that Marikina-L1D verification lists aims at
  that window.
- ``make model`` with two checker threads passed each run within the
  five-minute limit of a run, the longest in 187 s at a load of 19 to 27.
  The run time follows the machine's load far more than the state count. A
  run of the model before its last change took 261 s for the prefetch run
  at a load of 22 to 29, and before its cut the prefetch run passed the
  limit at a similar load, so a run on a busier machine can stop at the
  limit.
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
- ``pf_reach_tag_parity`` and ``pf_reach_evicting`` cannot see the
  MainPrefetch pass at the ports and place it from the stream's accesses,
  its request and the line's WriteBack. Their sweeps were set from the
  timing seen on the present design (the pass about 50 cycles after
  access 5 completes, and access 5 trained about 330 cycles after access 4
  was first taken), so a change in that timing can move the window out of
  the sweep, and the tests then fail on their counts. The count of
  ``pf_reach_evicting`` also rests on a testbench margin of 16 cycles for
  the maintenance lookup that marks the line, which the specification does
  not bound.
- The planted tag error of ``pf_reach_tag_parity`` is not seen at the
  ports, so the test marks its set busy in the port monitor while the bad
  tag stands, and the monitor's skip check does not look at that set
  meanwhile.
- ``pf_reach_tag_parity``, ``pf_reach_evicting`` and
  ``snoop_lost_writeclean`` run in the full build only, at seed 1.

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
