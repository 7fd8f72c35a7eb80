Marikina-L1D known issues
=========================

This is the one list of what fails, what misses its target, what is not yet
built, and what our checks leave open. Each line gives its reason. Nothing
here is known to corrupt data or hang the block in the tests we run.

Tests that fail
---------------

``hold_table_full`` fails, and it is listed as a known issue because it
does not reach its cover point (see Checks that leave gaps).

``reg_reset`` and ``reg_reset_minimal`` failed on the design with the
stride prefetcher because their list of unmapped addresses still held
0x4E4, which is now counter 57. The list takes 0x4F8 instead, but the two
tests have not been run since, so they stay listed.

``pf_random_peer`` fails on the design's own assertion ``PipeOneHitWay``
(one line hit in two ways, so data may be corrupted), at cycle 2976 with
seed 1 and cycle 3241 with seed 2 in Verilator, under random traffic of
every kind on four shared pages with the peer and every thread's
prefetcher on. The first came 6 cycles after the Comp of a CleanUnique of
a store stream. It has been handed to the pipeline's designers.

``pf_snoop`` does not reach its cases. In a run with 26 snoops to
prefetched lines, no snoop arrived while a hardware prefetch's CleanUnique
waited for its grant. The home now holds the snoop of a peer request for 90
cycles (``+snoop_delay``) and the peer writes just ahead of a store stream on
lines held shared, so that the CleanUnique can go out first. That version
reached 16 snoops to prefetched lines of the 20 it requires and stopped at
that count, so its count of snoops to waiting prefetches was not seen.

``pf_streams_store_distance1`` passes its checks of every prefetch but
reaches only 5 first hits on prefetched lines of its required 32, because
a store stream prefetching one stride ahead is almost always late.

``way_disable_cost_pf`` fails at its first register access, which the test
requires to take 3 cycles with no wait states. The testbench's own write of
``PREFETCH_CTRL`` after reset (``+pf_enable``) is still on the bus then, so
the access waits behind it. This is a fault of the testbench, not of the
block, and the run does not reach the way disable.


Targets missed
--------------

- ``perf_stride`` misses both prefetcher targets of Marikina-L1D
  interface, section Hardware prefetch. With seed 1 in Verilator the access
  rate was 0.215 accesses per cycle with the prefetcher on against 0.181
  off (1.18 times, against at least 1.5), and 75 of the 303 prefetch fills
  were hit first by a demand access and 213 joined late. Counters 57 to 61
  read 542 passes, 349 sent, 193 dropped, 75 useful and 259 late. Each
  thread seldom had more than two reads waiting, so its stream did not run
  ahead of its loads. That run took the share as useful fills alone. The
  test now counts late joins as used too, as the interface states, and
  prints the useful share as the timely share, but it has not been run
  since that change.

- ``make synth`` still reports negative setup slack at the ASAP7 slow
  corner: -319.0 ps on the full build and -330.0 ps on the minimal build
  (``SYN_BUILD=minimal``), against -1,385 ps before four rounds of
  restructuring. That figure is taken with ideal clocks and wires estimated
  by fan-out alone, before any repair, and it moves by about 100 ps from
  one draw of the tool to the next (-314.1 ps and -403.8 ps on one design
  before the pipeline split, the second with the tool's seed set by hand on
  a copy). The tool's own estimate with a layout model meets the clock with
  52 ps to spare on the full build and 41 ps on the minimal build, and the
  layout, which repairs and routes, meets it (``make pnr``, +112.4 ps at
  WC). On the full build the worst paths run from the store buffer's valid
  bits into the fill capture's merge of the thread's own store bytes. On
  the minimal build the worst runs from the S1 pass record into the S2
  result register.
- An all-hit stream confined to one word group, with sub-word stores, reaches
  0.75 accesses per cycle (800 accesses in 1,064 cycles, test
  ``dr13_word_group_stores``). Every access and every read-modify-write then
  needs the same group's banks. The 0.95 target is defined on a stream spread
  over both word groups, which ``make perf-hit`` measures, so this is a known
  limit of the bank layout rather than a missed target.

Not built or not run
--------------------

- The test ``model_prefetch_late_join``, which should play the protocol
  model's case of a store joining a hardware prefetch's MSHR one cycle
  ahead of its fill pass, is not written yet.
- The prefetcher tests were run in Verilator only, not in the team
  simulator.

- A load whose bytes all come from its own thread's store buffer still misses
  and parks when its line is absent, instead of completing at once. This
  costs time, never data.
- The routed netlist is proved equal to the RTL one kept module at a time
  (``make pnr-eqcheck``), never as a whole. Each proof takes the modules
  below as black boxes compared at their pins. The top is taken at the
  parameters of the full build, and the minimal build is not laid out or
  proved. Bits that the layout left undriven are tied to 0 in both designs
  of a proof, and only where no netlist is seen to read them: 5 input pins
  of kept modules in the top's proof, and output bit 58 of
  ``maint_result_o`` (the maintenance lookup's hit, which reconfiguration
  does not use) in the proofs of ``mkl1_pipe_s2`` and ``mkl1_pipe``. Those
  two modules were rejected for that bit in the one call of ``make pnr``,
  and the equivalence step was run again on its own on the same layout
  once the tie of undriven outputs was added.
- Kept modules are not optimized across their borders, and the logic behind
  module outputs that no parent reads stays in the layout. The block has
  274,108 cells after synthesis with the units kept and 315,480 placed. The
  stage modules of the pipeline are not kept, so they are proved inside
  ``mkl1_pipe`` and ``mkl1_pipe_s2``.
- A snoop data read or an eviction read that finds errors in more than one
  word of a line reports only the lowest of them, and after a SnpShared data
  read only that word is scrubbed (Marikina-L1D interface, Errors), because a pass has one report and takes
  one scrub. The other word keeps its error until a later read finds it.
  ``err_two_words`` checks this with two errors in one line, and the data on
  the link and the poison bits are right in every word.
- A tag parity error is acted on only by a core access and by a snoop
  lookup that misses. A snoop lookup that hits another way, an ownership
  lookup and a sweep or maintenance lookup by address leave the bad line to
  the next core access, because the state has one write port. A rewrite
  under SM_A waits for a cycle in which S0 leaves the tag port free.
  ``err_tag_busy`` held the port busy with hits so that the rewrite came 208
  cycles after the error was found, and the 36 loads of the line in between
  hit with the right data. Only one rewrite is pending at a time. A second
  bad tag under another SM_A MSHR is reported at once, and its entry is
  written only by the fill pass of its Comp. A new error in the same tag
  before that Comp is not reported, because the error is marked against the
  MSHR until it leaves SM_A.

Checks that leave gaps
----------------------

- No test of ``make coverage`` reaches the case in ``mkl1_pipe_s2_hazard``
  where a snoop in S2 takes the state that a fill of its line wrote one cycle
  ahead, so that file shows 3 of 4 lines covered. Coverage of the design
  before the split was not looked at line by line, so it is not known
  whether this case was reached then.
- Two of the 30 mutants are waived (rows 8 and 30, which change only the
  order of ready requests on the request link) and two are proved
  equivalent: row 9 with eqy (proved again in a CI run of the integrated
  design) and row 36 with a SymbiYosys property on the mutated thread
  control. The requirements name eqy or mcy for such proofs. Row 36 rests
  on a reachable-state invariant, which eqy's matching of registers cuts,
  and eqy gave no proof of it (Marikina-L1D verification, Mutants). After
  the split of the pipeline files and the move of the side unit's queues to
  the common FIFO, every row was set to the present line of its text, row
  24 left with its line and row 39 was drawn in its place. The rows of the
  checker's test bugs were moved the same way, but ``make checker-bugs`` has
  not been run on them since.
- A retirement refused because its way is already disabled can only happen
  while that way's own disable is still busy, since a way whose disable has
  finished holds no line in which an error could be found.
  ``err_retire_refused`` therefore covers the already-disabled and the busy
  reasons in one case.
- No top-level test cancels a drain while its write half waits in the side
  unit's write-half queue (its line leaving its way meanwhile). A count of
  the queue's in-place rewrites, run by hand over 62 top-level tests on a
  copy of the design and not kept, found none, and saw two pushes in one
  cycle in 10 of those tests.
- The formal proofs of the small build from reset are bounded at depths 15
  to 18, except the two outcome properties, which are proved unbounded.
  They reach one miss with its fill and the snoops around it, but no dirty
  eviction and no second fill into a set. The ``evict_*`` tasks prove the
  line, credit, single-writer and dirty-data properties for 14 cycles from
  one reachable state just before a dirty eviction in set 0, so an eviction
  after other traffic (a way sweep, a CBO, a clean victim) and anything
  later is not covered (see Marikina-L1D verification, Formal).
- ``make formal`` allows each task 900 s of wall-clock time. In the CI
  run of the released design, on a machine with little other load, all 22
  tasks passed in 461 s, the longest being ``reach_ack`` at 461 s (403 s of
  CPU time). In earlier runs under a load average of up to 80 on the eight
  cores, ``reach_fill``, ``reach_ack`` and ``evict_refill`` stopped at that
  limit, so a CI run on a busy machine can fail on time alone.
- The pipeline protocol model runs with at most four new events. It leaves
  out AMOs, partial drains, prefetch, FENCE, replacement, partition masks, way
  disable, the hold timers and more than one request per thread in flight.
  Link credits and activity are not modelled.
- The word lock ordering is checked by ``SideWriteOwnsLine`` and
  ``DataPassUnlocked``. The second takes the words read and not yet written
  back from the side unit's own list, so a word that the design fails to
  list is missed by both the arbiter and the check. Its formal task
  ``word_lock`` passes at depth 16 (and passed at 18 in an earlier run),
  but no cover shows an SC or AMO meeting an owed snoop data pass within
  that depth, so, like the task of the replaced rule before it, it may pass
  only because the case is not reached.
- A SnpShared lookup that found a line in E between the read and the write
  half of a partial store drain to that line answered without data, and the
  write half then landed on an S line, so the store was lost
  (``random_hot_peer``, seed 8, in the simulator). A snoop lookup that finds
  a line in E now waits while a side word lock is held in its set. The test
  passes in both simulators, but the testbench changes merged at the same
  time moved its timing, so no test is known to reach that window now.
- ``writeclean_twice`` cleans by address only, so two WriteCleans of one
  line from a set and way clean or the whole-cache clean are not tested,
  although they use the same write-back buffers. The formal build has one
  write-back buffer, so the proofs never see two WriteCleans of one line.
- The protocol model cases run as top-level tests (``model_*``), but the
  ports cannot put their events into one cycle. Each test sweeps the offset
  between them and counts the rounds in which the links show the collision.
  ``model_upgrade_loses_copy`` and ``model_snoop_from_array`` reached their
  cases in one round each (of 16 and 45), and ``model_capture_own_store`` and
  ``model_stale_writeclean`` in three.
- Where the colliding event is inside the block, its test infers it from
  the ports. ``model_sc_drain_window`` takes an SC that fails within 8 cycles
  of the other thread's store as the drain winning the race, and
  ``model_fill_bypass_data`` counts a load that hits within 4 cycles of the
  last fill beat. The drain slot and the fill's S0 slot are not seen.
- With four write-back buffers the eviction read of ``model_buffer_claim``
  never waits for the WriteClean's buffer, so the test checks that the two
  read-outs use two buffers. The home model takes no snoop for a line whose
  own WriteClean is open, so in ``model_evict_before_fill`` cleans of other
  lines hold every buffer, and ``model_snoop_from_array`` slows the request
  link to keep the WriteClean in this cache while the peer read goes first.
- ``model_lrsc_readunique_livelock`` checks the bound of three SC failures in
  a row against a peer that runs its loop as a read and a write, and takes
  the peer's SC as failed when this cache sent an upgrade after the peer's
  read. An LR that joins a miss already in flight, for example an SC's
  upgrade that lost its copy and went out as ReadUnique, is not held to the
  ReadShared rule.
- The bound of three SC failures in a row for LR/SC loops holds only when the
  core has the block take an SC woken by its upgrade within 12 cycles of the
  wake (Marikina-L1D interface, section Line holds). The block cannot enforce
  this. The testbench core presents such an SC ahead of its round robin, and
  its watch fails any run in which the block takes one later. Tests that
  throttle the core on purpose (``hold_table``, ``random_mix_2``,
  ``model_sc_reissue_hold``) give up the premise, and their late SCs are
  only counted. The watch tells an SC woken by its upgrade from one woken by
  its store buffer by a Comp or CompData for its line between park and wake,
  so an SC parked on its store buffer while an unrelated fill of its line
  arrives is held to the bound too.
  ``model_sc_reissue_hold`` checks the block's half: an SC that the core
  re-issues within 12 cycles of its wake succeeds, for re-issues from 0 to
  12 cycles after the wake.
- ``lrsc_peer_loops`` runs the LR/SC loops of eight threads on eight lines,
  one line each, against the peer's loop over the same lines. The bound of
  the interface is stated for one thread of this cache on a line, so eight
  threads on one line, whose SCs also fail on each other's writes, are not
  held to it. The bound counts failures across both caches, so a thread may
  lose every SC to the peer while the peer's SCs go through. In this test
  one thread lost 130 SCs in a row that way and finished 62 of its 64
  increments, and the test passes.
- A byte that the reference checker leaves with several candidate writes
  places only the writes before all or after all of them. A write that was
  visible before the read started and is unordered with some candidate
  stays unordered, and an AMO or SC whose read of a byte was ambiguous gets
  no atomicity pair for that byte. A byte that a retired write or a reset
  base may have given places nothing.
- The checker does not see which bytes a load took from its store buffer.
  While its thread's youngest store to a byte may still be buffered, that
  byte is exempt from the one point rule, also when the load in fact read
  it from the array after the store drained.
- The checker follows poison in this cache's copy as "may be present". A
  double-bit error planted in a way that no longer holds its line, or
  coalesced partial stores that replace a poisoned word together, leave the
  error flag allowed until the next clean fill. Only a fill's poison is held
  as certain, so a load without the error flag is refused only after a
  poisoned fill, and the error tests check planted errors themselves. A peer
  read of a word whose home copy may hold poison is counted and not checked.
- Of the faults planted in copies of the design for ``make checker-bugs``,
  with the design's assertions left out, two separate the checkers. A load
  served from the fill capture that takes half its bytes from the array
  (row 14, and row 15 before the testbench change that made it stop
  acting) is refused by the checker with the order rules and not by the one
  before them. A woken load that misses an older store of its
  own thread (row 20) is caught by the present checker and missed by the
  one before the program order rule, but every checker reports it only
  through later reads of the word, never at the load itself. The torn
  fault gave three mixed responses in ``order_narrow`` with seed 5 that no
  checker refused. Such a word can be legal, and we have not checked
  whether these were. A snoop data pass that ignores the word locks (row
  17) was granted 21 times on a locked set in ``order_narrow`` with seed 3
  without a checker error. The lock may have been on another line of the
  set, and we have not analysed whether the peer read a value it may not
  see. With the fill capture left valid after its load completes (row 13),
  every checker fails the seeds tried, but the later ones report fewer
  errors, and the refused reads have not been compared one by one
  (Marikina-L1D verification, Deliberate test bugs).
- The hold cover points of thread control (``FillHoldsAtLimit``,
  ``FillHoldTableFull``, ``LrHoldEveryThread``, ``OwnershipFillHold``) are
  reached by its unit test. ``FillHoldTableFull`` is not reached from the
  ports, and ``hold_table_full``, which tries, fails and is listed as a known
  issue. It parks four loads whose threads wait 20 cycles after their wake,
  and then has the home send four Comps in consecutive cycles, but the wakes
  of two fills still come at least three cycles apart, so their passes do
  too. A hold lasts at most 16 cycles, so with that spacing no more than six
  holds can start within one hold's life, and the room register holds new
  passes back at about five. Neither Marikina-L1D interface nor
  Marikina-L1D architecture states this spacing. The architecture's room
  rule allows up to three passes in flight, so a full table is reachable by
  the plan but not by this design. Fills that wake no thread (a store's
  ownership) were not measured. A failing run writes no coverage data, so
  the cover point was not read for this test. A Verilator coverage run of
  ``hold_table`` read ``FillHoldsAtLimit`` 16 times and ``FillHoldTableFull``
  never.
- Neither case of the third review showed its fault at the ports, on the
  pipeline before or after its restructure for the clock, because the design
  already joined a miss one cycle behind in its S2 and never replayed a hit
  on a side write. ``r3_02_masks_one_line_two_ways`` and
  ``dr06_one_line_two_ways`` were seen to fail on a copy of the design
  without that join. ``r3_01_woken_load_amo_stream`` now times its AMOs from
  the fill-to-re-issue delay of the round before, so most re-issues meet an
  AMO two cycles ahead, but it has still not been run on a faulty copy.
  ``miss_side_write_stream`` covers the related case that was fixed, a miss
  held off by a stream of side writes to the way it would evict. The
  interface gives no figure for the time a miss may take to be sent, so the
  test applies the 64-cycle progress bound from the load's first
  presentation to its read request.
