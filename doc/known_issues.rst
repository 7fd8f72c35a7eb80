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
- Synthesis at the ASAP7 slow corner misses the 425 MHz clock. The estimate
  before layout gives a worst setup slack of -1,263 ps (``make synth``). The
  worst path runs from the store buffer's entry order through the same-thread
  forwarding lookup into the pipeline's S1 result register. No timing fix has
  been tried yet.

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
- A load whose bytes all come from its own thread's store buffer still misses
  and parks when its line is absent, instead of completing at once. This
  costs time, never data.
- ``make pnr`` (layout, equivalence of the routed netlist, gate-level
  simulation from X) has not been run.
- ``make coverage`` is not in CI yet. It measures 96.1% of lines and 96.2%
  of branches of the RTL over the top-level and unit tests, and misses the
  one cover point it has (every hold entry in use).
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
- The counterexample cases of the protocol models (``dv/tests/cases/``) are
  not yet read by the top-level testbench, so none of them runs as a
  directed test.

Checks that leave gaps
----------------------

- Two of the 30 mutants are waived (rows 8 and 30, which change only the
  order of ready requests on the request link) and one is proved equivalent
  with eqy (row 9). Every other row is killed by its test.
- A retirement that meets a busy way change or the last enabled way, and a
  word that the scrub finds with no room in its queue, are specified but not
  tested.
- The reference checker stops recording peer writes to a word once poison
  has reached it, but keeps checking core reads of that word, so a run that
  mixes poison and peer writes on one word fails falsely. The random
  double-bit error test lets the peer read only for this reason.
- The formal proofs of the small build are bounded at depths 17 to 30, except
  the two outcome properties, which are proved unbounded. From reset no dirty
  eviction or second fill into a set is reached. The ``evict_*`` tasks reach
  them through a narrowed start, but none of the three finished in the runs
  made when they were added, on a machine loaded by other jobs, so their
  results and times are open and they are not in CI (``formal/evict.list``,
  see Marikina-L1D verification, Formal, Results).
- The pipeline protocol model runs with at most four new events. It leaves
  out AMOs, partial drains, prefetch, FENCE, replacement, partition masks, way
  disable, the hold timers and more than one request per thread in flight.
  Link credits and activity are not modelled.
- The design ends every hold after 16 cycles, also a fill hold whose woken
  access is an SC, against the rule that such a hold lasts until the SC is
  back. The checker ``ScHoldKept`` fails in ``sc_reissue_hold``, where the core
  re-issues slowly, and in ``hold_table``. It is checked only in runs with
  ``+pipe_rules``, of which ``sc_reissue_hold`` is listed as a known issue,
  so ``hold_table`` keeps passing.
- An SC or AMO can complete while a snoop data pass is owed on its line,
  against the rule that it replays. ``RmwReplaysBehindDataPass`` fails in
  ``amo``, ``lrsc_loop``, ``dr03_chained_holds`` and ``random_peer_1``. It is
  checked only in runs with ``+pipe_rules``, of which ``rule_rmw_data_pass``
  (``amo``) is listed as a known issue, so the other tests keep passing.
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
- When all eight hold entries are in use, a new fill or LR hold is dropped.
  ``hold_table`` now brings eight LR holds on eight lines at once, as the
  ports show them, and checks the snoop bound and progress meanwhile, but
  the cover point of a full hold table is still not hit. Fill and upgrade
  passes come about three cycles apart, so at most six 16-cycle fill holds
  are live at once.
