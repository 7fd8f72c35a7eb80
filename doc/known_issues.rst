Marikina-L1D known issues
=========================

This is the one list of what fails, what misses its target, what is not yet
built, and what our checks leave open. Each line gives its reason. The two
failing tests below lose a store, and nothing else here is known to corrupt
data or hang the block in the tests we run.

Tests that fail
---------------

- ``random_hot_peer`` and ``random_hot_peer_poison`` (``random_hot`` with the
  random peer, the second also with poisoned fills, seed 8) fail in the
  simulator and pass in Verilator, and are listed as known issues. In both, a
  line has two WriteCleans in flight, a store drains into it between them,
  and the snoop that follows is answered without data as if the line were
  clean. In ``random_hot_peer_poison`` the home then drops the second
  WriteClean as coming from a non-owner, and the next fill lacks the store.
  In ``random_hot_peer`` the design's ``SideWriteOwnsLine`` property fires
  and a peer read misses the store. ``random_hot_peer`` fails in the same
  way with the reference checker before its program order, placement and
  poison rules. With that checker ``random_hot_peer_poison`` failed earlier,
  on peer writes to poisoned words that it did not keep.

Targets missed
--------------

- ``make synth`` still reports negative setup slack at the ASAP7 slow
  corner: -314.1 ps on the full build and -211.0 ps on the minimal build
  (``SYN_BUILD=minimal``), against -1,385 ps before four rounds of
  restructuring. That figure is taken with ideal clocks and wires estimated
  by fan-out alone, before any repair. The tool's own estimate with a layout
  model meets the clock with 64 ps to spare, and the layout, which repairs
  and routes, meets it (``make pnr``, +106.2 ps at WC). The worst families
  left run from the store buffer's valid bits through the arbiter into the
  tag RAM's read register and into the fill capture's merge of the thread's
  own store bytes, and from the S1 pass record into the tag RAM's read
  register.
- An all-hit stream confined to one word group, with sub-word stores, reaches
  0.75 accesses per cycle (800 accesses in 1,064 cycles, test
  ``dr13_word_group_stores``). Every access and every read-modify-write then
  needs the same group's banks. The 0.95 target is defined on a stream spread
  over both word groups, which ``make perf-hit`` measures, so this is a known
  limit of the bank layout rather than a missed target.

Not built or not run
--------------------

- ``mkl1_pipe.sv`` and ``mkl1_pipe_s2.sv`` are still longer than about 600
  lines of logic, and the set index is taken in two forms (a bit slice and a
  mask) that agree only for a power-of-two set count.
- A load whose bytes all come from its own thread's store buffer still misses
  and parks when its line is absent, instead of completing at once. This
  costs time, never data.
- The routed netlist is not proved equal to the RTL. On the layout before
  the pipeline restructure the check of ``make pnr`` ran for 41 minutes of
  its one-hour budget without an answer and was stopped, and a trial on the
  synthesized netlist was stopped after 38 minutes, also without an answer.
  On the layout that meets the clock it had not finished when these figures
  were taken.
- The layout figures come from the steps of ``make pnr`` run one at a time.
  ``make pnr`` as one call stops at the equivalence step above.
- A snoop data read or an eviction read that finds errors in more than one
  word of a line reports only the first of them, and after a SnpShared data
  read only that word is scrubbed, because a pass has one report and takes
  one scrub. No test plants two errors in one line.
- A tag parity error is acted on only by a core access and by a snoop
  lookup that misses. A snoop lookup that hits another way, an ownership
  lookup and a sweep or maintenance lookup by address leave the bad line to
  the next core access, because the state has one write port. A rewrite
  under SM_A waits for a cycle in which S0 leaves the tag port free, and only
  one rewrite is pending at a time. Lookups in between compare the way
  against the MSHR's tag, so nothing is lost meanwhile, but no test holds the
  tag port busy for long or plants two such errors at once.

Checks that leave gaps
----------------------

- Two of the 30 mutants are waived (rows 8 and 30, which change only the
  order of ready requests on the request link) and one is proved equivalent
  with eqy (row 9, proved again in a CI run of the integrated design). Of
  rows 35 and 36, drawn after the restructure removed the lines of rows 6
  and 18, row 36 survives its test, has no killing test yet and is left out
  of CI.
- A retirement that meets a busy way change or the last enabled way, and a
  word that the scrub finds with no room in its queue, are specified but not
  tested.
- No top-level test cancels a drain while its write half waits in the side
  unit's write-half queue (its line leaving its way meanwhile). A count of
  the queue's in-place rewrites, run by hand over 62 top-level tests on a
  copy of the design and not kept, found none, and saw two pushes in one
  cycle in 10 of those tests.
- The formal proofs of the small build are bounded at depths 17 to 30, except
  the two outcome properties, which are proved unbounded. From reset no dirty
  eviction or second fill into a set is reached. The ``evict_*`` tasks reach
  them through a narrowed start, but none of the three finished in the runs
  made when they were added, on a machine loaded by other jobs, so their
  results and times are open and they are not in CI (``formal/evict.list``,
  see Marikina-L1D verification, Formal, Results).
- The ``reach`` cover task left CI (``formal/long.list``). On the design
  with the new hold tables and the restructured pipeline, a CI run under a
  load average of about 12 had reached six of its covers by step 11 after
  seven minutes, and each further step took over a minute, so it could not
  end within the 900 s limit of a proof. It took 197 s on the design before.
  Its covers show the traffic the bounded proofs reach, so until it runs
  again their reach at depth 17 and 18 rests on that earlier run.
- The pipeline protocol model runs with at most four new events. It leaves
  out AMOs, partial drains, prefetch, FENCE, replacement, partition masks, way
  disable, the hold timers and more than one request per thread in flight.
  Link credits and activity are not modelled.
- The word lock ordering is checked by ``SideWriteOwnsLine`` and
  ``DataPassUnlocked``. The second takes the words read and not yet written
  back from the side unit's own list, so a word that the design fails to
  list is missed by both the arbiter and the check. Its formal task
  ``word_lock`` has not been run as a proof, and the earlier task of the
  replaced rule passed only because no SC or AMO meets an owed data pass
  within its depth.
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
- No fault planted in a copy of the design for ``make checker-bugs`` has
  separated a checker from its earlier form, so only the hand-made traces
  show the order rules and the program order, placement and poison rules
  refusing reads. Run with ``CHECKER_BASE=cd04ae4`` on the present design,
  rows 1 to 5 did not run because their store buffer lines are gone. Rows 6
  to 10 and 12 survived with both checkers and no checker error, rows 6, 7,
  8 and 12 with exactly the run of the unchanged design, and row 11 was
  killed by both (33,166 checker errors before, 33,022 now).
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
