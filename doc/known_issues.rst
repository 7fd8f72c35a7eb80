Marikina-L1D known issues
=========================

This is the one list of what fails, misses its target, is not built or not
run, and what our checks leave open, each with its reason. Apart from the hang
of the two-way build and the poisoned write-back of ``err_random_double_peer``
in Verilator below, nothing here is known to corrupt data or hang the block in
the tests we run.

Failing tests and missed targets
--------------------------------

- ``err_random_double_peer`` (``known-issue:verilator``) fails in Verilator
  on the present RTL and passes there on the RTL before the changes to the
  snoop credits, snooped holds and way sweep. At cycle 1480 a write-back of
  line ``0x90e43`` carries poison on word 7, where the reference model saw no
  poison reach that word. The simulator run of the same test passes, and its
  random draws differ. In Verilator it also passes on the snoop credit
  changes alone and on the way sweep changes alone, so the snooped hold cut
  or the merge of the three is the suspect. It is not traced, so it may be a poison bit set on good
  data, which would corrupt it, or a case the reference model does not follow.

- A snoop to a dirty line can start its data 13 cycles after its transfer
  when a write half of its line waits behind others in the side unit's
  write-half queue at the transfer. The queue writes one entry a cycle, so
  with seven queued and the snooped line's last, the data read waits until
  cycle 8 (design review SB-11). ``snoop_dirty_burst_amo`` and its minimal run
  (``known-issue``) reach it with AMOs of four threads to the snooped lines
  beside AMO streams of other sets: 3 of 264 dirty snoops take 13 cycles at
  seed 3 and 2 take 13 on the minimal build at seed 2. A mend would let the
  snooped line's write half leave ahead of the others, or merge it into the
  data read, and is not built. Every other snoop of the tests meets its
  bound. Over seeds 1 to 3 of ``snoop_stress`` on both builds the worst are 6
  cycles clean, 12 dirty and 16 held, and under ``snoop_stress_dirty_bursts``,
  with the home recalling up to six dirty lines at once, 11 dirty and 17 held
  (``make snoop-latency``, ``make test``).
- The bound of three failed SCs in a row for LR/SC loops against the peer
  holds only if the core presents each SC woken by its own upgrade so that
  the block takes it within 6 cycles of the wake (Marikina-L1D interface,
  Line holds). The block itself can keep the SC out of that window. Ready
  held low for write-half room or behind snoop lookups can cover the whole
  window, and the SC replays while a snoop of an unheld line of its set waits,
  because S0 cannot compare its line with the snooped one (design review
  SB-12). A core that serves its eight threads strictly in turn cannot meet
  the window either. In ``held_lrsc_limit`` on the minimal build, 165 of 255
  SCs presented at the end of the window were taken one or two cycles late
  with no other request taken in their cycle. The window is what the
  24-cycle bound of a held line leaves, since every cycle added to it costs
  a cycle of that bound. No data is lost.
- The snoop bounds count every cycle, but the home may return its credits on
  the response and data links at any pace. Two data credits freed 20 cycles
  after use put a dirty snoop's first beat at 19 cycles (design review SB-6).
  The interface sets no credit obligation on the home.
- A snoop of a clean line in E can miss its bound of 8 cycles when a scrub
  of a word of that line, after a corrected single-bit error, holds a side
  lock on the line's way as the snoop's lookup passes. The lookup then asks
  for a data pass, which answers without data about 9 cycles after the
  snoop's transfer. This was found by reasoning (design review, PM-2), and no
  test reaches it.
- The two-way build (``+build=ways2``), which is tested but not shipped, hangs
  when eight threads keep missing on three or more lines of one set. The set's
  two ways take the misses and store ownership requests in turn, and each line
  leaves before the request it was filled for completes. A woken LR replays
  until its line is evicted and then parks again, stores stay in their store
  buffers while their lines are fetched in M and written back in turn, or are
  not asked for at all, and parked AMOs and SCs are not woken. No request
  completes and the watchdog ends the run in
  ``random_set_conflict_ways2_latency12_seed22``,
  ``snoop_lock_clean_ways2_seed48``, ``evict_one_set_ways2_seed59`` and, in
  the simulator only, ``random_set_conflict_ways2_earliest_seed29`` and
  ``random_set_conflict_ways2_woken_seed36`` (all ``known-issue``). We suspect
  victim choice and the fill holds when every way of a set is reserved or held
  (replacement, and the park and replay controller), and have not traced it.
  The same programs on the eight-way builds pass. A shipped build with all
  but two ways of a set disabled has not been run under such traffic.
- A stored tag that goes bad between a maintenance read's decision and the
  read itself leaves the line alone. It stays marked evicting until a lookup
  drops it with a tag parity report, and a way-disable sweep of that way
  waits until then. This was found by reasoning, and no test reaches it.
- ``reach_snoop_behind_fill`` (``known-issue``) does not reach
  ``SnoopBehindFill``, a snoop in S2 one cycle behind its line's fill pass.
  The home snoops only after the CompAck, which the fill pass queues in S2, so
  the ports cannot reach it, and ``mkl1_pipe_s2_hazard`` has 3 of 4 lines
  covered.
- A snoop of a line in E whose word a store of this cache is merging is
  answered within the dirty-line bound of 12 cycles, with data once the line
  is M, not within the 8 cycles of a clean line. We read the requirement's
  clean line as one that no store of this cache is changing, and ``make
  snoop-latency`` counts such snoops as dirty.
- An AMO or SC replays while an eviction read or snoop data pass waits on its
  set, and on the set of a snoop from its transfer until its data pass
  unless every snoop of the set is to a held line and a hold younger than 7
  cycles waits for its thread. Nothing bounds its wait under a steady
  stream of snoops to that set. The interface gives no bound for it, and no
  test measures it.
- The stride streams miss the target of 1.5 times the access rate with the
  prefetcher off. The lowest figure known is 1.32 times (0.234 against 0.177
  accesses a cycle), with a core that presents a request whenever ready allows
  and re-issues each replayed request in the cycle after its outcome, measured
  outside the project's tests over six runs that differ only in the random
  choices of the core and L2 models. ``perf_stride`` (``known-issue``) gives 1.37
  times with the testbench's core, which re-issues a replayed request only
  after the outcomes of its thread's younger requests (``make perf-stride``,
  0.248 against 0.181 accesses a cycle). There demands found 1.9% of lines
  filled, 87.1% joined late and 11.0% missed, with 12.4 MSHRs and the main
  slot busy in every cycle. A late line costs four main slots (prefetch pass,
  fill pass, the joining pass that parks and the woken load's pass), which
  caps this workload near 0.25 lines a cycle (design review AM-4). Going
  further needs the fill to complete a parked load that joined late, which
  changes the core's park, wake and re-issue contract and is not taken, or the
  main slots of the second load port. The usage target is met (95.6%).
- A way disable of a fully dirty way keeps less than 70% of the access rate
  when every line is dirty and each thread uses several lines of the way. A
  thread whose line in the way is swept stays parked until the sweep's last
  write-back grant once its refetch evicts a dirty victim, because a victim
  outside the way takes a write-back buffer only when no line of the sweep
  waits for one. The sweep takes the lines it sees in use (hit since the
  command, or kept by the set's PLRU tree at every level but one) last, one
  thread's lines together, which parks the fewest threads for the shortest
  time, and its 64 lookups and 64 eviction reads take about 22% of the main
  slots. ``way_sweep_shared``, with four lines of the way among each thread's
  eight, keeps 64.9% to just under 70% of the rate in disables of 576 to 582
  cycles (seeds 1, 3, 7 and 12, and 2 minimal), and
  ``way_sweep_shared_mixed``, with two to four such lines a thread, 66.8% to
  69.3% (seeds 1 and 5, and 6 minimal), all ``known-issue``, in the
  simulator. Verilator draws other lines, and there seeds 3, 7, 12 and 2
  minimal of the first keep 58.3% to 69.1% and the other runs 70.6% to
  73.2%. Letting the 32
  refetches' dirty victims take buffers would add about eight turns of 36
  cycles to every buffer, so such a workload cannot meet both figures in this
  design. With all 64 lines of the way in use, every thread is parked from
  about 60 cycles after the command to its end (design review SB-14).
- A store that misses shortly before a way disable and takes the way's line
  of its set as its victim fills that way again in M, so the sweep has one
  more dirty line than the way held, a buffer takes 17 turns and the disable
  ends near 606 cycles, or 616 with five such stores (design review SB-13).
  This was found by reasoning, and no test reaches it.
- ``make synth`` gives a worst setup slack of -617.3 ps (full build) and
  -165.6 ps (minimal) at the slow corner, from the S1 record into the line
  state (full) and from the store buffer's lookup into the line state
  (minimal). It uses ideal clocks and fan-out wires before repair and
  moves by 100 ps or more between runs, and the layout meets the clock
  (``make pnr``, +89.6 ps at the slow corner).
- An all-hit stream in one word group with sub-word stores reaches 0.75
  accesses a cycle (``dr13_word_group_stores``), because every access needs
  that group's banks. The 0.95 target is defined over both groups (``make
  perf-hit``), so this is a bank layout limit.
- ``make coverage`` reaches 141 of 151 cover points, and the other ten are
  in ``dv/tests/coverage_known_misses.txt``. The eight ``MqDemandBusyThread``
  points are missed because a thread's younger requests replay behind its
  demand park and it wakes only after the fill frees the demand entry
  (``demand_behind_joined_prefetch`` tries the other route and reaches none).
  ``SnpUniqueBeforeInstall`` is missed because no snoop comes between CompData
  and CompAck, and ``SnoopBehindFill`` is above.
- CI aims at half an hour. Its last run took about 1,880 s on 8 cores. On a
  machine of 2 cores it has not been timed.

Way prediction
--------------

- Parity on the partial tag copy finds one bad bit. Two bad bits that keep the
  parity and break a hit way's match would leave that way unread and the load
  using an unread bank (``WayPredictCopyAgrees`` fails on such a copy in
  simulation), so the interface's promise that a copy error costs only reads
  holds for single-bit errors.
- The way prediction tests' lower bound on counter 63 is the hits the ports
  show for certain, weaker than the interface's one way read for every hit.
  ``wp_set_side`` runs its scrub rounds only with SECDED and four ways or
  more, because the testbench's backdoor maps only ``NumWays`` banks.
- The power of the copy's 8,705 flops against the bank reads saved is not
  measured, as the flow gives only area and timing. The target is bank reads
  per access.

Not built or not run
--------------------

- A load whose bytes all come from its own store buffer still misses and parks
  when its line is absent, which costs time, never data.
- The routed netlist is proved equal to the RTL one kept module at a time,
  never whole, at the full build's parameters, and the minimal build is
  neither laid out nor proved. Kept modules are not optimized across their
  borders, so logic behind unread outputs stays in the layout (``make
  synth-area``). The pipeline's stage modules are proved inside ``mkl1_pipe``
  and ``mkl1_pipe_s2``.
- Input pins of kept modules that their own netlist never reads are tied to
  0 in both designs of a proof where they are undriven, and also where the
  proof of the parent differs at such a pin alone. The last ``make pnr`` tied
  46 undriven pins in the top.
- The layout gave the side unit (``mkl1_pipe_rmw``) two input ports that its
  RTL lacks, although the flow asks it to keep the ports of every kept
  module. The side unit is therefore proved only inside the proof of the
  pipeline, netlist and RTL together, and that proof runs without the
  equivalence check's rule on control registers, as the tool notes in
  ``tools/`` describe, so glitches on the resets and enables of the pipeline
  and the side unit are not checked there.
- A snoop or eviction read with errors in two words reports and scrubs only
  the lowest, because a pass has one report and one scrub (Marikina-L1D
  interface, Errors).
- A queued upgrade's way stays reserved at a tag parity drop only from the
  first lookup of its set after the upgrade's S2, so a tag turning bad in that
  one pass would be dropped unreserved. No test or proof plants there.
- Only a core access and a missing snoop lookup act on a tag parity error,
  because the line state has one write port. One SM_A tag rewrite is pending
  at a time, so a bad tag under a second SM_A MSHR is reported by the next
  lookup of its set and written good by its Comp. A lookup reports one error,
  so if one lookup alone sees two unreported SM_A tag errors of a set and the
  second line's Comp comes first, that error is never reported, and no test
  plants there.
- ``reg_reset_mid`` cannot run with ``+pf_enable``, which delays the program
  past its first read in the release cycle. ``pf_reach_tag_parity``,
  ``pf_reach_evicting`` and ``snoop_lost_writeclean`` run on the full build at
  seed 1 only.
- ``r3_01_woken_load_amo_stream`` has never run on a design with the fault of
  R3-1, which the design never had.

Gaps in the prefetcher checks
-----------------------------

- The ``_pf`` runs of the random and LR/SC tests (``random_mix_1_pf``,
  ``random_peer_1_pf``, ``random_hot_peer_pf`` and ``lrsc_peer_loops_pf``)
  check only that no prefetch is sent, as each line has its own page, and the
  stress tests run no maintenance by address or CBO on stream lines.
- ``pf_stress_reset``'s bound of 16 cycles for the first request after a reset
  is the testbench's, since the interface lets ready rise later. The monitor
  checks the 64-cycle age only after a thread is turned off or held, with a
  testbench margin, and the stride tests time two such cases.
- ``pf_stress_errors`` and ``pf_reach_tag_parity`` excuse the skip check in
  the set of a standing planted tag error, and every skip it met in the
  ``pf_stress_errors`` runs was excused, so it is weak there.
- ``pf_stress_reconfig`` without ``+stress_dealt_actions`` writes each hold
  whenever its draw comes, so it reaches its two holds of a thread with a
  hardware prefetch waiting only through the block's timing. In the
  simulator the streams runs reach five, six and four such holds at seeds 1,
  2 and 10, and ``pf_stress_reconfig_seed5`` reaches six. On Verilator seeds
  2 and 10 reach six and four, and ``pf_stress_reconfig_seed5`` six. A change
  of the block's timing can leave any of them short.
- No check counts the park of a load within the hold margin of
  ``THREAD_PARK`` that ``pf_stress_reconfig_streams_seed2`` and
  ``pf_stress_reconfig_seed5`` stand for. A probe outside the lists (a
  message from the monitor at each such park) found one before the fill at
  seed 2 in the simulator and on Verilator, and one before and one after the
  fill at seed 5 in the simulator, but none there on Verilator, where the
  run's timing differs (two holds with a prefetch waiting, against four).
- The monitor takes a store that completes while a request of its line is in
  flight as a certain demand join, although the thread room rule makes that
  unclear too. This was found by reading, and no test hits that window of
  about three cycles.
- A stream line requested right after a WriteBack of its set is taken as
  possibly the prefetch's, joined late, because a prefetch with a dirty victim
  waits for a write-back buffer (Marikina-L1D interface, Hardware prefetch),
  so a skip in such a set is not seen.
- A join recorded against a queued entry reaching S2 after the fill was
  offered is shown by ``tb_pipe`` only against an MSHR, and
  ``model_prefetch_late_join`` cannot show at the ports it hit the window.
- A store's ownership request needs two free entries, which a formal-build
  thread has only with its queue empty. No check looks for a store delayed by
  it.
- ``pf_join_class`` does not show a join, because its ``PREFETCH.W`` may find
  B still in M (``pf_join_class_after_writeback`` shows it), and
  ``pf_join_class_alone`` cannot tell one that found B present from one lost.
- The monitor checks a prefetch's MSHR room only while no waiting prefetch can
  have aged, so most go unchecked (642 of 679 in ``pf_streams_load``), and the
  thread room counts only misses tied to one thread.
- The monitor sees a skipped stream line only as a demand miss behind a
  prefetch two strides on, which traffic in the set excuses (both such misses
  in the stride tests were).
- A request for a line that only a store short of room waits for is of unclear
  cause (672 of 1,290 in ``pf_streams_store``), and the lower bound on counter
  61 is loosened by as many (102, and 44 in ``pf_room_pressure``).
- After an upgrade of a prefetched S line, a load between Comp and CompAck and
  an SC's first use are unclear to the monitor, and ``pf_upgrade_hit`` avoids
  them. Snoops to a prefetch awaiting CompData under an exact home come only
  on lines dropped by a CBO (``pf_snoop_exact``), never by a clean victim.
- The give-back rule for a take whose thread was disabled or entry renewed is
  not seen at the prefetcher's ports, so ``prefetch_giveback_stale`` and
  ``DisabledGivebackIgnored`` cannot fail on it alone.
- The prefetcher testbench's miss queue model leaves out joins, write-back
  waits and MSHR holds, and the smoke testbench has open rooms, no give-back.
- ``pf_way_disable_cost`` takes 579 to 585 cycles against 600 at seeds 1 to 5
  (``make way-disable-stride``). Without the rule that a prefetch's turn gives
  way to a waiting eviction read, the wait of two cycles took 606 to 624, so
  the margin rests on that rule.
- ``room_aged_prefetch`` reaches AM-3 only behind a write-back buffer, and
  ``room_aged_busy`` in a one- or two-cycle window, where the prefetch passing
  queued ownership requests is inferred, not seen.

Gaps in cover points and directed tests
---------------------------------------

- The credit points of the inbound links are the receiver's full queue
  (Marikina-L1D verification, Cover points).
- ``snoop_open_miss`` and ``snoop_clean_pending`` reach each kind in one round
  (4 of 64 and 2 of 48), and ``model_upgrade_loses_copy``,
  ``model_capture_own_store`` and ``model_stale_writeclean`` (three) are as
  narrow.
- ``reach_drain_cancel``, ``reach_shared_wait_rmw`` (1 of 8 offsets),
  ``pf_reach_tag_parity`` and ``pf_reach_evicting`` reach their windows in
  sweeps set from present timing, so a small timing change fails their counts.
  ``pf_reach_evicting`` also rests on a testbench margin of 16 cycles.
- ``model_sc_drain_window``, ``model_fill_bypass_data`` and
  ``evict_snoop_race`` infer their colliding event from the ports.
  ``model_buffer_claim`` never makes the eviction read wait for a buffer,
  because there are four, and ``model_evict_before_fill`` and
  ``model_snoop_from_array`` reach their cases by other means.
- ``random_hot_peer_poison`` needs two core reads after a peer write to a word
  that poison reached, and its seed decides whether they come. The programs
  are drawn from each simulator's own generator, and the testbench's random
  peer writes fall on any word of a line, while the programs use words 0, 3
  and 6. Of seeds 1 to 20, seeds 1 and 8 fall short in Verilator (one such
  read at seed 8) and seed 18 in the team simulator. It runs at seed 15, where
  Verilator sees 21 such writes and 92 reads, and the team simulator 18 and
  90.
- ``reach_drain_cancel`` removes the line only as a clean victim, no test aims
  a sweep, invalidate or tag parity drop there, and the checker does not model
  the dirty word a tag parity drop loses (Marikina-L1D interface, Tags).
- Only ``tag_parity_queued_upgrade`` aims at an upgrade still in its miss
  queue, and no test aims a SnpUnique, sweep or CBO at one. There the protocol
  model reserves a swept line's way while the RTL skips the line (Marikina-L1D
  architecture, Misses, MSHRs and fills), both within the interface, and the
  model checks only its own order.
- ``err_retire_refused`` covers the already-disabled and busy reasons in one
  case, because a disabled way holds no line to find an error in.
  ``miss_side_write_stream`` bounds a miss's read request by 64 cycles, a
  testbench bound, because the interface gives none.
- ``snoop_lock_clean``, ``snoop_lock_dirty`` and ``make snoop-latency`` infer
  that a snoop met a word lock of its set from the ports, from AMOs and
  sub-word stores of other lines of the set near its transfer, and the block's
  own locks are not seen. ``snoop_stress`` also infers from the ports which
  snoops meet a line hold. A snoop within 20 cycles of its line's CompAck, or
  from the cycle before an LR's complete outcome to 4 cycles past the end of
  that LR's hold, is held to the 24 cycles of a held line, even where the
  block has already ended the hold. ``evict_lockout_amo`` and ``evict_lockout_sc`` hold
  the write-back to the eviction read's bound plus a testbench margin of 16
  cycles for the CBO's pass and the link.

Gaps in line holds, LR/SC and the checker
-----------------------------------------

- Three SC failures in a row are bounded only if the core takes a woken SC
  within 12 cycles, so tests that throttle the core only count late SCs
  (Marikina-L1D verification, Progress and holds). The bound counts failures
  across both caches, so a thread may lose every SC to the peer (130 in a row
  in ``lrsc_peer_loops``).
- ``model_lrsc_readunique_livelock`` does not hold an LR that joins a miss in
  flight to the ReadShared rule. Bytes a load may take from its store buffer
  are exempt from the one point rule, as the checker does not see forwarding.
- A byte with several candidate writes places only writes before or after all
  of them, an ambiguous AMO or SC read gets no atomicity pair, and a byte a
  retired write or reset base may have given places nothing.
- Poison in this cache is followed as "may be present", so the error tests
  check planted errors themselves and a peer read of a possibly poisoned word
  is only counted. Tests sweeping or maintaining through APB do not hold SCs
  to success.
- The checker takes write-back data as a read from any time before it was
  sent, so a write-back that carries an older copy of its own line is seen
  only when the home's copy is read later, by a fill, the peer or the end of
  the run.
- An operation by set and way or of the whole cache that writes back the
  line which refilled its way, with that line's own address and data, looks
  at the ports like one whose lookup came after the refill. The write-back
  race tests therefore check only the data there (``wb_race_set_way``,
  ``wb_race_whole``), and hold only operations by address and CBOs to
  sending nothing for the refilling line and leaving it in its way.
- The race windows of the write-back race tests are counted at the ports. A
  run counts when its racing event started after the operation was taken,
  before any write-back of the line and before the operation finished, which
  does not show whether the operation had decided its read by then.
  ``wb_race_whole`` and ``wb_race_cbo_inval`` passed on the RTL before the
  owed eviction reads at seeds 1 to 4, so they are not shown to catch that
  fault. ``lr_replace_refill`` at seed 1 has no store buffer drain at its
  LR's read, so it does not reach the case of an LR whose reservation a write
  one pass ahead takes (``tb_pipe`` does).

Gaps in mutants and test bugs
-----------------------------

- Rows 8 and 30 are waived, because they change only the order of ready
  requests on the request link, which the interface leaves free. Row 9 is
  proved equivalent by eqy, and rows 36, 43 and 60 by SymbiYosys, because
  eqy's register matching cuts their invariants. Row 60 is proved on the
  formal build without the prefetcher, not at the shipped sizes. An eqy script
  for row 43 passed a non-equivalent copy and was dropped, and row 9's script
  was checked against one faulty copy only.
- Row 77 (a snoop lookup of an E line asking for a data pass on a lock of
  any line of its set, not only its own) is killed only by
  ``snoop_clean_beside_drain``. Drains, scrubs and AMO and SC passes keep off
  a snooped set from the cycle after the transfer, so the fault shows only
  through a lock of another line taken in the transfer cycle or earlier and
  still held at the lookup. Even then the data pass answers a lone snoop in
  8 cycles, and the bound is missed only when younger lookups come ahead of
  the data pass, so the test's rounds are counted at the two gaps where the
  fault was seen.
- The first 30 rows hold 17 control and 13 data rows, because replacement rows
  do not keep their kind, and the whole table 43 and 32. The S2 core part has
  only the hand-made row 73, because the draw never takes its changed line.
- No row faults the S2 check that an eviction read of a clean, sweep or
  maintenance acts only on the line it was decided for. With that check
  dropped, ``tb_pipe`` and ``wb_race_case_a`` still pass, because no miss
  takes a way while a read is owed on it, and the pipeline's unit test has no
  case of a way that holds another line at the read. Row 74 faults the victim
  choice instead.
- ``pf_room_pressure`` misses row 63, so rows 57, 58, 61 and 63 name
  ``pf_room_pressure_loads``. Rows 56 to 58 and 61 are killed by assertions,
  not a testbench check, and so are rows 74 (``PipeVictimNotOwed``) and 75
  (``PipeEvictWaitBounded``). Row 49 is killed only by ``HeldPrefetchWaits``.
- The whole table has run in the team simulator only. Rows 16, 31, 32, 34, 38,
  39, 52 and 59 have never run in Verilator, and 17 rows ran there only before
  the ``PrefetchAge`` parameter, which changes no logic at its default.
- Checker test bug 13 is caught with fewer errors than before, bugs 17 and 18
  (word locks ignored) by neither checker, and bug 20 only at later reads.
  Whether 17 and 18 let out a value the peer or home may not see is
  unanalysed.

Gaps in formal and models
-------------------------

- The ``arb_snoop_*`` tasks bound the data pass of a dirty line only. A
  snoop to a held line and a lookup sent back after an install are not
  bounded there, since hold ends and installs are free inputs of the harness.
  The threads that holds of snooped lines wait for are a free input too.
  ``arb_snoop_total`` assumes no side word lock of a snooped line, which a
  write half queued at the transfer can break (Marikina-L1D architecture,
  Pipeline).
- Mutant row 84 (a way sweep's write-backs take turns with the victims'
  for the buffers) survives ``way_sweep_victims``, and also
  ``way_sweep_misses_before_seed2``, ``way_sweep_in_use``,
  ``way_disable_dirty`` and its minimal run. Victims outside the swept way
  wait while the sweep may still queue lines, so the dropped term decides
  only when the sweep's last lines and a victim wait together, and it may
  change no outcome. No proof of that was run, so the row is out of
  the CI set (``no`` in its last column) until a test or a proof settles it.
- Faults on several lines of the snoop table's held flags, the snooped hold
  cut and the way sweep survive the tests written for those rules, so those
  lines are checked only where a test happens to need them (Marikina-L1D
  verification, Mutants). They are not rows of the mutant table.
- The pipeline protocol model keeps one snoop and no timers, so the window
  in which a held thread's SC passes a snoop and the cut of snooped holds
  are proved only on thread control (``fill_holds``).
- ``side_room`` is proved for 14 cycles from one state with the queue cut to
  two, so the queue of eight and the bound on ready held low for room
  (``ArbRoomLowBounded``) are checked in simulation only.
- Most tasks are bounded and from reset reach one miss, its fill and snoops,
  no dirty eviction, and only in ``line_one_way`` a second fill into a set
  (Marikina-L1D verification, Formal). The ``evict_*``, prefetch and aging
  tasks start from one scripted state, so no eviction after other traffic is
  covered.
- The harness's home keeps no directory and sees the peer through one line, so
  a Comp after a snoop of another line is not exercised. A way reserved by a
  queued miss is outside ``LinePendingOneWay`` and ``MshrOneLine``.
- ``ScHoldKept`` and two WriteCleans of one line (the formal build has one
  write-back buffer) are checked in simulation only. ``DataPassUnlocked``
  reads the side unit's list of locked words, and no cover shows an SC or AMO
  meeting an owed data pass within its depth.
- Aging is proved with ``PrefetchAge`` 2 for the first aged cycle of a core
  prefetch, and the age of 64 is checked in simulation and by ``pf_aged``. The
  proofs see no bad tag, so the parity rule of ``LineOneWay``,
  ``LinePendingOneWay`` and ``OneWriter`` is checked in simulation only.
- ``UnitMatchesModel`` compares the prefetcher with a model that repeats its
  code, and the ``prefetch_unit`` properties have not run in a simulator. A
  ``bmc3`` counterexample ends the task as ERROR, not FAIL, which still fails
  ``make formal``. ``PrefetchGivenBack`` trusts S2's lookup results.
- Each task may take 900 s and ``reach_ack`` needs up to 400 s of CPU, so a
  busy machine can fail on time (the step took 738 s in the last CI run).
- The fill hold bound rests on fills three cycles apart, which thread control
  only asserts (``fill_spacing``), and ``fill_holds`` proves the count on
  thread control alone.
- The pipeline protocol model runs at most four events and leaves out much of
  the pipeline and prefetcher (Marikina-L1D protocol, Models), and does not
  check the drop of a ``PREFETCH.W`` beside a miss queued on its line.
- The first pipeline run of ``make model`` took 157 s with two checker
  threads at a load of about 32 to 39, but 448 s with three at a load of about 40
  to 60, beyond its five-minute limit. ``make model`` therefore passes as it
  stands only on a machine that other jobs do not load heavily.
