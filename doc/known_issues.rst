Marikina-L1D known issues
=========================

This is the one list of what fails, what misses its target, what is not yet
built, and what our checks leave open. Each line gives its reason. The tag
parity error under an upgrade, listed below, loses a store. Nothing else
here is known to corrupt data or hang the block in the tests we run.

Targets missed
--------------

- The way disable of a fully dirty way takes 636 cycles against
  the specification's limit of 600 (``make way-disable``, seed 1). Each dirty
  line holds one of the four write-back buffers for a round trip of about
  40 cycles to a 30-cycle L2, and 16 rounds do not fit. The access
  rate during the disable is met (79.9% against at least 70%).
- Synthesis at the ASAP7 slow corner still reports negative setup slack
  (``make synth``, full build -286.9 ps, minimal build -147.3 ps).
  Four rounds of restructuring took it from -1,385 ps. The figure is taken
  with ideal clocks and wires estimated by fan-out alone, before any repair.
  The worst family left runs from the store buffer's draining marks through
  the drain offer check and the arbiter's grant into the side write's update
  of the line-state flops. Next are the snoop table's data pass entry
  through the arbiter into the data banks' write enables. On the minimal
  build the worst path runs from the thread of the pass in S2 into the word
  of the S1 result register, through cells that the netlist does not name,
  and we have not found it in the RTL yet. The synthesis
  tool's own estimate with a layout model meets the clock with 51 ps to
  spare on the full build.

- An all-hit stream confined to one word group, with sub-word stores, reaches
  0.75 accesses per cycle (800 accesses in 1,064 cycles, test
  ``dr13_word_group_stores``). Every access and every read-modify-write then
  needs the same group's banks. The 0.95 target is defined on a stream spread
  over both word groups, which ``make perf-hit`` measures, so this is a known
  limit of the bank layout rather than a missed target.

Not built or not run
--------------------

- A tag parity error on a line under an MSHR in SM_A drops the line instead
  of rewriting its tag from the MSHR's address, and the store that asked for
  the upgrade is lost (``err_tag_upgrade`` and ``err_tag_upgrade_minimal``,
  known issues). This is data corruption after a tag error. The sweep and
  maintenance half of that rule is built.
- ``mkl1_pipe.sv`` and ``mkl1_pipe_s2.sv`` are still longer than about 600
  lines of logic, the store buffer and the side pipeline keep queues of their
  own instead of ``mkl1_fifo``, and the set index is taken in two forms (a
  bit slice and a mask) that agree only for a power-of-two set count.
- A load whose bytes all come from its own thread's store buffer still misses
  and parks when its line is absent, instead of completing at once. This
  costs time, never data.
- ``make pnr`` (layout, equivalence of the routed netlist, gate-level
  simulation from X) has not been run.
- ``make coverage`` is not in CI yet. It measures 96.1% of lines and 96.2%
  of branches of the RTL over the top-level and unit tests. That figure was
  taken before the hold tables changed, when the one cover point then in
  place (every hold entry in use) was missed.
- Data errors found by a snoop data read or an eviction read are corrected
  or poisoned on the link as specified but not reported: no count, status
  bit, log entry or interrupt (``err_correct_link`` and
  ``err_uncorrectable_link``, known issues). A corrected word of a line
  that SnpShared leaves in the array is not scrubbed.
- Tag parity errors are reported with the word and address of the lookup
  that found them instead of zero and the stored tag, a dirty line's error
  is reported as kind 3 instead of 4, and an error found by a snoop lookup
  is not reported (``err_tag_parity``, known issue). The line itself is
  handled as specified.

Checks that leave gaps
----------------------

- Seven of the 30 mutants survive every test tried (rows 8, 9, 12, 15, 30,
  31 and 34 of the mutant table). None is waived or proved equivalent.
- A retirement that meets a busy way change or the last enabled way, and a
  word that the scrub finds with no room in its queue, are specified but not
  tested.
- The reference checker stops recording peer writes to a word once poison
  has reached it, but keeps checking core reads of that word, so a run that
  mixes poison and peer writes on one word fails falsely. The random
  double-bit error test lets the peer read only for this reason.
- The formal proofs of the small build are bounded at depths 17 to 28, except
  the two outcome properties, which are proved unbounded. At those depths no
  dirty eviction or second fill into a set is reached.
- The pipeline protocol model runs with at most four new events. It leaves
  out AMOs, partial drains, prefetch, FENCE, replacement, partition masks, way
  disable, the hold timers and more than one request per thread in flight.
  Link credits and activity are not modelled.
- The protocol model cases run as top-level tests (``model_*``), but the
  ports cannot put their events into one cycle. Each test sweeps the offset
  between them and counts the rounds in which the links show the collision.
  ``model_upgrade_loses_copy`` reached its case in one round of 16, and
  ``model_owned_entry_after_wback`` and ``model_snoop_from_array`` in three
  rounds each.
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
  core re-issues an SC woken by its upgrade within 12 cycles of the wake
  (Marikina-L1D interface, section Line holds). The block cannot enforce
  this, and no test checks it. A simulation probe, run by hand on
  ``lrsc_loop`` and ``dr03_chained_holds`` and not kept in the repository,
  saw the testbench's core re-issue every such SC within 9 cycles. Many of
  those SCs then replayed on a word locked by another thread's SC, and in
  ``lrsc_loop`` five fill holds reached their limit with a woken thread
  still pending.
  ``model_sc_reissue_hold`` checks the block's half: an SC that the core
  re-issues within 12 cycles of its wake succeeds, for re-issues from 0 to
  12 cycles after the wake.
- The clean-or-absent snoop figure of ``make snoop-latency`` rests on only
  four snoops.
- The reference checker keeps every candidate write of a byte and ties the
  bytes of one read to one point of the coherence order, but a byte left
  with several candidates still orders no writes, and bytes that the
  reader's own store buffer may have given are exempt from the one point
  rule. None of the twelve faults planted in copies of the design for
  ``make checker-bugs`` separates the checker from its earlier form: each
  either never acts in its test or is stopped by a design assertion or the
  watchdog. Only the hand-made traces show the new rules refusing reads.
- The hold cover points of thread control (``FillHoldsAtLimit``,
  ``FillHoldTableFull``, ``LrHoldEveryThread``, ``OwnershipFillHold``) are
  reached by its unit test. ``hold_table`` has not reached
  ``FillHoldTableFull`` from the ports. A fill pass is issued only while four
  entries are free besides one for a fill starting that cycle, and the fill
  passes seen in that test come at most one in three cycles, which keeps no
  more than one in flight and six fill holds live.
