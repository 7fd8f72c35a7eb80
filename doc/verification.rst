Marikina-L1D verification
=========================

We verify the cache at its ports against one transaction-level reference
model, the coherence-order memory checker, which takes its rules from
Marikina-L1D interface. Directed and random top-level tests drive the block
through behavioural models of the core's thread pipeline, the L2 home agent
and a peer L1, and the hardest units have testbenches of their own. SymbiYosys
proves block properties on a small build, the Murphi models of Marikina-L1D
protocol check the protocol, and one-line faults planted in copies of the
design show that the tests can fail. Marikina-L1D known issues lists, each
with its reason, the failing test, the missed targets, the unreached cover
points, what is not built or run, and the gaps we know in these checks
(testbench bounds where the interface gives none, narrow sweeps, shallow or
reduced proofs, the checker's ambiguous bytes, and mutant rows waived or not
run in Verilator).

Environment
-----------

The top-level testbench (``dv/tb/mkl1_tb.sv``) instantiates ``mkl1_top`` with
the parameters of the full or the minimal build and steps its models once a
cycle. Inputs change after the rising edge and outputs are sampled before it.
A test, chosen with ``+test``, is a program of requests per thread, peer
operations and APB transfers.

Models
~~~~~~

- The thread pipeline model keeps each thread's requests in program order and
  offers at most one a cycle, in round robin over the threads that may issue
  (``+issue_pct`` throttles it). After a park or replay it rewinds the thread
  to the stopped request and expects every younger request already taken to
  replay. A parked thread offers nothing until its wake. By default a thread
  re-issues only once the outcomes of all its taken requests are in. With
  ``+reissue_earliest`` it presents each replayed request again in the cycle
  after its own outcome, ahead of new requests, while the doomed requests
  behind it are still in the pipeline, and it counts a request whose outcome
  is presented in the driven cycle as no longer in flight. A woken request other
  than an SC may be held back by ``+wake_delay``, and a woken SC goes ahead of
  the round robin, unless the core is throttled, so that the block takes it
  within 12 cycles of its wake. With ``+present_woken`` every woken request
  goes ahead of the round robin, and is re-issued at the earliest cycle after
  each replay, until it completes.
- The L2 home model keeps memory, a directory of this cache and the peer, and
  one transaction per line. It answers after ``+l2_latency`` cycles (30 by
  default), snoops the other cache as the directory requires, drops the data
  of a WriteBack or WriteClean from a cache that no longer owns the line, and
  follows Marikina-L1D interface, L2 links. Knobs set its credits
  (``+req_credits``, ``+l1_rsp_credits``, ``+l1_dat_credits``), hold back
  credit returns (``+stall_pct``), skip send slots (``+link_gap_pct``) and
  poison CompData words (``+poison_pct``).
- The peer L1 reads, writes whole or partial words, and evicts, through the
  home. Tests schedule peer operations, and ``+peer_pct`` adds random ones on
  lines this cache has used. A test may have the home order a peer request
  just ahead of one of this cache's reads or upgrades of the same line and
  snoop this cache for it even without a directory copy here, unless
  ``+home_exact`` is set, and it can hold back the home's grants and the WbAck
  of a chosen line. A test may also have the home snoop a line on its own
  account at a chosen cycle, as a home may do in any cycle in which it holds
  a snoop credit, or snoop several lines of this cache at once, so that the
  snoops go out back to back as the snoop credits allow.
- An APB driver runs each test's register program beside the traffic.

At the end of a run every thread issues a FENCE, the links settle for 64 quiet
cycles, and the home pulls every line back with ReadUnique, so that the final
value of every word is at the home or in the peer.

Checks
~~~~~~

Every top-level run carries these checks:

- the reference checker on every load, LR, SC and AMO result, every peer read,
  every CompData beat, every word of WriteBack, WriteClean and snoop data, and
  the final value of every word
- the thread pipeline model: an outcome exactly three cycles after each taken
  request and for its thread, completion in program order, a replay of every
  request that follows a stopping park or replay (Marikina-L1D interface,
  Outcomes), and wakes only for parked threads. A following replay stops
  nothing, so a request taken in its outcome cycle is held to no replay.
- the port assertions of ``dv/tb/mkl1_port_sva.sv``: known control outputs,
  quiet links and credits while either side is inactive, every send on a held
  credit, credit counts within their limits, the outcome timing, and single
  writer in the home's directory
- the block properties of ``formal/mkl1_props.sv`` as concurrent assertions
  (Formal), the design's own assertions and the prefetch monitor (Prefetch
  monitor at the ports)
- the SC re-issue watch, which fails a run where the block takes an SC woken
  by its own upgrade more than 12 cycles after the wake, unless the test
  throttles the core
- the counts that a directed test requires of its case

Reference checker
~~~~~~~~~~~~~~~~~

The checker (``dv/ref/mkl1_ref_pkg.sv``) keeps, for every word that a test
touches, the writes that may still be read, a partial coherence order between
them and the window of cycles in which each became visible. Every read must be
explained by these writes under the rules below.

=============  ===============================================================================================
rule           what it refuses
=============  ===============================================================================================
candidates     a byte whose value no write that the reader may still see produced
visibility     a write older than one visible before the read started, or one visible only after it ended (a
               load's own buffered store excepted)
program order  a read by a thread or the peer of a write older than its own last write to the byte
one point      an aligned read whose bytes cannot all come from one point of the coherence order (bytes the
               load may have taken from its store buffer are exempt)
lower bound    a read of a write older than all that the reader's last read of the byte may have returned
atomicity      a write of another source between an AMO's or SC's read and its write
poison         the error flag while no poison may stand in this cache's copy of the word, a poison bit on link
               data for a word no poison reached, and data without the flag from a word whose fill carried
               poison and that no later full-word write can have replaced
given up       a WriteBack or WriteClean of a line after this cache's WriteBack of it and before a CompData or
               Comp of the line, because the line has nothing left here to write back
=============  ===============================================================================================

A byte matched by several writes keeps them all as candidates until the one
point rule leaves one. The last line of a run prints the reads checked and the
bytes left ambiguous, and a run that accesses memory and checks no read fails.
Poison is followed per copy of the word. This cache's copy may hold poison
from a fill or a planted error until a clean fill or a full-word write
replaces it, and the home's copy follows the last poison bit on either data
link. The peer has no error flag, so a peer read of a word whose home copy may
be poisoned is counted and not checked.

An SC must succeed when nothing the ports show could have cleared its
reservation, except in tests that run sweeps or maintenance through APB. An LR
that completes with the error flag sets no reservation and leaves the thread's
reservation as it was. At a reset, a request without a complete outcome is
issued again, and the checker restarts the history of every line with traffic
in the 256 cycles before it, because the block may lose writes that the links
already showed. A byte of such a line that no open write explains holds the
value the reset left, which becomes its oldest write.

Backdoors, builds and seeds
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error tests plant bit errors through ``dv/tb/mkl1_tb_backdoor.sv``, which
reads and writes the RAM wrapper's behavioural array of every data bank and
tag RAM after the falling edge and changes no port or behaviour. A test finds
a stored word by its value, which must occur once in its word group's banks,
and takes its way from the bank (word i of a group for way v lives in bank (i
+ v) mod ways), which that way's tag must confirm. A single-bit error changes
nothing the checker expects, a double-bit error is told to it as poison, and a
tag error on a dirty line as the loss of the line.
``dv/tests/mkl1_tag_flip.sv`` flips tag parity bits. The points of
``dv/cover/mkl1_cover_reach.sv`` also record the set or line where each was
reached, and the ``reach_*`` tests read only these records. A test runs on the
full build unless its entry carries ``+build=minimal``. The testbench starts
every flop from a random value in both simulators, so each run checks that
nothing relies on an initial value. Every seed is fixed in
``dv/tests/top.list``, and ``+trace`` prints every port event.

How a test fails
~~~~~~~~~~~~~~~~

A model or checker that finds a fault logs an error and the run ends with
``FAIL`` and a non-zero exit, and the runner also fails a run whose log holds
an assertion error. The cycle watchdog stops a run that passes ``+max_cycles``
(200,000 by default), completes no request for 20,000 cycles or does not
finish its drain, and the runner fails a test after ``TEST_TIMEOUT`` seconds
(600 by default). A test marked ``known-issue`` that fails is named and
counted without failing the run, and one that passes is reported so that its
entry is updated. The mark ``known-issue:verilator`` does so in Verilator
only, and the test must pass in the team simulator. The runner takes the
simulator's name from ``TEST_SIM``, and refuses such a mark without it.

Tests
-----

``make test`` runs the unit lists ``dv/unit/*/tests.list`` and the top-level
list ``dv/tests/top.list`` in the team simulator, or in Verilator with
``SIM=verilator``, and ``make test-top`` runs the top-level list in both. The
top-level list has 350 entries and the unit lists 59 tests. An entry that
names another ``+test`` runs that program with other plusargs, and
``_minimal`` names a run on the minimal build. A required count is the least
number of times a test's case must occur. Cover points in parentheses are
those a test is written to reach.

Accesses and ordering
~~~~~~~~~~~~~~~~~~~~~

=================================  ===========================================================================
test                                   what it checks
=================================  ===========================================================================
``hit_miss``                       loads and stores of every thread that miss and then hit, also on the
                                   minimal build (``hit_miss_minimal``)
``forward``                        sub-word stores followed at once by overlapping loads of the same thread on
                                   missing lines, served from the store buffer
``fence``                          message passing: data, FENCE and flag by one thread, the others polling the
                                   flag and then reading the data
``misaligned``                     misaligned loads, LR, SC and AMOs end with the error flag and no effect
``prefetch``                       core prefetches for reading and writing, then accesses to the same lines,
                                   some held by the peer (``PrefetchFewMshrs``)
``prefetch_queue_full``            a core prefetch of each thread completing at once while its three ownership
                                   requests are open, 16 of 16 rounds (``MqPrefetchFullThread<t>``)
``cbo``                            CBO clean and invalidate on dirty, clean and absent lines, with other
                                   threads' stores right behind
``order_narrow``                   every thread and the peer on a few hot words whose bytes are all 5A or A5,
                                   so only the order rules tie a read to its write, and
                                   ``order_narrow_conflict`` on 20 lines of one set
``order_same_word``                bursts of stores to one word with changing masks, so drains start while
                                   younger stores arrive, with other threads and the peer on it
``dr06_one_line_two_ways``         DR-6: two threads miss on one line in consecutive cycles, and the line is
                                   read once and held in one way
``r3_02_masks_one_line_two_ways``  R3-2: two threads with disjoint masks miss on one line 0 to 4 cycles apart,
                                   the line is read once and a store of one is seen by the other (20 misses of
                                   both, 4 one and 4 two cycles behind)
``replay_fence``                   thread 0 alone takes store X, store Y of X's set, an access to Z and FENCE
                                   in a row and re-issues each replay at once; nothing completes or parks
                                   behind a replay, also minimal (``replay_fence_minimal``)
``replay_progress``                the same core behind stores that replay one another, every request done
                                   within 512 cycles of its first acceptance, also minimal
                                   (``replay_progress_minimal``)
=================================  ===========================================================================

Misses, coherence and snoops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================  ============================================================================
test                                   what it checks
================================  ============================================================================
``dirty_evict``                   more dirty lines than ways in one set, written back and read again, also
                                  minimal (``dirty_evict_minimal``)
``snoop_states``                  peer reads and writes against lines in I, S, E and M, also minimal
                                  (``snoop_states_minimal``)
``dr01_drain_readout``            DR-1: full-word drains of owned entries while an eviction or snoop reads
                                  their line out
``dr08_upgrade_loses_copy``       DR-8: an upgrade from S loses its copy to a peer write before its Comp
``dr09_store_after_writeclean``   DR-9: a store behind a WriteClean with a peer read between and the request
                                  link slowed, and R2-2 with one request credit and 40% of returns held
                                  (``rv2_case2_writeclean_snoop``)
``writeclean_twice``              two WriteCleans of a line in flight with a store between and a peer read
                                  swept across both WbAcks, the first WbAck leaving the line dirty
``dr12_snoop_burst``              DR-12: four snoops queued at once, the first three to dirty lines
``rv2_case1_evicting_store``      R2-1: stores to a line marked evicting while every write-back buffer is busy
``rv2_case3_upgrade_invalidate``  R2-3: a store upgrades an S line while a CBO invalidates it
``rv2_case5_merged_park``         R2-5: eight threads park on one line, and the peer asks for it right after
                                  the fill while other snoops load the pipeline
``credit_starve``                 random traffic with one credit on each link toward the L2, half the credit
                                  returns held back and 30% of the home's send slots skipped (the
                                  ``CreditsOut`` points)
``snoop_open_miss``               a snoop of a line dropped silently here, after this cache's ReadShared or
                                  ReadUnique and before its grant, answered I without data, each of four kinds
                                  (the ``IsD`` and ``ImD`` points)
``snoop_clean_pending``           a snoop between a WriteClean and its WbAck answered with dirty data, each
                                  kind (the ``CleanPending`` points)
``snoop_shared_upgrade``          a SnpShared of an S line after its CleanUnique left, for a peer read the
                                  home put first, answered without data, then the grant and the store seen, 8
                                  of 8 rounds (``SnpSharedSmA``)
``snoop_lock_clean``              a snoop to an E or S line swept over bursts of byte stores of threads 1 to 6
                                  into four M lines of its set, answered within 8 cycles (24 held), at least
                                  one snoop meeting the stores, also minimal (``snoop_lock_clean_minimal``)
``snoop_lock_dirty``              a snoop to a dirty line swept from 20 cycles before to 13 after AMOs of
                                  threads 2, 4 and 6 to other lines of its set, first data within 12 cycles,
                                  also minimal (``snoop_lock_dirty_minimal``)
``misaligned_lr_snoop_own``       a misaligned LR.D (offset 0x21) or LR.W (0x1f) of a clean E line, swept from
                                  14 cycles before to 1 after a peer write or read of it, answered within 8
                                  cycles as a line with no hold, at least 4 of 64 snoops transferred 0 to 12
                                  cycles after the LR's outcome, also minimal
``misaligned_lr_snoop_other``     the same with the LR to a line absent here and the snoop to the only line of
                                  the LR's set, also minimal
``misaligned_lr_clean_own``       the two shapes with the line dirty and a CBO.CLEAN or CBO.INVAL of thread 7
                                  in place of the snoop, the write-back within 21 cycles of the CBO
                                  (``misaligned_lr_clean_other``, and minimal). ``misaligned_load_clean_own``
                                  runs a misaligned load in place of the LR and shows that the bound holds
                                  where no hold can start
``snoop_dirty_sc``                the home snoops dirty X while an SC of another thread to another line of
                                  X's set and a write-back (a CBO.CLEAN, or a store miss with a dirty
                                  victim) are swept around the transfer, first data within 12 cycles, also
                                  minimal
``snoop_dirty_amo``               a snoop of dirty X with an AMO of another thread to X itself swept over the
                                  7 cycles after the transfer and a snoop of another line behind X's, also
                                  minimal
``snoop_dirty_writeback``         a SnpShared of dirty X with CBO.CLEANs of two other lines, or a store
                                  miss with a dirty victim, swept so that the write-backs are announced up
                                  to X's SnpResp, also minimal
``snoop_held_sc``                 a snoop of dirty X as an LR of X completes, with the LR's SC swept over
                                  the hold and AMOs of two other threads in half the rounds, first data
                                  within 24 cycles, also minimal
``snoop_held_set``                snoops of three dirty lines of one set as LRs of them complete, and a
                                  snoop of a clean line near the end of the holds, with the same AMO
                                  traffic, each within its own bound, also minimal
``snoop_held_amo``                as ``snoop_held_set`` without the clean line and with an AMO of another
                                  thread to X swept over the end of the holds, also minimal
``snoop_burst``                   four snoops queued at once and sent as fast as the snoop credits allow,
                                  the last a SnpShared of clean X, while two threads keep the core
                                  offering hits, each within 8 cycles, also minimal
``snoop_queue``                   four snoops queued 0 to 2 cycles apart, X's sent while as many others
                                  as the credits allow are open, two of them dirty in half the rounds,
                                  also minimal
``snoop_dirty_burst``             lines recalled in one cycle, so the home snoops them one a cycle while
                                  it holds snoop credits and the rest as credits come back: four dirty
                                  lines (SnpShared, SnpShared, SnpUnique, SnpShared in half the rounds)
                                  with a peer write of another dirty line and busy loads, stores, AMOs and
                                  an LR/SC pair of other threads, six dirty lines, and clean or absent
                                  lines among the dirty ones, every snoop within its own bound, also
                                  minimal
``snoop_dirty_burst_writeback``   the four dirty lines with a CBO.CLEAN or a store miss with a dirty
                                  victim whose write-back data starts around the first transfer, or two
                                  write-backs announced around the burst, also minimal
``snoop_dirty_burst_rmw``         the four dirty lines with SCs of threads that hold reservations on a
                                  snooped set and on a snooped line, AMOs of other threads on a snooped
                                  set and line, and a thread woken by a fill of a snooped set whose AMO
                                  follows, also minimal
``snoop_dirty_burst_merge``       byte or half-word stores of threads 4 to 7 into the four dirty lines,
                                  swept around the transfers, also minimal
``snoop_dirty_burst_amo``         AMOs of threads 4 to 7 to the four dirty lines swept up to the
                                  transfers, while four other threads run AMOs of other sets, so that
                                  write halves of the snooped lines wait behind others at the first
                                  transfer, also minimal
``held_fill_amo``                 a peer write of shared X put just behind this cache's CleanUnique for a
                                  parked AMO of X, so the SnpUnique follows the CompAck, with the woken AMO
                                  taken 3 to 20 cycles after its wake. Busy threads add loads and AMOs, in
                                  the last passes to other lines of X's set, and the last pass adds a
                                  CBO.CLEAN of another set and snoops of three clean lines of X's set near
                                  X's data pass. Every snoop is held to its bound, and a woken AMO taken
                                  within the SC window of the progress promise must complete at that take
                                  before X is answered. Also minimal
``held_fill_sc``                  the same with an LR of X and its SC woken by the upgrade
``held_fill_load_store``          the same with a load parked on X's miss and a store of another thread,
                                  or a store's upgrade of X with an AMO of another thread joining it
``held_lr_four``                  LRs of four dirty lines by threads 4 to 7 in consecutive cycles, each
                                  snooped as its hold starts, each SC 6 to 14 cycles later and a CBO.CLEAN
                                  of another line 8 to 24 cycles later, in four sets or one. The figures
                                  count the rounds by the SCs that succeed under their holds. Also minimal
``held_random``                   eight threads of loads, stores, AMOs and LR/SC on six lines of one set,
                                  woken requests delayed 0 to 20 cycles, a peer request just behind a third
                                  of this cache's requests and home snoops of the lines, every snoop held
                                  to its bound, seeds 1 and 2 and minimal
================================  ============================================================================

Atomics and side writes
~~~~~~~~~~~~~~~~~~~~~~~

==============================  ==============================================================================
test                                   what it checks
==============================  ==============================================================================
``amo``                         every AMO function at both sizes from every thread on shared words with peer
                                writes, also minimal (``amo_minimal``) and at seed 2 (``rule_word_lock``)
``misaligned_sc_drain``         a misaligned SC.W (offset 0x2d) of thread 3 released 0 to 15 cycles after
                                full-word or byte stores of its own to six M lines, and 16 to 50 cycles after
                                a store to an S line whose upgrade lets it drain, with the reservation on the
                                stored line or on the SC's; an aligned SC of the reserved line after it must
                                fail, and the run must end. Also minimal
``misaligned_sc_random``        thread 3 stores to six lines among LR.W, SC.W and misaligned SC.W while the
                                other threads load and store their own lines and the peer reads thread 3's
                                lines, every value and SC checked. Also minimal
``lrsc_loop``                   constrained LR/SC loops of every thread on one word while the peer reads and
                                writes the line, every thread finishing, and R2-4 at seed 2
                                (``rv2_case4_lrsc_livelock``)
``lrsc_peer_loops``             LR/SC loops of every thread on its own line against the peer's loop, no line
                                seeing more than three SCs fail in a row across both caches (24 SCs lost to a
                                SnpUnique, 24 peer SCs), also minimal (``lrsc_peer_loops_minimal``)
``held_lrsc_limit``             the same loops with every SC woken by its upgrade presented at the end of
                                the window of the progress promise (Marikina-L1D interface, Line holds),
                                the core throttled until then. At least 24 must be taken there, and those
                                taken later, beside another woken SC or for want of ready, are counted
                                apart. Also minimal
``dr07_sc_clears_reservation``  DR-7: one thread's SC makes another's SC on the line fail
``lr_write_clears``             a reservation is cleared by another thread's AMO or store to the line, and by
                                a CBO invalidate and an eviction (``lr_removal_clears``)
``amo_word_sign``               every AMO function at word size on both halves, bit 31 of the old value set and
                                clear, sign_extend 0 and 1, the old value sign-extended, also minimal
                                (``amo_word_sign_minimal``)
``lr_replace_refill``           LR A, then LR B of A's set misses while another thread writes B at 0 to 11
                                cycles, and SC A must fail, also minimal (``lr_replace_refill_minimal``)
``lr_replace_back_to_back``     LR A, LR B and an SC 0 to 3 cycles behind, B in A's set or another, SC A
                                failing, also minimal (``lr_replace_back_to_back_minimal``)
``removal_refill``              LR, a CBO invalidate by another thread, a load that brings the line back, then
                                the SC, which must fail
``dr10_rmw_lock``               DR-10: sub-word stores and loads of all threads in one word group with peer
                                reads of dirty lines
``rmw_back_to_back``            AMOs and SCs of one thread to one word in consecutive cycles, all results in
                                program order
``side_write_ways``             threads kept out of ways 0 to 3, a store hitting an E line waits behind a
                                missing store while another thread cleans the line, which is evicted and read
                                again, and AMOs share banks with fills
``capture_own_drain``           threads 1 to 7 write part of their own word of a line and load it while thread
                                0 evicts the line around its fill, so a re-issued load holds its own bytes
                                only through its drain
==============================  ==============================================================================

Registers, reconfiguration and maintenance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

========================  ====================================================================================
test                                   what it checks
========================  ====================================================================================
``reg_reset``             reset values, read-back of every writable field, read-only and unmapped addresses,
                          the first read in the first cycle after reset, also minimal (``reg_reset_minimal``)
``reg_counters``          counters against the port events: accesses, parks, wakes and replays exactly, hits
                          and misses within what the ports show, nothing while disabled
``way_refuse_last``       ways 0 to 6 disabled one by one under traffic, the last enabled way refused, a
                          command refused while a disable is busy, the refused bit cleared by writing 1
``way_disable_inflight``  DR-11: a way disabled while fills of threads that may allocate only in it are open,
                          the fills complete, the sweep removes them and the threads allocate elsewhere
                          (``SweepMeetsReservedWay``)
``dr04_sweep_progress``   DR-4: ways disabled and enabled while every thread streams over dirty lines in every
                          way, and with thread 0's mask left empty (``dr11_empty_partition``)
``part_alloc``            thread 0 allocates only in way 0, the others in ways 1 to 7, and never evict each
                          other's lines
``thread_park``           threads 2 and 5 held through ``THREAD_PARK`` under traffic report quiesced with
                          their stores visible and complete nothing until released (``ParkConfigStop``)
``maint_directed``        clean, invalidate and flush by set and way and by address on dirty lines, checked at
                          the links and by reloading, then every kind back to back in random traffic
                          (``maint_random``)
========================  ====================================================================================

Write-back races
~~~~~~~~~~~~~~~~

A clean, flush or invalidate decides its eviction read on a line and may run
it later, after an eviction, a snoop or a refill has changed the way. These
tests meet each operation with each such event. The matrix tests leave one
way enabled, so a miss in the set must take the dirty line P, and start the
racing event 0 to 150 cycles after the operation. A snoop is followed by a
store to P and a store miss to Q. In two of three runs eight CBO.CLEANs of
other lines fill the write-back buffers first while the home holds their
WbAcks, and sixteen ownership misses whose grants the home holds fill the
MSHRs, so an upgrade of P waits in its miss queue. The WbAcks then go out
together or one every 40 cycles. A run is inside the race window when the racing event starts after
the operation is taken, before any write-back of P and before the operation
has finished. Every test prints its counts and fails when a pair never met
inside the window. Every run loads each word of P and of the other line Q
against the values written last, and the peer reads them through the home.
An operation by address or a CBO must send nothing for Q and leave Q in its
way.

=====================  ===============================================================================
test                   what it checks
=====================  ===============================================================================
``wb_race_set_way``    clean, flush and invalidate by set and way against an eviction of P by a miss,
                       a SnpShared, a SnpUnique and a refill of its way by a dirty line, also minimal
                       (``wb_race_set_way_minimal``)
``wb_race_address``    the same by address
``wb_race_whole``      the same of the whole cache, with sixteen more dirty lines in other sets
``wb_race_cbo_clean``  CBO.CLEAN against the same four events, also minimal
                       (``wb_race_cbo_clean_minimal``)
``wb_race_cbo_inval``  CBO.INVAL against the same four events
``wb_race_case_a``     twelve whole-cache cleans, flushes and invalidates under eight threads of traffic
                       that keeps evicting dirty lines of four sets and refilling their ways, counting
                       evictions of lines not yet cleaned that a miss into their set followed, also
                       minimal (``wb_race_case_a_minimal``)
``wb_race_case_b``     CBO.CLEAN of A against a SnpShared of A, then a SnpUnique of B, with two ways
                       enabled and seven threads storing, swapping and loading A and B, counting the
                       SnpShared between the clean and its FENCE, also minimal
                       (``wb_race_case_b_minimal``)
=====================  ===============================================================================

Reset
~~~~~

=========================  ===================================================================================
test                                   what it checks
=========================  ===================================================================================
``reset_mid_traffic``      requests from the first cycle after reset, then resets at cycles 1,500 and 4,000
                           with the peer running, also minimal (``reset_mid_traffic_minimal``)
``reset_first_access``     ``hit_miss`` with a 3-cycle reset at cycle 60, requests from the first cycle after
``rv2_case6_reset_links``  R2-6: eight-cycle resets at 1,200 and 2,600 while the home runs on, so the links go
                           down and up with traffic open
``reset_l2_down``          the reset test with the L2 side going down with each reset and back 2 to 11 cycles
                           after it (``BlockActiveFirst``, ``LinkUpRequestWaits``)
``reset_timed``            resets in the cycle after a CompData beat, a WriteBack and a snoop (the
                           ``ResetMid`` points), and at seed 121 with the prefetcher on
                           (``reset_timed_pf_seed121``)
``reg_reset_mid``          a reset in mid-traffic, a register read in the first cycle after it and every
                           register at its reset value. ``err_reset`` and the ``pf_stress_reset`` runs add
                           resets with errors logged and beside prefetch streams
=========================  ===================================================================================

Error path
~~~~~~~~~~

The error tests take their expected registers, link words and outcomes from
Marikina-L1D interface, Errors, and count their case. In the minimal build a
flipped data bit is data, expected at the ports.

=============================  ===============================================================================
test                                   what is planted and checked
=============================  ===============================================================================
``err_correct_core``           single-bit errors read by a load, LR, AMO and a merging SC: corrected result,
                               scrub within 64 cycles, counts, status, log and ``irq_o``
``err_correct_link``           single-bit errors read by SnpShared, SnpUnique and an eviction: the corrected
                               word on the link, the report and the scrub after SnpShared
``err_scrub_race``             DR-2: another thread's store -8 to +5 cycles from a corrected load, the word
                               ending with the store and a good code, with drains before and after the scrub
``err_uncorrectable_core``     double-bit errors read by the core (error flag, still bad on the next read) and
                               by SnpShared and an eviction (poison on the word alone,
                               ``err_uncorrectable_link``), with report and interrupt
``err_tag_parity``             a tag bit and the parity bit of clean lines, a tag bit of a dirty line, and
                               lines found by a SnpUnique lookup: refetch or loss, the snoop answers and the
                               report, also minimal (``err_tag_parity_minimal``)
``err_tag_upgrade``            R2-3: a tag error on an SM_A line is rewritten from the MSHR, the line is not
                               read again and the store is seen after FENCE, also minimal
                               (``err_tag_upgrade_minimal``)
``err_tag_busy``               the same while every other thread streams hits against a slow L2, then errors
                               found by back-to-back lookups on clean, dirty and SM_A lines, also minimal
                               (``err_tag_busy_minimal``)
``err_tag_two_upgrades``       two SM_A lines of different sets with tag errors found back to back, both
                               rewritten, both stores kept, two errors of kind 3, also minimal
                               (``err_tag_two_upgrades_minimal``)
``tag_parity_queued_upgrade``  a store's upgrade of an S line waits in its miss queue behind 16 held MSHRs,
                               its way gets a tag error, another thread loads the line and two miss on the
                               set, and the store is seen after a FENCE and a flush (24 of 24 rounds)
``err_retire``                 four corrected errors in way 6 at threshold 4 under traffic: the way retired,
                               its dirty lines written back and avoided until enabled
``err_retire_refused``         way 6 at its threshold while a disable, a whole-cache clean or its own disable
                               is busy, and as the last enabled way: the refused bit and no other change (the
                               ``RetireRefused`` points)
``err_registers``              ``PSTRB`` on the error registers, the log keeping its first error until
                               ``ERR_STATUS`` is written, ``irq_o`` masking, and zeros in the minimal build
                               (``err_registers_minimal``)
``err_poison``                 fills carrying poison: status, log and counts cleared by writing 1, and every
                               word poisoned with loads from the array and after a merged byte store
                               (``err_poison_hit``)
``err_code_sweep``             all 2,556 double-bit and 72 single-bit errors of one word, each read by a load,
                               exact counts
``err_random_1``               random traffic with single-bit errors planted blind in busy sets every 4 to 12
                               cycles (``err_random_2``), a fifth double-bit (``err_random_double``)
``err_random_double_peer``     the same with random peer writes, failing below two peer writes to poisoned
                               words and two core reads after them, and at seed 152 with the prefetcher on
                               (``err_random_double_peer_pf_seed152``)
``err_scrub_full``             24 corrected loads in a burst, each good and reported once, and words left
                               unscrubbed keep their error until a later read (``ScrubQueueFullWordDropped``)
``err_two_words``              errors in two words of a line read by snoops, an eviction and loads, poison on
                               exactly the double-bit words and only the first bad word reported and scrubbed,
                               also minimal (``err_two_words_minimal``)
``err_reset``                  a reset under traffic with errors logged and planted, a read in its first
                               cycle, error registers at reset, planted words reading the home's data, also
                               minimal (``err_reset_minimal``)
``parity_owned``               a write prefetch brings a line in M, owned stores wait behind a missing store,
                               a tag parity error drops the line, and the stores are visible after FENCE
=============================  ===============================================================================

Random traffic
~~~~~~~~~~~~~~

=======================  =====================================================================================
test                                   traffic
=======================  =====================================================================================
``random_mix_1``         every kind of request on 24 lines in 4 sets, also at seed 6 (``random_init``),
                         minimal (``random_mix_minimal``) and with the core offering in 60% of cycles
                         (``random_mix_2``)
``random_loads``         loads only, and stores and loads (``random_stores``, with 600 requests a thread
                         ``random_stores_long``)
``random_hot``           4 lines in 2 sets, and with peer operations in 10% of cycles (``random_hot_peer``)
``dr05_poison_merge``    DR-5: ``random_hot`` with 5% of CompData words poisoned, and with the peer, failing
                         below two peer writes to poisoned words and two reads after them
                         (``random_hot_peer_poison``)
``random_peer_1``        peer operations numbering 40% of a thread's requests, with an L2 latency of 8
                         (``random_peer_2``) and minimal (``random_peer_minimal``)
``random_set_conflict``  40 lines in one set, also minimal (``random_set_conflict_minimal``)
``random_long``          600 requests a thread in four phases with the peer
``dr02_scrub_drain``     DR-2: loads and another thread's drains on one word, traffic only
``*_earliest``           programs above with ``+reissue_earliest``: ``random_mix_earliest_1``, ``_2``
                         and ``_minimal`` (seed 9), ``random_hot_earliest``,
                         ``random_set_conflict_earliest``, ``random_peer_earliest``,
                         ``random_stores_earliest``, ``order_narrow_earliest`` and
                         ``order_same_word_earliest``
=======================  =====================================================================================

Corner cases
~~~~~~~~~~~~

Each corner case of the requirements has tests that count it from the core and
link transfers, print ``corner:`` lines and fail below the count shown. The
home sends no snoop between CompData and CompAck, so ``snoop_fill_race``
counts a snoop after the CompAck while the woken loads are in flight and the
line is held. The merge tests have the peer read every line first, so the
store's upgrade shows on the links.

====================  ========================================================================================
test                                   corner case, what is counted and the count
====================  ========================================================================================
``snoop_fill_race``   an invalidating snoop between fill data and completion: a SnpUnique after the CompData
                      and before a load woken by that fill completes (4), also with a 12-cycle L2
                      (``snoop_fill_race_fast_l2``)
``merge``             a load and a store of two threads in one MSHR: a parked load and a later store of
                      another thread before the fill, with one read and the store's ownership as ReadUnique or
                      a later CleanUnique (6 and 6), also minimal (``merge_minimal``) and with four MSHRs busy
                      (``merge_busy``, 16 and 16) (``MshrStoreJoinsRead``)
``way_disable_fill``  a way disabled while a fill targets it: a disable written while a read of a thread that
                      may allocate only there is out (every round) (``FillIntoDisabledWay``)
``lrsc``              LR/SC across a thread switch with a snoop: an LR, another thread's request, a SnpUnique
                      and a failing SC, and a SnpShared and a succeeding SC (4 and 4), also minimal
                      (``lrsc_minimal``) and in ``lrsc_loop`` (2 and 2) (``RsvLostToSnoop``,
                      ``ScAfterRsvLostToSnoop``)
``evict_snoop_race``  a dirty eviction racing a snoop: a snoop to the victim before the eviction read, in a
                      buffer before WriteBack, and between WriteBack and WbAck (2, 2 and 2)
====================  ========================================================================================

Progress and holds
~~~~~~~~~~~~~~~~~~

These tests take the bounds of Marikina-L1D interface, Line holds, to the
ports and print ``progress:`` or ``review3:`` lines. The SC re-issue watch
prints an ``sc_reissue:`` line in every run, and only counts the late SCs of
``hold_table``, ``random_mix_2`` and ``model_sc_reissue_hold``, which throttle
the core.

===============================  =============================================================================
test                                   what it checks
===============================  =============================================================================
``hold_table``                   rounds of eight LRs on eight lines in consecutive cycles, and eight SCs
                                 parked on their upgrades with the core at one slot in twenty. Snoops to held
                                 lines answer within 24 cycles and parked loads complete within 64 cycles of
                                 their fill (``LrHoldEveryThread``, ``FillHoldsAtLimit``,
                                 ``FillWithheldForHolds``)
``hold_table_full``              two loads and four AMOs woken by six fills three cycles apart re-issue 20
                                 cycles late, so six fill holds fill the table, then two SCs parked on their
                                 upgrades must succeed (12 of 24 rounds with the table full, 48 woken SCs
                                 succeeding) (``FillHoldTableFull``)
``lr_holds_full``                an LR less than 14 cycles after every thread's LR, every later SC succeeding,
                                 16 of 16 rounds (``LrHoldsFullNewLr``)
``dr03_chained_holds``           DR-3: LR loops of every thread on one line with peer writes to it
``sc_reissue_hold``              an SC parks on its upgrade, its thread re-issues slowly, and the fill hold
                                 lasts until the SC is back (``ScHoldKept``)
``capture_words``                eight threads park on one line, each on a word other than word 0, the peer
                                 writes the line near its fill and the core re-issues at half rate against an
                                 80-cycle L2, every load within 64 cycles of the fill (``WokenLoadLineGone``)
``r3_01_woken_load_amo_stream``  R3-1: a woken load meets another thread's AMOs timed just ahead of its
                                 re-issues and completes within 64 cycles of its fill (48 woken loads, 36
                                 re-issues one to three and 24 two cycles after an AMO), also minimal
                                 (``r3_01_woken_load_amo_stream_minimal``)
``miss_side_write_stream``       with one way enabled, a miss whose victim takes other threads' AMOs or
                                 sub-word stores goes out within 64 cycles of the load's first presentation
                                 and completes within 64 cycles of its fill (18 of 36 rounds), also minimal
                                 (``miss_side_write_stream_minimal``)
``evict_lockout_amo``            CBO.INVAL and CBO.CLEAN of a dirty line by two threads 1 to 8 cycles apart,
                                 in both orders, and an AMO to it 0 to 10 cycles later (176 cases), each
                                 sending its write-back within 21 cycles of the first CBO and finishing
                                 within 400, also with an SC after an LR (``evict_lockout_sc``) and minimal
                                 (``evict_lockout_amo_minimal``)
``evict_one_set``                stores, AMO swaps and loads of eight threads to 12 lines of one set with
                                 ``+present_woken``, no thread with an open request going 3,000 cycles
                                 without a completion and a wake for every park, also at seed 2
                                 (``evict_one_set_seed2``) and minimal (``evict_one_set_minimal``)
===============================  =============================================================================

Protocol model cases
~~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models (Marikina-L1D protocol, Findings)
runs as a test of its name, described by a case in ``dv/tests/cases``. The
ports cannot put its two events into one cycle, so the test sweeps their
offset, one round per offset on fresh lines, judges from the link messages
whether the case occurred, and fails when no round reached it.

====================================  ========================================================================
test                                   case
====================================  ========================================================================
``model_buffer_claim``                a WriteClean is in flight when a miss evicts the line, and each read-out
                                      takes a buffer of its own
``model_capture_own_store``           six threads store to a line and wait on its fill with the core at one
                                      slot in four, and re-issued loads complete from captured words merged
                                      with their own stores
``model_evict_before_fill``           an eviction read waits for a buffer while a SnpUnique takes the line,
                                      and the miss sends its request only after that read
``model_fill_bypass_data``            a load one cycle behind a fill hits and returns the filled data
``model_lrsc_readunique_livelock``    LR/SC loops in both caches on one line, no LR miss asking for ownership
                                      and no more than three SCs in a row failing
``model_owned_entry_after_wback``     a WbAck makes a line E under an owned store buffer entry, and its drain
                                      makes it M
``model_prefetch_late_join``          a store to a prefetched line at distance 1 swept across the last
                                      CompData beat and the prefetch's pass and request, with and without
                                      competing misses, no prefetch counted both late and useful, 4 joins near
                                      the fill and 2 before the request (``PfLatePrefetch``)
``model_sc_behind_snoop``             an SC reaches a line while a SnpShared owes its data pass, and the snoop
                                      data holds the SC's write. The SC comes 20 cycles after its LR, and in
                                      the last 20 rounds 8 cycles after it, inside the LR's hold
``model_sc_drain_window``             another thread's store drains into a line while an SC to it is in
                                      flight, and the store ends up last
``model_sc_reissue_hold``             a woken SC re-issues inside its upgrade's fill hold, ahead of the peer's
                                      SnpUnique, and succeeds
``model_snoop_data_after_evict``      a SnpShared to a dirty line owes its data pass when a miss moves the
                                      line to a write-back buffer, and the data comes from the buffer
                                      (``SnoopTakesWbbData``)
``model_snoop_from_array``            a newer store is in a line while its WriteClean is in flight and a
                                      SnpShared answers from the array, and with the peer read ordered first
                                      the home drops the older WriteClean data (``model_stale_writeclean``)
``model_store_between_snoop_passes``  a store hits M between a SnpShared's lookup and data pass, and asks for
                                      ownership again before it drains
``model_sweep_skips_upgrade``         an invalidate by address meets an S line under an upgrade, waits for it
                                      and writes the store back
``model_upgrade_loses_copy``          a SnpUnique takes an S line under an upgrade, which continues in the
                                      same way, and its CompData M installs the store (``SnpUniqueSmA``)
``model_victim_downgraded``           a SnpShared reaches a dirty line between its choice as victim and its
                                      eviction read (``SnpSharedReserved``)
``model_wback_clean_pending``         a store drains while the line's WriteClean is in flight, and the WbAck
                                      leaves the line dirty
====================================  ========================================================================

Cases reached only by a directed test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests sweep their offsets like the model cases, and a round counts only
when the cover point of its case recorded the round's set or line.

=================================  ===========================================================================
test                                   what it checks
=================================  ===========================================================================
``reach_drain_cancel``             a partial drain of an E line waits in the write-half queue when the line
                                   leaves as another thread's clean victim, the write half writes nothing and
                                   the store asks again (4 rounds) (``DrainCancelQueued``)
``reach_shared_wait_rmw``          a SnpShared lookup finds an E line while a partial drain's word of it
                                   is locked and asks for a data pass, and the snoop takes dirty data or
                                   the drain asks again (4
                                   rounds), also minimal (``reach_shared_wait_rmw_minimal``)
                                   (``SharedLookupWaitRmw``)
``snoop_clean_beside_drain``       a SnpShared of a clean E line, first of four back to back, as a partial
                                   drain of another line of its set starts, answered within 8 cycles (4
                                   rounds, counted by the gap at the ports from the CompData that frees the
                                   drain to the snoop, with no cover point), also minimal
                                   (``snoop_clean_beside_drain_minimal``)
``reach_clean_twice``              two WriteCleans of a line from a set and way clean and a whole-cache clean,
                                   a store between and a peer read behind the first, the line dirty until the
                                   second WbAck (8 rounds) (``CleanSupersededByWalker``)
``reach_snoop_behind_fill``        a snoop lookup one cycle behind the fill pass of its line, with the peer
                                   writing around this cache's read or upgrade (1 round), marked
                                   ``known-issue`` (``SnoopBehindFill``)
``demand_behind_joined_prefetch``  another thread's load joins a thread's core prefetch queued behind a
                                   WriteBack, then the thread loads another set. B is read once after the
                                   WbAck, both loads return the store and the other load completes
                                   (``MqDemandBusyThread<t>``, not reached)
=================================  ===========================================================================

Write-half room and queued prefetches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take two rules of Marikina-L1D interface to the ports. The core's
ready falls for room in the side unit's write-half queue, so no accepted
request is replayed or parked for it (Core requests), and a kept prefetch
waits at most 64 cycles for an MSHR (Memory ordering). The write-half streams
run on the even words of lines their threads own, so every AMO or SC reads
word group 0, and we count the AMOs and successful SCs taken in the cycle
after another, which fill the queue.

==========================  ==================================================================================
test                                   what it checks, and the count required
==========================  ==================================================================================
``err_scrub_room``          AMO streams of 7 threads beside thread 0 reading a word with a single-bit error,
                            corrected, counted and scrubbed by the end of each of 12 rounds (40 AMOs per
                            thread in the cycle after another), and with 2, 3 and 5 threads
                            (``err_scrub_room_two``, ``_three``, ``_five``) (``CoreReadyLowForRoom``,
                            ``WriteQueueFullScrubWaits``)
``err_scrub_room_sc``       the same with LR/SC pairs, every SC succeeding (12 SCs per thread), and with AMOs,
                            LR/SC and partial stores in turn and six peer operations a round
                            (``err_scrub_room_mixed``, 8 per thread)
``err_scrub_room_partial``  thread 1 runs partial stores, each round ending in a FENCE and reads, beside AMO
                            streams of threads 2 to 7 (40 AMOs per thread) (``WriteQueueFullDrainWaits``)
``room_lrsc_amo``           AM-2: back-to-back AMOs of threads 1 to 7 beside 48 LR/SC loops of thread 0 on a
                            line the peer reads again, every parked LR or SC within 64 cycles of its grant and
                            every SC succeeding (16 woken SCs among dense AMOs, 16 SnpShared, 400 AMOs), also
                            minimal (``room_lrsc_amo_minimal``) (``WriteQueueFullMainWriteInFlight``)
``room_aged_prefetch``      AM-3: with grants held, no core prefetch is kept with under two MSHRs free, and a
                            prefetch of a line in a write-back buffer beside store loops lets way 5's disable
                            end within 600 cycles and thread 0 read quiesced within 1,000, a testbench bound
                            (2 of 14 rounds behind 8 later ownership requests) (``PrefetchAgedGrant``)
``room_aged_busy``          AM-3 with no write-back on the prefetch's line: a load miss waits for a held WbAck
                            released around the prefetch's turn with 4 or 5 MSHRs free. A dropped prefetch
                            sends nothing and a kept one goes out before the loops stop (1 of 12 rounds 65 or
                            more cycles after its take)
``room_prefetch_busy``      with every grant held and 21 misses out, thread 0's core prefetch is dropped
                            (Marikina-L1D architecture, Misses, MSHRs and fills): no request, the thread reads
                            quiesced and ``COUNTER[54]`` rises by one (6 of 6 rounds)
                            (``CorePrefetchDropped``)
==========================  ==================================================================================

Stride prefetcher
~~~~~~~~~~~~~~~~~

These tests run with ``+pf_enable``, which writes ``PREFETCH_CTRL`` after
every reset for the threads of its mask at ``+pf_distance`` (4 by default),
before the test's own register accesses. The prefetch monitor checks every
request. The counter checks hold that every pass is sent or dropped, at least
as many were sent as the link showed, passes whose miss went out as a demand's
were counted late, and the useful count lies within the first hits the ports
show.

=================================  ===========================================================================
test                                   what it checks
=================================  ===========================================================================
``pf_streams_load``                a stream on every thread, strides -3 to +5 lines across pages, every
                                   prefetch against an exact table and 32 first hits, also at distance 8
                                   (``pf_streams_load_distance8``), for stores (``pf_streams_store``) and at
                                   distance 1 with pad hits (``pf_streams_store_distance1``)
                                   (``PfCandidateAtPageEnd``, ``PfUsefulPrefetch``)
``pf_snoop``                       snoops to prefetched lines, waiting prefetches and near a prefetch's
                                   CompAck, answered within 8 and 12 cycles, with peer requests beside 40% of
                                   prefetches
``pf_snoop_exact``                 the same with an exact home, on lines loaded and dropped by a CBO first,
                                   meeting a waiting ReadShared and a ReadUnique
``pf_way_disable``                 a way disabled while prefetches of one-way threads are headed for it
``pf_partition``                   the way of every stream line, found by cleaning each set and way
``pf_quiesce``                     six rounds of held threads, five with a prefetch in flight, checked at
                                   every read of ``THREAD_QUIESCED``
``pf_reset``                       two resets in mid-stream and ``PREFETCH_CTRL`` in the first cycle after
                                   each
``pf_mshrs_full``                  seven streams at distance 8 against a 200-cycle L2 with demand misses and a
                                   way disable, every parked demand within 1,000 cycles (``PfDropMshrRoom``,
                                   ``PfHeldForMshrRoom``)
``pf_parked_stream``               prefetches sent while the stream's thread is parked on a miss
``pf_upgrade_hit``                 upgrades of prefetched S lines: a hit before the Comp raises counter 60,
                                   not 61, and trains the stream, a hit after it neither
``pf_useful_count``                non-prefetch fills leave counters 57 to 61 at zero, then a stream paced so
                                   that each prefetch fill lands before its demand needs 20 useful prefetches,
                                   the test's own reach requirement, since the interface gives the timely
                                   share no bound
``pf_useful_count_full_rate``      the same stream at full rate with joining stores, counters 60 and 61
                                   checked against the monitor and the useful count printed
``pf_store_join_room``             a store whose thread lacks two free queue entries joins nothing: three of
                                   its thread's ownership requests are held at the home, and counter 61 stays
                                   put while the monitor takes the store as unclear
``pf_minimal``                     the minimal build: ``PREFETCH_CTRL`` reads zero and streams send nothing
``pf_random``                      random traffic on sixteen pages with stride runs, at least 20 prefetches,
                                   also with the peer (``pf_random_peer``) (``PfStreamReplaced``)
``pf_join_class``                  PF-1: a store joins a queued ``PREFETCH.W`` behind other ownership
                                   requests, out within 1,000 cycles, and a dropped ``PREFETCH.W`` sends
                                   nothing (``JoinedClassOwn``)
``pf_join_class_alone``            those rounds without the store, each ``PREFETCH.W`` dropped or sending one
                                   ownership request, all four outcomes seen
``pf_join_class_after_writeback``  PF-1 with the ``PREFETCH.W`` 0 or 3 cycles after the WriteBack and the
                                   store 10 cycles later, at least one round joined
``pf_room_pressure``               streams at distance 8 against a 150-cycle L2, so passes are dropped for
                                   room and give lines back, also loads only (``pf_room_pressure_loads``)
                                   (``PfDropThreadRoom``, ``PfGiveback``, ``PfGivebackApplied``,
                                   ``PfHeldForThreadRoom``)
``pf_counts_demand_joins``         every prefetcher off and all threads on one new line at a time, so accesses
                                   join the miss one cycle ahead and counters 57 to 61 stay zero
``pf_reach_tag_parity``            a tag error planted in the set of line k + d around access k (k = 5, d =
                                   4). The pass on the bad tag sends and reports nothing, and the line's own
                                   access reports one error (``PfDropTagParity``)
``pf_reach_evicting``              line k + 1 invalidated by address behind four WriteCleans at distance 1, so
                                   the pass finds it evicting, with no read before its WriteBack
                                   (``PfDropEvicting``)
``snoop_lost_writeclean``          a line cleaned by address whose tag goes bad before a delayed snoop, which
                                   meets only the WriteClean copy and is answered I without data, one error
                                   reported (8 of 8 rounds) (``SnoopAfterWbAck``)
``pf_stress_reset``                twelve resets at four points of a hardware prefetch (three waiting, between
                                   CompData beats, a load parked on it, its CompAck), each met twice,
                                   retraining within 3,000 cycles and the first request taken within 16, also
                                   with the L2 reset (``pf_stress_reset_l2``) and starved
                                   (``pf_stress_reset_starve``)
``pf_stress_errors``               single-bit and tag errors every 6 to 14 cycles, mostly in the last
                                   prefetched line, none uncorrectable or dirty, 5 of each counted, also with
                                   bad tags equal to another way's (``pf_stress_errors_alias``)
``pf_stress_reconfig``             28 random reconfiguration actions beside the streams, two disables and two
                                   holds with a prefetch waiting, snoops to filled and waiting prefetches,
                                   also with exact tables (``pf_stress_reconfig_streams``). At seed 1 every
                                   kind of action comes once in each group and a hold waits up to 300 cycles
                                   for a held thread's prefetch (``+stress_dealt_actions``). Seeds 5 and 2
                                   (``pf_stress_reconfig_seed5``, ``pf_stress_reconfig_streams_seed2``) park a
                                   load of a prefetched line within the hold margin of ``THREAD_PARK`` (seed
                                   5 in the simulator only), and both at seed 8 (``pf_stress_reconfig_seed8``,
                                   ``pf_stress_reconfig_streams_seed8``) send a prefetch behind its dirty
                                   victim's WriteBack after a demand joined it. Seed 10 of the streams run
                                   is a known issue
``random_mix_1_pf``                release tests with every prefetcher on (also ``random_peer_1_pf``,
                                   ``random_hot_peer_pf``, ``lrsc_peer_loops_pf``), where no prefetch may be
                                   sent, because each line has a page of its own
=================================  ===========================================================================

Targets
~~~~~~~

Each target test prints its figure and fails when it misses the
specification's limit. Each make target runs its tests in Verilator, and
the README's Measured results give the present figures. The ``_pf`` runs have
every thread's prefetcher on.

===========================  =================================================================================
make target                            tests, and what they measure
===========================  =================================================================================
``make perf-hit``            ``perf_hit``, ``perf_hit_pf``: access rate of an all-hit stream of eight threads
                             (70% loads, 30% stores, half full words, both word groups) over 3,000 cycles, at
                             least 0.95 a cycle, with the prediction on and off. Ways read per word read
                             (counter 63 over counter 62, which is checked against the requests taken), with
                             each thread's lines in a page dealt at random: at most 1.5 with the prediction on
                             and exactly 8 off. A second stream fills all 512 ways from random pages and
                             prints its figure, held only to 8 with the prediction off
``make perf-miss``           ``perf_miss``, ``perf_miss_pf``: the same with 10% of accesses to new lines
                             against a 30-cycle L2, at least 0.75
``make snoop-latency``       ``snoop_latency``, ``snoop_latency_pf``: clean or absent snoops answered within 8
                             cycles, first data within 12 for dirty and 24 for held lines, with 100 clean
                             snoops and every class measured. An E line under a store of this cache counts
                             as dirty. 30% of the accesses are byte stores and AMOs to other lines of the
                             sets of four pool lines, which get half the peer's operations, and a second
                             line counts the snoops that met them, at least one. ``snoop_stress`` (seeds 1 to
                             3, full and minimal) holds every snoop to the same bounds under eight threads of
                             loads, byte, half-word and full stores, AMOs, LR/SC pairs, lone SCs, CBO.CLEAN,
                             CBO.INVAL and FENCE over eleven lines in each of four sets, while the peer reads,
                             writes and evicts them and snoops lines just filled or reserved here, and the home
                             snoops up to four held lines of one set back to back. It prints, per class, the
                             snoops counted, the worst and how many passed the bound, and how many met each
                             stress condition (an AMO or SC of the set near the transfer, a write-back request
                             between the transfer and the SnpResp, write-back data owed at the SnpResp, a queued
                             snoop, a burst of three, a write of a held line under its hold, two held snoops of
                             a set), and how many had write-back data go ahead of their own. It fails on any
                             snoop over its bound, on fewer than 20 snoops of a class, and on a stress condition
                             that no snoop met. ``snoop_stress_dirty_bursts`` (seeds 1 and 2, and seed 1 on the
                             minimal build, in ``make test`` only) runs the same traffic with recalls of up to
                             six lines that the ports show dirty, from all four sets and never a line that a
                             hold may keep, and 31 credits on each link toward the home. It also fails when no
                             dirty snoop followed three dirty snoops sent one a cycle
``make park-progress``       ``park_progress``, ``park_progress_pf``: every parked load completes within 64
                             cycles of its fill under conflicting snoops
``make way-disable``         ``way_disable_cost`` (seeds 1 to 3), and ``way_disable_cost_pf`` by ``make
                             way-disable-pf``: a fully dirty way disabled under an all-hit stream within 600
                             cycles, keeping 70% of the access rate
``make way-disable-dirty``   ``way_disable_dirty`` (seeds 1 to 3), and ``make way-disable-dirty-minimal`` on the
                             minimal build: the same with every line of every way dirty and the stream over
                             one line of each set in any way, so the threads fetch the swept lines again and
                             evict dirty victims. The fill must write nothing back, the stream must miss
                             nothing before the disable and fetch at least one line again after it starts
``make way-disable-stride``  ``pf_way_disable_cost``: the same beside stride streams (+1, +2, -1, +3 lines) at
                             distance 4 with a prefetch a thread during it, dealt and moved by the seed with
                             ``+moved_streams`` (seeds 1 to 5)
``make perf-stride``         ``perf_stride``, marked ``known-issue``: access rate of eight stride streams with
                             the prefetcher on against off, at least 1.5 times, and 80% of prefetch fills
                             used. Probes sum busy MSHRs, fill passes and main slots for the printout
none                         ``way_sweep_in_use`` (seeds 1 to 3, and minimal): a disable measured as in
                             ``way_disable_cost`` with every line of every way dirty, the target way filled
                             first while the others are disabled, and each thread hitting the way's line in
                             one of sets 0 to 7 and three lines of other ways. Every line of the way must be
                             written back, the lines in use after all the others, and all eight fetched again
none                         ``way_sweep_victims`` (seeds 1 to 3, and minimal): the same fill, four threads
                             hitting lines of other ways and four missing to new lines in sets 32 to 63 from
                             12 cycles into the disable (``+miss_start``), half loads and half stores, each
                             miss with a dirty victim. Each missing thread must send a miss after the
                             command. Three runs with the misses from 20 or 10 cycles before the command or
                             from its cycle are known issues
none                         ``way_sweep_misses`` (known issues, seeds 2, 5, 6 and 3 minimal with the misses
                             from 10 cycles before the command, seeds 2, 7, 8 and 4 and 10 minimal from its
                             cycle, and seed 19 from 10 cycles before in Verilator only): the same fill, four
                             threads hitting eight lines each at random sets and ways (70% loads, 30%
                             full-word stores), and four loading new lines one at a time in the sets the hit
                             lines leave. The way's line in each of those sets is loaded after the fill, so a
                             miss ahead of the command evicts a dirty line of another way, and the test fails
                             if a line of the way left before the command. The rate before is taken over
                             1,500 cycles
none                         ``way_sweep_shared`` and ``way_sweep_shared_mixed`` (known issues, seeds 1, 3,
                             7, 12 and 2 minimal, and 1, 5, 7, 15 and 6 minimal): the same fill and the rate
                             over 1,500 cycles, with every thread hitting eight lines at random sets, four of
                             them (two to four in the mixed test) in the disabled way. A line of the way that
                             a thread used after its write-back must be fetched again, and at least half of
                             the lines of the way in use must be
none                         ``dr13_word_group_stores``: DR-13, an all-hit stream in one word group with
                             sub-word stores, printed and not held to the target
===========================  =================================================================================

Way prediction
~~~~~~~~~~~~~~

Nothing at the ports changes but ``WAY_PREDICT`` and counters 62 and 63, so
the reference checker checks every load as before. The RAM wrapper's
simulation model drives unknown read data after a cycle in which its RAM was
not read (X in four states, and a pattern that changes every cycle where X
cannot show), so a word of a bank that the prediction left out fails the
checker or an assertion in any test. The whole top-level and unit lists passed
in both simulators with this model on the design before way prediction. The
assertions ``PipeHitWayRead``, ``PipeS2WayRead``, ``PipeScrubWayRead`` and
``PipeErrWayRead`` check in every test that the hit way and every way whose
word S1 or S2 uses was read, and ``WayPredictCopyAgrees`` that the copy holds
the stored tag's bits for every valid way with good parity. Every test below
ends with the counter check ``wp_count_check``. Counter 62 must equal the
load, LR, SC and AMO requests taken at the port. Counter 63 must be exactly
``NumWays`` times counter 62 while the bit is surely off, and otherwise lie
between the hits that the ports show for certain and ``NumWays`` times counter
62. Two more testbench builds are selected by ``+build=``, ``ways2`` (two
ways, full size) and ``small`` (the formal sizes with every option on).
Coverage runs them and reports figures for the shipped builds only.

===============  =============================================================================================
area               tests, and what they check
===============  =============================================================================================
every way        ``wp_every_way``, ``_minimal``, ``_ways2``, ``_small``: every way of four sets holds a line
                 and loads hit each way at least 32 times, with one way read per hit with the prediction on
                 and ``NumWays`` with it off. It kills a way dropped from the enables
control bit      ``wp_toggle``, ``_slow_core``, ``_minimal``, ``_ways2``, ``_small``: random traffic of every
                 kind with peer reads, writes and evictions and lines that share a partial tag, with the bit
                 held on, off, on, then written at random and in back-to-back bursts
set in flight    ``wp_set_fill``, ``wp_set_snoop``, ``wp_set_evict``, ``wp_set_side``, ``wp_set_fill_ways2``,
                 ``wp_set_evict_small``, ``wp_set_side_minimal``: 16 rounds of loads, LR/SC and AMOs aimed at
                 a set while a fill, snoop, eviction or side write (drain, write half, and a scrub with SECDED
                 and four ways or more) changes one of its ways
DP-1             ``wp_upgrade_tag``, ``_minimal``, ``wp_upgrade_tag_one_set``: a partial tag bit of the stored
                 tag of a line under a held upgrade flips, then other threads load and LR the line before the
                 rewrite. Data, one report of each error, a good tag after it and the store are checked, for
                 two upgrades in two sets and in one
DP-1, copy       ``wp_upgrade_tag_copy``, ``_one_set``, ``_ways2``, ``_small``: the same with the copy entry
                 also holding a wrong partial tag with good parity, which only the rule for SM_A and rewrite
                 ways saves, and the copy right after the rewrite
copy parity      ``wp_copy_parity``, ``_minimal``, ``_small``: single-bit copy errors (the parity bit
                 included) on clean and dirty lines, with right data and ``ERR_STATUS``, the log, the error
                 counters, counter 56 and ``irq_o`` unchanged. ``err_copy_parity``, ``_minimal``: a partial
                 tag bit and a parity bit flipped in two copy entries of a set of five lines, one sharing
                 another's partial tag, with right data, no error, and counter 63 as the rule predicts
reconfiguration  ``wp_reconfig``, ``_minimal``, ``_small``: way disable and enable, ``THREAD_PARK``, partition
                 masks and one change of the bit under traffic
===============  =============================================================================================

Unit testbenches
----------------

The units hardest to reach from the ports have self-checking testbenches at
their ports (Marikina-L1D unit interfaces).

=====================  =======================================================================================
unit                   tests, and what they check
=====================  =======================================================================================
thread control         ``thread_ctrl_seed1``, ``thread_ctrl_seed5``, ``thread_ctrl_reset``: park reasons, wake
                       timing, the configuration park and the holds with random phases, and a reset while a
                       wake event is on the inputs
miss queues and MSHRs  ``mshr_full``, ``mshr_small``, ``mshr_full_short_age``, ``mshr_small_short_age``,
                       ``pf_join_class``, ``pf_hw_entries``, ``pf_aged``, ``pf_mshr_room``: directed cases,
                       then random traffic against a model at full and formal sizes (``PrefetchAge`` 4 in
                       ``_short_age``), and the prefetch rules below
store buffer           ``store_buffer_full``, ``store_buffer_full_seed7``, ``store_buffer_small``: directed
                       cases, then random traffic against a queue model
pipeline               ``tb_pipe``, ``tb_pipe_arb``: accesses, drains, AMOs, SCs and misses with behavioural
                       neighbours, LRs completing with the error flag, a core that re-issues at the earliest
                       cycle behind a victim replay, a repeated evicting-line replay and in eight threads of
                       loads, stores, AMOs and FENCEs, the extension of AMO
                       results, LRs moving their thread's reservation (an SC right behind an LR, an AMO one
                       pass ahead, a drain in the LR's S1 cycle, the thread's own AMO), the prefetch rules
                       below, the way
                       prediction's masks (aliased partial tags, copy parity errors on a tag and a parity bit,
                       a refill, the control bit, loads one to four cycles behind a fill), and the arbiter
                       against a cycle model with the prefetch wait of two cycles, an eviction read ahead of a
                       prefetch's turn, and heavy and half-rate snoops beside sweeps and prefetches (one slot
                       in four, three low cycles at most, deferred turns seen), then with holds and AMO locks
                       following the grants: eviction reads beside a core of AMOs to their set and ownership
                       lookups, sweeps and prefetches of it, and snoop data passes beside AMOs and side locks
                       of other lines of their set, each within its bound
coherence and fill     ``coherence_links``: link handshakes, snoops, held lines, buffers, starvation, reset
                       under traffic and poison, then a random phase
atomics                ``atomics_seed1``: the reservation rules (an LR whose reservation was lost at once,
                       the writer's own reservation kept) and every AMO function against a reference
replacement            ``replace_full``, ``replace_small``, ``replace_no_partition``: tree-PLRU against a
                       sequential walk, with and without partitioning
registers              ``apb_prefetch_ctrl``, ``apb_prefetch_ctrl_off``, ``err_prefetch_counters``:
                       ``PREFETCH_CTRL`` and ``BUILD`` with and without the prefetcher, and counters 57 to 61.
                       ``apb_way_predict``, ``_minimal``: ``WAY_PREDICT`` resets to 1, stores bit 0 only,
                       honours byte strobes and changes its output in the cycle after the access phase.
                       ``err_way_counters``, ``_four``, ``_off``: counters 62 and 63 against a model of the
                       counting rules, with enable and clear under random events
reference checker      ``ref_checker``: the hand-made traces of Deliberate test bugs
prefetcher             the 29 tests of ``dv/unit/prefetch/tests.list`` (Prefetcher unit testbench)
=====================  =======================================================================================

Each prefetch rule of the pipeline and miss queues (Marikina-L1D interface,
Hardware prefetch, and architecture, Stride prefetcher), and each rule of a
queued upgrade's way and of an owed eviction read, is shown by a unit test.
Each rule of ``tb_pipe`` was seen to fail on a copy of the RTL with that rule
broken, and the owed eviction read rows on the RTL before those rules.

=================  ===========================================================================================
unit test            rule
=================  ===========================================================================================
``tb_pipe``        a MainPrefetch pass is dropped on a present line (E or M for a store stream), an evicting
                   line, a miss in flight, a bad tag, no victim and a fill one pass ahead, with no miss,
                   give-back, reservation, PLRU touch, error or outcome
``tb_pipe``        a pass short of thread or MSHR room alone gives its line back, one with another drop reason
                   gives nothing back, and one at exactly both limits is sent
``tb_pipe``        a store stream upgrades its S line, and its evicting case is made in S with a dirty victim
                   and a SnpShared lookup and data pass
``tb_pipe``        misses and joins train (a store on an S line as a miss), and SC, core prefetch, CBO, FENCE
                   and unmarked hits do not
``tb_pipe``        the first demand hit on a marked line clears the bit, trains and counts useful, a fill
                   without the mark clears it, an upgrade of a marked S line does not use it, and the Comp
                   installs it unmarked
``tb_pipe``        a join of a ``hw_only`` MSHR is late, another is not, and a fill offered as prefetched
                   after a join leaves the line unmarked
``tb_pipe``        a tag parity drop of a queued upgrade's way leaves it I and reserved and ends the upgrade,
                   and a sweep by set and way skips such a way
``tb_pipe``        a clean's eviction read of its line in S under a queued upgrade changes nothing and sends
                   no data, a read whose line has left its way changes nothing, a read of its line still
                   M sends it, and a miss takes no way with an eviction read owed
``mshr_full``      an MSHR whose way has an eviction read owed sends its request only after the read
``pf_hw_entries``  ``hw_only`` is set by a hardware miss and cleared by a join, a thread takes three
                   prefetches and no fourth, and an ownership request only with two entries free
``pf_mshr_room``   a prefetch enters only with ``prefetch_min_free`` spare MSHRs and is granted while one
                   fewer stays free (``mshr_full`` and ``mshr_small`` in every cycle)
``pf_aged``        a prefetch queued for ``PrefetchAge`` cycles is granted as an ownership request (the
                   ``_short_age`` runs in every cycle)
``pf_join_class``  a queued entry takes the class of a joining store or demand miss
=================  ===========================================================================================

Prefetcher unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench of ``mkl1_prefetch`` compares the unit every cycle with a cycle
model of the stream table written from Marikina-L1D unit interfaces,
Prefetcher. Beside training, candidates and offer order, the model keeps the
takes of the last three cycles and checks:

- the hold of a thread's offer while its registered free entries, less its
  takes in flight, are below two, and of every offer while the spare MSHRs,
  less all takes in flight, are below what a prefetch needs
- a give-back in the S2 cycle of its take, which lowers the count and takes
  back a waiting candidate, ignored when the entry was renewed or its thread
  disabled since the take, the count is zero or the take met an earlier
  give-back
- a stride match at count zero, which spends the waiting candidate
- no fill of a thread's register while its pass is in S2

===============================  =============================================================================
tests                                  what they check
===============================  =============================================================================
``prefetch_stride_found``        training and candidates, also ``_stride_change``, ``_zero_delta``,
                                 ``_page_end``, ``_negative_stride``, ``_two_streams_lru``, ``_distance``,
                                 ``_enable_clear``, ``_reset_mid_stream``, ``_take_with_event``,
                                 ``_round_robin`` and ``_spent_candidate``
``prefetch_hold_thread_room``    takes four cycles apart at the bare room and two with one entry more, also
                                 ``prefetch_hold_mshr_room`` and with four MSHRs ``_hold_mshr_room_small``
``prefetch_giveback``            give-backs with and without a waiting candidate, refused
                                 (``_giveback_refused``), and stale after a clear enable, new stride or new
                                 page in each cycle from take to give-back (``_giveback_stale``)
``prefetch_smoke_seed1``         the unit against a simpler model with open rooms and no give-back, also
                                 ``prefetch_smoke_two_threads``
``prefetch_random_seed1``        random runs with model rooms, also ``_seed2``, ``_seed3``,
                                 ``prefetch_random_two_threads`` and ``prefetch_random_small_mshrs`` (four
                                 MSHRs, 800,000 cycles)
``prefetch_random_rooms_seed1``  random runs with random rooms, also ``_seed3``, ``_two_threads`` and
                                 ``_small_mshrs``
===============================  =============================================================================

The random runs, 200,000 cycles unless stated, play the S2 slot. A take's pass
reaches S2 two cycles later, and between passes a demand miss, ownership
request or core prefetch of a random thread may arrive within its room. A
model of the miss queues and MSHRs grants one MSHR a cycle and frees it 8 to
120 cycles later, and a pass is given back exactly when its S2 rooms are below
the limits. Model rooms never give a pass back in its take cycle, so other
runs move the rooms at random around their limits. Each run must reach every
case its rooms allow, a hundred give-backs and holds of each kind, and ten
give-backs of a renewed entry (with model rooms also of a disabled thread).

Prefetch monitor at the ports
-----------------------------

The prefetcher shows at the ports only through its L2 requests, the timing of
later accesses, ``PREFETCH_CTRL`` and counters 57 to 61. Every top-level test
runs a monitor (``dv/tb/mkl1_pf_pkg.sv``) with these rules:

- A ReadShared, ReadUnique or CleanUnique is a demand's when a load, LR, AMO
  or SC of its line is parked on a miss or a store of the line asked for
  ownership and has not had it. It is of unclear cause when a store of the
  line may still be buffered, an LR or AMO parked while its stores drained, or
  a core prefetch asked for the line. An access of the line in the pipeline at
  the request decides by its outcome. Anything else is a hardware prefetch.
- A store short of queue room joins a hardware prefetch of its line only if a
  later lookup finds room before the fill, so a request that only such a store
  waits for, on a line some stream could ask for, is of unclear cause. The
  counter checks allow at most as many such prefetches never late as counter
  58 shows passes sent as a demand's.
- The monitor keeps its own stream tables (Marikina-L1D interface, Hardware
  prefetch), trained on a load parked on a miss, a store whose pass found its
  line absent, shared or in flight, and the first hit on a line that only a
  hardware prefetch filled. An access whose training the ports do not show
  makes the thread's table inexact until its streams empty.
- A store, AMO or SC that finds a prefetched line in S trains as a miss and
  does not use the fill. A load hitting before the upgrade's Comp is the first
  use, one after the CompAck finds no mark, and one between is unclear.
- Against an exact table a prefetch must be a line its stream may ask for, of
  the stream's kind, from an access at least 7 cycles before, and against an
  inexact one the thread must have had four accesses in the page. A thread
  turned off or held sends at most the three it had queued, lines its streams
  could then ask for, and none after ``THREAD_QUIESCED`` reports it. A request
  taken within two cycles of a ``THREAD_PARK`` write is of unclear cause,
  and a load of a prefetched line that parks within that margin leaves the
  mark open after the CompAck and makes the first use unclear before it.
- A prefetch enters its queue only with two entries of its thread free and two
  MSHRs spare (one in builds under eight MSHRs), as registered the cycle
  before. The monitor dates the entry from 6 cycles after the access that let
  its stream ask, moves it past every cycle after three entries of the thread
  or 15 MSHRs were busy and past three other waiting requests of the thread,
  and fails a prefetch left with no cycle before its request.
- At most three prefetches of a thread, and 15 in all (every MSHR in builds
  under eight), may await a grant, the total only while the last allocated
  among them is younger than 64 cycles. Prefetches sent after the thread is
  off or held reach the link within three home latencies plus 16 cycles.
- A demand miss on the next line of a confident stream fails the run when a
  prefetch two or more strides further went out at least 32 cycles before and
  the line had no request or copy since its stream could ask. A link message
  of the set or an access of the line since then excuses it, and so does a
  WriteBack of the set between the demand and the line's request, which is
  then taken as possibly the prefetch's, joined late.
- ``PREFETCH_CTRL`` reads what was written, or zero without the prefetcher,
  and with the prefetcher off any hardware prefetch fails the run.

Formal
------

We prove block properties on the formal build (Marikina-L1D interface,
Parameters and builds) with the RAM wrapper's behavioural model, so the RAMs
start with free contents. ``make formal`` runs every task of
``formal/proofs.list`` with SymbiYosys, reading the design through
``read_slang``, and prints each task's engine, depth, wall-clock and CPU time
and the step of each cover. Each task may take 900 s (``FORMAL_TIMEOUT``).
Only a completed proof passes, and a task marked ``known-issue`` fails the run
once it passes. The properties live in one checker, ``mkl1_props``, bound into
every ``mkl1_top`` by ``formal/mkl1_props_bind.sv`` and reading the design
through the hierarchy. Each is an immediate assertion in the proofs and a
concurrent one in every top-level test. The proofs leave out the design's own
assertions (``MKL1_NO_SVA``). ``DirtyKept``, ``DirtyOnce`` and
``AgedPrefetchAsksGrant`` name state encodings, which the checker must follow.

Harness
~~~~~~~

``formal/mkl1_formal_top.sv`` drives every input freely within these rules of
Marikina-L1D interface:

- ``rst_ni`` is low in the first cycle only, and ``l2_active_i`` may rise at
  any time and then stays high.
- The core presents legal threads, operations and AMO functions, and nothing
  for a thread from the cycle after its park up to its wake. APB transfers
  hold address and data through setup and access.
- The home returns a credit only while both activity signals are high and it
  holds fewer than two of that link's credits, sends only on a credit it
  holds, and sinks every message at once.
- The home answers each MSHR request once: ReadShared with CompData S or E,
  ReadUnique with CompData M, and CleanUnique with CompData M or, while it has
  sent no SnpUnique since reset, with Comp. A write-back buffer's request gets
  one WbAck at any later time.
- At most one snoop is outstanding, no snoop goes to a line from its CompData
  or Comp until the CompAck, and no CompData or Comp leaves for a line whose
  snoop is unanswered.

The peer is abstract. For one watched line, the next ReadShared or ReadUnique
while none is watched, the checker keeps the state the home has granted this
cache. Whatever the home has not granted here the peer may hold, so single
writer or multiple readers holds exactly when this cache never holds more than
its grant.

Scripted starts
~~~~~~~~~~~~~~~

A dirty eviction, a trained stream and a full write-half queue lie deeper than
the proofs from reset reach, so their tasks start from the end of a fixed run,
which ``formal/mkl1_formal_start.sv`` drives around the harness, with
``Start`` chosen by the task through read_slang's ``-G``. During the run the
home returns every credit the rules allow (data credits in the stream run
only), answers the lowest pending MSHR as soon as it holds a data credit,
acknowledges a WriteBack at once and sends no snoop. The script simulates the
run with the assumptions as assertions and keeps its final state, RAMs and
unreset flops at zero, so the start is reachable. ``StartRunDone`` asserts
that the run has ended, and depths count from there.

=================  ===========================================================================================
start              run, and the state it leaves
=================  ===========================================================================================
``StartEviction``  31 cycles: thread 0 stores to line A, then thread 1 loads B and C, all in set 0. A is dirty
                   and marked for eviction, B clean in the other way, thread 1 parked on C, with no data
                   credit (``StartWatched``, ``StartDirty``). The aging tasks start here with ``PrefetchAge``
                   cut to 2, so a prefetch of A waiting on its WriteBack ages within the depth
``StartStream``    52 cycles: ``PREFETCH_CTRL`` turns thread 0 on at distance 8 and it loads word 0 of lines 0
                   to 3 of a page, each after the last filled. The stream is confident and the fourth load
                   waits for data (``StartEnabled``, ``StartConfident``)
``StartSide``      34 cycles: thread 0 stores a whole word to A, then thread 1 loads B of the same set, and
                   only the store is answered. A is in M and the ReadShared of B open, with the write-half
                   queue cut to two entries (``RmwWriteDepth``)
=================  ===========================================================================================

Tasks
~~~~~

The pipeline arbiter gives the core at least one main slot in four, and never
more than three low-ready cycles in a row while the write-half queue has room,
also against aged sweep and prefetch turns. Those give way to the forced core
slot and are taken at most one (sweep) or three (prefetch) cycles late.
``arb_core_share`` proves this unbounded on the arbiter alone, with the
yield of an AMO or SC on a snooped set unless every snoop of the set has a
held line and the thread is named as held, a snoop in its transfer cycle
counting as held.
``arb_evict_bound`` proves the bound on eviction reads on the same harness,
whose S1 and S2 then follow its own grants: the pass in S1 holds an eviction
read, ownership lookup or sweep of its set, and an AMO or SC that did not
yield locks its set in S1 and S2.

The ``arb_snoop_*`` tasks add a snoop table kept in the harness as the snoop
table keeps it, with two entries. An entry asks for its lookup from the cycle
after its transfer, oldest first. The lookup's S2 finds the line's fill not
yet installed, the line held, the line dirty or none of these, as free
inputs. An entry back from an install asks for its lookup again and then
finds its line held or clean. Data passes go in two classes, first those a
lookup asked for on a line that no hold had since the transfer, then the
others once their hold has ended, oldest first in each, and an offered pass
of the second class gives way to one of the first. Holds may be live at the
transfer and end at any time, and an install may start one. The threads that
holds wait for are a free input. Credits return as the link receiver returns
them, and the home sends whenever it holds one.

- ``arb_snoop_lookup`` proves that a first lookup is issued within three
  cycles of the transfer, and that an offered data pass waits at most two
  counted cycles, where lookups count and cycles in which a lock of its line
  holds it do not (``PipeSnpDataWaitBounded``).
- ``arb_snoop_total`` proves that the data pass of a snoop whose line no hold
  had since its transfer is in S0 within seven cycles of the transfer,
  counting every cycle, with no side word lock of a snooped line.
  ``reach_arb_snoop_wait`` reaches the seventh cycle.
- ``arb_snoop_bound`` proves, for the same snoops, six cycles from the
  transfer and five from the lookup, without the other entry's lookups and
  data passes and without cycles in which the offered data pass waits for a
  side word lock of its line.

A snoop whose line a hold had at any time since its transfer is a snoop to
a held line, and the table serves it in the second class. The dirty bounds
failed on copies of the arbiter with the yield on sets with an unheld snoop
dropped, or with the hold-off after a lookup's S2 removed. In simulation
``SnoopLookupInTime`` and ``SnoopDataInTime`` of ``mkl1_props`` check the
lookup bound and the bound of ``arb_snoop_bound`` per snoop entry.

``fill_holds`` runs thread control alone with free outcomes, wakes, snoop
waits and store progress, fills spaced as ``fill_spacing`` proves. Besides
the count of fill holds it counts each hold's age from the hold's first
cycle, and again after an LR outcome of an LR hold's thread, and proves that
a hold whose line a snoop waited for in the cycle before is no older than
``SnoopedHoldCycles - 1``, that every thread named to S0 as held is waited
for by a hold younger than ``SnoopedHoldTakeCycles``, and that no thread is
named while a hold whose line a snoop waited for in the cycle before is
older. The young hold need not be a snooped one, since a snoop in its
transfer cycle or the next is not yet among the waiting lines. The task
failed on copies with the snooped cut of fill holds one cycle late (the cut
property), with the age limit for S0 of fill holds one cycle late
(``HeldThreadsTakeInTime``), and with that of LR holds one cycle late or the
emptied list dropped (``OldHoldStopsPasses``). ``HeldThreadsTakeInTime``
and ``OldHoldStopsPasses`` of ``mkl1_props`` and ``FillSnoopedHoldCut`` and
``LrSnoopedHoldCut`` of thread control check the same in simulation.

Proofs from reset use ABC's ``bmc3``, except the outcome and fill spacing
properties, which ``pdr`` proves unbounded. A depth counts cycles from reset or the end of
the start. Cover tasks run Yosys-SMTBMC with Bitwuzla (``evict_aged_reach``
with Boolector, which writes its trace faster) and fail if a cover is not
reached. The number after each cover is the step that reaches it.

===========================  =========  ======  ========  ====================================================
task                         depth      engine  start     properties or covers
===========================  =========  ======  ========  ====================================================
``line_one_way``             19         bmc3    reset     ``LineOneWay``
``line_pending``             15         bmc3    reset     ``LinePendingOneWay``
``mshr_one_line``            16         bmc3    reset     ``MshrOneLine``
``credits_out``              18         bmc3    reset     ``CreditsOutKept``
``credits_in``               18         bmc3    reset     ``CreditsInKept``
``credits_limit``            18         bmc3    reset     ``CreditsInLimit``
``outcome``                  unbounded  pdr     reset     ``OutcomeOnTime``
``outcome_order``            unbounded  pdr     reset     ``OutcomeOrder``, ``DoomOnlyBound``
``one_writer``               16         bmc3    reset     ``OneWriter``
``side_write``               18         bmc3    reset     ``SideWriteSparesRmw``
``word_lock``                16         bmc3    reset     ``SideWriteOwnsLine``, ``DataPassUnlocked``
``fill_s0``                  18         bmc3    reset     ``FillWritesInS0``
``fill_spacing``             unbounded  pdr     reset     ``FillCompletionsSpaced``
``fill_holds``               induction  smtbmc  holds     ``FillHoldsWithinTable``, the snooped hold cut,
                             depth 20                     ``HeldThreadsTakeInTime`` and ``OldHoldStopsPasses``,
                                                          on thread control alone
``evict_one_writer``         14         bmc3    eviction  ``OneWriter``
``evict_lines``              14         bmc3    eviction  ``LineOneWay``, ``MshrOneLine``,
                                                          ``LinePendingOneWay``
``evict_credits``            14         bmc3    eviction  the three credit properties
``evict_dirty``              14         bmc3    eviction  ``DirtyKept``, ``DirtyOnce``
``evict_aged``               16         bmc3    eviction  ``AgedPrefetchAsksGrant``
``prefetch_rules``           14         bmc3    stream    the seven prefetch properties, ``PrefetchNoOutcome``
                                                          to ``PrefetchGivenBack``
``side_room``                14         bmc3    side      the three write-half properties
``prefetch_unit``            induction  smtbmc  unit      ``OfferHasRoom`` to the four ``...GivebackIgnored``
                             depth 4                      and two lemmas, on the prefetcher alone
``reach_early``              9          cover   reset     ``ReachTaken`` 4, ``OrderReached`` 8, ``ReachWake``
                                                          8
``reach_fill``               13         cover   reset     ``ReachRequest`` 9, ``ReachTwoMshrs`` 10,
                                                          ``ReachCompData`` 11, ``WatchExclusive`` 12
``reach_snoop``              13         cover   reset     ``ReachSnoopAnswer`` 12
``reach_ack``                17         cover   reset     ``ReachCompAck`` 16
``evict_reach``              12         cover   eviction  ``EvictWatchedLine`` 5, ``EvictBufferTaken`` 5,
                                                          ``EvictDataLeft`` 7, ``EvictSnoopAnswer`` 7
``evict_refill``             12         cover   eviction  ``EvictFill`` 9, ``EvictRefill`` 9
``evict_aged_reach``         16         cover   eviction  ``AgedPrefetchAsksFull`` 15
``reach_prefetch_pass``      14         cover   stream    ``PrefetchPass`` 9, ``PrefetchDropped`` 9
``reach_prefetch_miss``      14         cover   stream    ``PrefetchMiss`` 9
``reach_prefetch_giveback``  14         cover   stream    ``PrefetchGivenBack`` 9
``side_room_full``           12         cover   side      ``SideTakenFullMainWrite`` 3, ``SideQueueFull`` 5
``reach_prefetch_unit``      13         cover   unit      the give-back and hold cases
``way_read``                 19         bmc3    reset     ``HitWayAsked``, ``HitBankRead``
``evict_way_read``           14         bmc3    eviction  ``HitWayAsked``, ``HitBankRead``
``reach_way_skip``           14         cover   eviction  a hit with another way left unread 2
``arb_core_share``           unbounded  pdr     arbiter   ``ArbCoreLowBounded``, ``ArbCoreShare``, the turn
                                                          bounds and turns kept, the snoop hold-off and the
                                                          yield on snooped sets
``arb_core_quarter``         unbounded  pdr     arbiter   the same without sweeps and prefetches
``reach_arb_low_run``        12         cover   arbiter   ``LowRunReached`` 6, ``SweepLateReached`` 5,
                                                          ``PrefetchLateReached`` 7
``arb_evict_bound``          unbounded  pdr     arbiter   the eviction read's wait, with S1 and S2 following
                                                          the grants
``reach_arb_evict_wait``     12         cover   arbiter   ``EvictWaitReached`` 7
``arb_snoop_lookup``         unbounded  pdr     arbiter   a snoop's lookup within three cycles of its
                                                          transfer and the offered data pass's wait, with the
                                                          snoop table
``arb_snoop_bound``          unbounded  pdr     arbiter   a dirty line's data pass within six cycles of the
                                                          transfer and five of the lookup without the other
                                                          snoop's passes
``arb_snoop_total``          unbounded  pdr     arbiter   a dirty line's data pass within seven cycles of the
                                                          transfer
``reach_arb_snoop_wait``     20         cover   arbiter   ``SnpDataWaitReached`` 8, ``LookupWaitReached`` 9,
                                                          ``DataWaitReached`` 10
===========================  =========  ======  ========  ====================================================

The proofs from reset at depth 18 thus cover one miss with its fill, a second
busy MSHR, the snoops around them and the first CompAck, and the ``evict_*``
proofs the WriteBack, a snoop answered from the buffer, the data leaving and a
second fill into the set in every order the inputs allow. ``line_one_way``
runs one step deeper than the others, because a planted second copy of a line
appears only at step 18. Cover tasks may narrow the harness, since a cover
found with fewer free inputs is still a run of the full harness. The defines
are ``MKL1_NARROW_TRAFFIC`` (APB idle, the L2 up at once, doubleword accesses
to word 0 of two lines of set 0), ``MKL1_NO_CORE``, ``MKL1_ONE_LOADER``
(thread 0 loads one line), and after a start ``MKL1_QUIET_AFTER_START`` (core
and APB idle), ``MKL1_CORE_AFTER_START`` (APB idle) and
``MKL1_NO_SNOOP_AFTER_START``. Only ``reach_early`` and ``side_room_full`` run
the full harness. The drop covers let the core run, because a pass is dropped
only for what its offer could not see.

Properties
~~~~~~~~~~

=========================  ===================================================================================
property                     statement
=========================  ===================================================================================
``LineOneWay``             no two valid ways of a set hold the same tag
``LinePendingOneWay``      the line of a valid MSHR is valid in no way of its set but its own
``MshrOneLine``            no two valid MSHRs hold the same line
``HitWayAsked``            every way that a word read hits in S1 was in its S0 read mask
``HitBankRead``            the bank holding a hit way's word, placed as the data array places words, was
                           requested in S0. Both fail at step 2 on a copy with way 1 dropped from the mask or
                           from the bank enables
``CreditsOutKept``         outbound: the block's credits plus the message on the wire equal credits returned
                           less messages received
``CreditsInKept``          inbound: home credits plus the credit pulse equal the receiver's granted count
``CreditsInLimit``         each granted count within its free entries, those within capacity (4, 4 beats, 4)
``OutcomeOnTime``          an outcome exactly three cycles after each taken request, for its thread, and at no
                           other time
``OutcomeOrder``           after a park, or a replay not itself bound by this rule, every request of its
                           thread taken since the stopped one replays, one taken in that cycle included
``DoomOnlyBound``          the pipeline dooms only a request that ``OutcomeOrder`` binds
``OneWriter``              a valid way holding the watched line means the home granted it, and E or M there
                           that it granted E or M
``DirtyKept``              a dirty copy of the watched line here (M without a WriteClean copy, or data a
                           buffer or snoop owes) ends only at its last data beat to the L2 or a tag parity
                           error
``DirtyOnce``              no two write-back buffers hold the line's data for a WriteBack, and none while a
                           way holds it in M without the evicting mark
``SideWriteSparesRmw``     no side write goes to the word and way that an aligned SC or AMO in S1 or S2 has
                           read, unless that pass replays or parks
``SideWriteOwnsLine``      a drain or write half writes only a way holding its line in E or M that cycle
                           (scrubs excepted)
``DataPassUnlocked``       a snoop data pass reads the banks only while no SC or AMO pass of its set is in S1 or
                           S2, other than one that yielded to a read-out, and no unwritten read of the side unit
                           is on its line
``FillWritesInS0``         a fill the pipeline takes writes its line at its set and way in the same cycle
``FillCompletionsSpaced``  fill completions are at least three cycles apart
``FillHoldsWithinTable``   the live fill holds never exceed the table
``HeldThreadsTakeInTime``  every thread named to S0 as held is waited for by a hold younger than
                           ``SnoopedHoldTakeCycles``
``OldHoldStopsPasses``     no thread is named to S0 as held while a hold whose line a snoop waited for in the
                           cycle before is that old or older
``SnoopDataInTime``        a snoop whose line no hold had since its transfer and whose lookup asked for a data
                           pass has it in S0 within six cycles of the transfer and five of the lookup, without
                           the other entry's passes and cycles in which a lock of its line holds it (simulation
                           only)
``SideNoPushFull``         the write-half queue is never pushed while full, even in a cycle that pops it
``SideRoomKept``           queued write halves, pushes in flight and the registered ready never exceed the
                           depth (Marikina-L1D architecture, Write-half room)
``SideMainWriteCounted``   a write half from S2 comes only from a pass the room count held
``ScHoldKept``             a fill hold on a parked SC's line lasts until the SC is back in S2, completes, or
                           16 cycles pass (simulation only)
``PrefetchNoOutcome``      a MainPrefetch pass gives no core outcome
``PrefetchCounted``        every MainPrefetch pass is counted as sent or dropped
``ReservedWayNamed``       a reserved way is named by the miss that reserved it
``QuiescedPrefetchIdle``   a thread reads quiesced only with no prefetch pass in S0 to S2
``HwMissHasRoom``          a hardware miss enters the miss queue only with ``MqMinFreeEntries`` free and
                           ``prefetch_min_free`` MSHRs spare, as registered the cycle before
``LastEntryLeft``          a hardware miss or ownership request never takes one of the thread's last
                           ``MqMinFreeEntries - 1`` entries
``PrefetchGivenBack``      S2 gives back exactly a MainPrefetch pass dropped for room alone, with the thread
                           and line taken two cycles before
``AgedPrefetchAsksGrant``  a prefetch queued ``PrefetchAge`` cycles, not waiting for a buffer, asks for a
                           grant whatever the room
``OfferHasRoom``           the prefetcher offers only while the rooms of the cycle before, less the takes of
                           the three cycles before, meet both limits
``UnitMatchesModel``       the prefetcher's offer, candidate and idle threads equal the stream table model's
                           each cycle
``GivebackLineKept``       after a give-back that lowers its count, the thread's offers in that page are the
                           line given back until it is taken or the watch ends
``GivebackLineOffered``    while that watch is open, the line is offered whenever the model offers it
``...GivebackIgnored``     ``Disabled``, ``Renewed``, ``Cancelled``, ``ZeroCount``: after a give-back ignored
                           for that reason, offers and idle flag equal the model's
=========================  ===================================================================================

A way whose stored tag fails parity never hits (Marikina-L1D interface,
Errors), so ``LineOneWay``, ``LinePendingOneWay`` and ``OneWriter`` count it
as holding no line, except a way named by an MSHR in SM_A or waiting for its
fill, which keeps the MSHR's line. The room properties rebuild the rooms from
the miss queue entries and MSHRs as Marikina-L1D unit interfaces, Miss queues
and MSHRs, defines the registers, without reading ``mq_free`` or
``mshr_spare``. ``PrefetchGivenBack`` takes the other drop reasons from the
lookup results S2 hands its decision, and in simulation is two assertions, one
through ``$past``. The four rules that the pipeline protocol model needed are
``ScHoldKept``, ``SideWriteSparesRmw``, ``SideWriteOwnsLine`` with
``DataPassUnlocked``, and ``FillWritesInS0``.

Prefetcher unit alone
~~~~~~~~~~~~~~~~~~~~~

``formal/mkl1_formal_prefetch_unit.sv`` runs ``mkl1_prefetch`` with two
threads, two MSHRs and queues of four entries, free within the port rules of
Marikina-L1D unit interfaces, Prefetcher. Its model of the stream table keeps
entries, candidate registers, round robin pointers, take records and room
holds. ``prefetch_unit`` proves every property by k-induction of depth 4 with
two lemmas. ``ModelTracksUnit``, the only check that reads the unit's
registers, states that they hold the model's state, so a change of those
registers needs it changed. ``ModelConsistent`` states the model's own
invariants and its agreement with the port history.

Every property of ``prefetch_rules``, ``evict_aged``, ``side_room``,
``word_lock`` and ``prefetch_unit``, and ``LineOneWay``, was seen to fail on a
copy of ``rtl/`` with one line changed, a deliberate test bug never in the
design (for example ``giveback_o`` stuck at zero, an aged prefetch taken out
of the ownership candidates, the arbiter ignoring the write-half room or the
word locks, or a candidate filled at confidence 1). The prefetcher faults ran
as bounded checks of one property, 16 deep, without the lemmas, some with only
thread 0 training on two pages (``MKL1_UNIT_NARROW``). ``bmc3`` reports the
failing output and SymbiYosys then stops with an error while writing the
trace, so we name the property from the output number and witness map.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 81 one-line faults, each a deliberate test
bug planted in a copy of ``rtl/`` and never in the design. A row gives its
file and line, whether the line is control or data (46 and 35), the operator,
the old and new text, the test that must catch it and its CI mark.
``dv/mutants/draw.py`` draws lines with ``shuf`` from a fixed random source
and picks each fault from a fixed list of operators. The table is committed
before its rows run, a row leaves only when its mutant does not build or its
line is gone, and a later draw only adds rows. A row whose line has moved goes
to the nearest line with its old text. The runner plants it there and prints
the move, and ``make mutants-relocate`` (``draw.py --relocate``) writes the
new line into the table, or names the row when its text is gone or two lines
with it are equally near.

Rows 1 to 39 were drawn across every unit but the prefetcher, its S2 pass,
the prefetched bits and the way prediction, and rows 40 to 52 one draw per
unit in the prefetcher, its S2 pass, the prefetched bits, and the miss queue
and arbiter lines of the room rules (``--changed-since``). Row 52 replaced row 44, whose enum output set to ``'0``
does not build. Rows 53 to 64 were drawn as 8 data and 4 control in the
changed lines of the side unit, the S2 stage, its hazard part and the MSHRs
(``--data``), so the table holds as many of each, and rows 65 to 70 in the
lines of the way prediction (its unit, the register, the counter, the
pipeline's masks). Row 71, added by hand, drops way 1 from the word read's
bank enables and must be killed by a top-level test.

Rows 72 to 77 were added by hand, one for each mend made at the ports, and
each brings back the mended fault in one line of the present RTL. Each names
the top-level test written with its mend:

- row 72, a replay of a doomed pass again dooms the request taken in its
  outcome cycle (``replay_fence``);
- row 73, an AMO.W returns its old value extended as ``sign_extend`` says
  (``amo_word_sign``);
- row 74, victim choice takes a way with an eviction read owed
  (``wb_race_case_a``);
- row 75, an AMO or SC on the set of a waiting eviction read takes the core's
  slot without yielding (``evict_lockout_amo``);
- row 76, an SC right behind an LR of its thread uses the reservation read
  before that LR (``lr_replace_back_to_back``);
- row 77, a word lock of another line of its set sends the lookup of an E line
  to a data pass (``snoop_stress_seed1``).

Their kinds follow the draw script's rule, which puts four of them on control
lines.

Rows 78 to 85 were added the same way for the mends of the snoop bounds, the
misaligned LR and SC and the way disable, all on control lines:

- row 78, an AMO or SC on the set of a snoop before its data pass no longer
  yields (``snoop_dirty_burst_rmw``);
- row 79, the core is not held off after a snoop's transfer, behind a queued
  lookup or after a lookup's S2 (``snoop_burst_minimal``);
- row 80, an LR hold is not cut while a snoop waits for its line
  (``snoop_held_sc_minimal``);
- row 81, a misaligned LR starts an LR hold (``misaligned_lr_snoop_own``);
- row 82, ``ScWritesReservedLine`` takes every write of the SC's thread in
  the SC's S2 for the SC's own (``atomics_seed1``);
- row 83, write-back data that has not started goes ahead of owed snoop data
  (``coherence_links``);
- row 84, a way sweep's write-backs take turns with the victims' for the
  buffers (``way_sweep_victims``), which survives it and is out of the CI set
  (Marikina-L1D known issues);
- row 85, the way sweep passes over no line in use
  (``way_sweep_in_use``).

Rows 86 to 91 were added the same way for the mends of the dirty snoop
bound in bursts, the held-line bound and the dirty way disable under the
threads' victims, three on control and three on data lines:

- row 86, an AMO or SC of a held thread goes ahead on a set with a snoop
  whose line no hold has (``tb_pipe_arb``);
- row 87, the snoop table reports no snooped line as held, so every AMO
  and SC on a snooped set yields (``held_fill_sc``);
- row 88, a fill hold is not cut while a snoop waits for its line
  (``held_fill_amo``);
- row 89, a held thread's AMO or SC is let through one cycle later in the
  hold's life (``held_fill_amo``);
- row 90, the threads' other victims are not held off the write-back
  buffers while the sweep may still queue lines
  (``way_sweep_misses_at_start_seed2``);
- row 91, a store buffer repeats an ownership lookup while its thread's
  miss queue has no room (``way_sweep_victims_before_seed2``).

``make mutants MUTANT_SELECT="86 87 88 89 90 91"`` kills each row. These
faults on data lines survive their tests and are not rows of the table: the snoop table's flag stuck low against ``lrsc_peer_loops`` and
``held_lrsc_limit``, ``SnoopedHoldCycles`` one cycle longer against
``held_fill_amo``, the walk's marks of sets to visit again stuck low against
``way_sweep_misses_at_start_seed2`` and ``way_sweep_misses_before_seed2``,
the deferred sets of a new lap taken empty against
``way_sweep_misses_at_start_seed2``, ``way_sweep_misses_before_seed5`` and
``way_disable_dirty``, the MSHRs'
choice of a victim in the swept way dropped from the mask against
``way_sweep_misses_at_start_seed2`` and ``way_sweep_misses_before_seed2``,
and the room wait stuck high against ``way_sweep_misses_at_start_seed2`` and
``way_sweep_victims_seed2``.

``make mutants`` runs every row, each marked ``yes`` or ``waived``, with
``dv/mutants/run_mutants.sh``, which applies each row to its own copy and runs
its test on the unchanged design and on the copy, ``MUTANT_JOBS`` at a time,
the equivalence proofs first. A row is judged only when its test passes on the
unchanged design. A build error or wall-clock time-out is no kill, and the
testbench's cycle watchdog is. The step fails on a row that survives unwaived
or is not judged, and ``MUTANT_SELECT`` takes a list of rows or ``all``. A row
whose test is ``eqy`` is settled by an eqy proof that the mutated module
equals the design's (``dv/mutants/m<id>.eqy``), and one whose test is ``sby``
by a SymbiYosys property on the mutated copy (``m<id>.sby``,
``m<id>_check.sv``). Only a completed proof counts. The rows below are not
killed by a top-level test, and every other row is killed by the test it
names. The README gives the last result of ``make mutants``.

==================  ==========================================================================================
rows                 fault, and how it is settled
==================  ==========================================================================================
8, 30               the request link's turn also flips without a send, and the MSHRs' pick is fixed-priority.
                    Waived, because both change only the order of requests ready at once, which the interface
                    leaves free with no bound on a request's wait, and would starve a requester only while
                    others stay ready in every credited cycle, which the MSHR and buffer limits end
9                   the fill capture's park flag set in every pass. eqy: the capture takes the flag only with
                    a park, which only a core pass makes
36                  the wake condition of a park with none of the five reasons is false. SymbiYosys, ``pdr``:
                    every parked thread has one of the reasons, so the default arm is never read. The property
                    fails at step 2 on a copy where a park with no reason stays parked
43                  the prefetcher's training store flag resets to one. SymbiYosys, ``pdr``: every read of the
                    flag is qualified by a thread select bit, and then the flag holds the last event's store.
                    The property fails at step 2 on a copy whose flag loads one on every event
60                  without the prefetcher, S2 sends a miss for every MainPrefetch pass. SymbiYosys, ``pdr``,
                    on the formal-build pipeline: no MainPrefetch pass reaches S2 without ``EnablePrefetch``.
                    It fails at step 3 with the prefetcher
12                  thread control's wake-history entries come out of reset valid. Killed by the unit test
                    ``thread_ctrl_reset``, because the reset synchronizer holds the top in reset for two edges
54 to 58, 61 to 63  faults in the side unit's written way and thread, the S2 room and give-back, and the
                    prefetched joins, killed by ``side_write_ways``, ``capture_own_drain``,
                    ``pf_room_pressure_loads`` and ``pf_counts_demand_joins``, written from Marikina-L1D
                    interface for them
82, 83              the old antecedent of ``ScWritesReservedLine`` and write-back data ahead of snoop data,
                    killed by the unit tests ``atomics_seed1`` and ``coherence_links``. The top-level tests
                    ``misaligned_sc_drain`` and ``snoop_dirty_writeback`` pass on both copies at seed 1
==================  ==========================================================================================

Deliberate test bugs
--------------------

``make checker-bugs``, outside CI, shows that the reference checker catches
what it must, running each check with the checker before its order rules
(base, from the repository's history at ``CHECKER_BASE``) and with the present
one. Its 37 hand-made traces are fed straight into the checker
(``dv/unit/ref``, also the unit test ``ref_checker``), and the present checker
refuses or takes each as the test expects. They cover the order rules (thread
1's stores A, B, A, B read back in and out of order, reads of A and then of
the initial value, and partial stores read back past each other, 3 refused and
3 taken), the one point rule with a thread's own buffered byte (2 and 2),
program order (2 and 1), poison replaced by peer writes and clean fills and
poison bits where none reached (2 and 2), LRs that complete with the error
flag before an SC (2 and 2), a reset's base value (1 and 1), the end of a
run (1 and 1), a 32-bit AMO's old value on either half of the word with
``sign_extend`` clear and set (4 and 4), an AMO applied twice (1 refused), an
SC right behind an LR of another line of the set (1 refused), and a WriteClean
after this cache's WriteBack of its line, and one after a new grant (1 and 1).
The base checker takes all ten order and one point traces.

The one-line faults of ``dv/ref/checker_bugs.tsv`` are deliberate test bugs
planted by the mutant runner in a copy of ``rtl/``, never in the design, each
run against one test (``name:seed`` is that test at another seed). Every build
of this set, the unchanged design included, leaves out the design's
assertions, the bound properties and the port assertions (``MKL1_NO_SVA``), so
the checker alone judges the run, with the watchdog kept. A row may carry a
probe that prints a line in each cycle the fault acts. The tsv records which
checkers report errors, and ``make checker-bugs`` fails when a run differs.
Rows 6 to 20 plant faults in the snoop table, pipeline, fill capture, MSHRs,
arbiter and write-back buffers, run against ``order_narrow``,
``order_narrow_conflict``, ``random_peer_1`` and ``random_peer_2``. Rows 11,
13 and 20 are caught by both checkers, and rows 14 and 16 by the present one
only, because their loads mix the captured and the array word, which no single
point of the coherence order gives. The others are caught by neither, and rows
13, 17, 18 and 20 are in Marikina-L1D known issues.

CI
--

``.ci/run`` runs ``make lint elab test coverage mutants formal`` on a clean
clone with an empty ``HOME`` and ends with one line ``N passed, N failed``,
the sum of the summary lines of ``make test``, ``make coverage`` and ``make
formal``. The summary of ``make coverage`` counts its test runs with its
coverage checks, and a known issue that fails counts as failed in both
steps. Every step runs as many jobs as ``nproc`` reports, the runners print
each job's wall-clock and CPU time, and every Verilator build runs with
``MAKEFLAGS`` cleared, because Verilator leaves out ``-j`` under a jobserver.

=================  ===========================================================================================
step                what it runs, and what fails it
=================  ===========================================================================================
``make lint``      Verilator ``-Wall`` and slang on both builds. A warning without a waiver and reason in
                   ``rtl/lint/`` fails it
``make elab``      synthesis's design check on both builds. An unintended latch, combinational loop, undriven
                   or multiply driven net fails it
``make test``      the unit lists, then the top-level list, in the team simulator, the tests of ``TB_FIRST``
                   in ``dv/dv.mk`` first. A failing test not marked ``known-issue`` fails it
``make coverage``  every top-level and unit run in Verilator, longest first. A failing run not marked
                   ``known-issue`` or ``known-issue:verilator``, lines or branches below 90% on either build, an
                   unreached point not in ``dv/tests/coverage_known_misses.txt``, or a listed point reached or
                   unknown fail it
``make mutants``   baselines, mutant runs and equivalence proofs in one pool. An unwaived survivor or a row
                   not judged fails it
``make formal``    every task, those of ``FORMAL_FIRST`` first. A task not ending as its list entry expects
                   fails it
=================  ===========================================================================================

Outside CI, ``make model`` runs the Murphi models of Marikina-L1D protocol (no
error, each run within five minutes), ``make checker-bugs`` the deliberate
test bugs above, and ``make pnr`` synthesis, layout, equivalence of the routed
netlist and ``hit_miss`` on the synthesized netlist started from unknown
values with every control output known after reset. The README gives the
sign-off figures with their make targets.

Cover points
------------

``make coverage`` counts the 4 cover points of thread control in the RTL and
the 143 that the files of ``dv/cover/`` bind into the units, all
``MKL1_COVER`` properties named by label. Each file holds one module,
``mkl1_cover_<unit>``, taking the unit's ports and a few named signals, and a
``bind`` into every instance of the unit. ``dv/cover/mkl1_cover.f`` lists the
files for ``dv/tb/mkl1_tb.f``, so both simulators elaborate them in every
top-level test and not in the unit testbenches.
``dv/tests/coverage_report.py`` writes ``cover_points.txt`` into the coverage
folder with each point's hits and the top-level runs that reached it.

- Verilator merges the points of all passes of a generate loop, so points per
  thread are written out one line each with the thread in the name.
- A point is placed where its collision is decided. A request that finds a
  queue full is seen in S2, where its outcome is made, and a snoop against a
  transient state in the S2 of its lookup pass.
- The reset points look at the reset itself and count it only once the unit
  has run out of reset, because the first reset meets random flops.
- A transfer the home holds back for want of a credit is not seen in the
  block, so on the three links into it the points are the receiver's full
  queue.

The test tables above name the points each test is written for, and test
traffic reaches the others. ``Snp<k>`` stands for the two points ``SnpShared``
and ``SnpUnique`` of a lookup of that kind, and ``<t>`` for the eight points
of threads 0 to 7.

=============================  ===============================================================================
point                            S2 decision (``mkl1_cover_pipe_s2.sv``)
=============================  ===============================================================================
``Snp<k>IsD``                  a snoop lookup while an MSHR of the line is in IS_D and the array misses
``Snp<k>ImD``                  the same in IM_D
``Snp<k>SmA``                  a snoop lookup of a line in S under an upgrade in SM_A
``Snp<k>WbA``                  a snoop lookup while a write-back buffer holds the line for its WriteBack
``Snp<k>WcA``                  a snoop lookup while a buffer holds a copy for its WriteClean
``Snp<k>Reserved``             a snoop lookup of a line still valid in a way a fill reserved, a dirty victim
                               before its eviction read
``Snp<k>Evicting``             a snoop lookup of a line with the evicting mark
``Snp<k>CleanPending``         a snoop lookup of a line with the clean-pending mark
``SnpUniqueBeforeInstall``     a SnpUnique lookup finds both beats of its line's fill collected and not
                               installed (known miss)
``SnpUniqueOnFillHold``        a SnpUnique lookup finds its line in E or S held by the threads its fill woke
``ParkMissJoin``               a core request parks on a miss that joins the miss of its line
``ParkMissUpgrade``            a core request parks on an upgrade of its line from S
``ParkMissNewLine``            a core request parks on a miss that reserves a victim way
``ParkStoreBufferFull``        a store parks because its store buffer is full
``ParkDrainFence``             a FENCE parks until its store buffer drains
``ParkDrainAtomic``            an LR, SC or AMO parks until its store buffer drains
``ParkDrainCbo``               a CBO parks until its store buffer drains
``ParkMaintBusy``              a FENCE or CBO parks while its thread's CBO is in the maintenance engine
``ParkConfigStop``             a core request parks because the registers park its thread
``ReplayDoomed``               a request replays behind an older one of its thread that parked or replayed
``ReplayConflict``             a request replays because the pass ahead changed what its S1 read
``ReplayTagParity``            a request replays after dropping a line whose tag fails parity
``ReplayLocked``               a load, LR, SC or AMO replays on a word locked by a read-modify-write
``ReplayEvictingStore``        a store replays on a line with the evicting mark
``ReplayEvictingRmw``          an SC or AMO replays on a line with the evicting mark
``ReplayNoVictim``             a demand miss replays because every way it may allocate is excluded
``WokenLoadLineGone``          a woken load completes from its fill capture after its line left
``MqDemandBusyThread<t>``      a demand miss of thread t finds the thread's demand entry taken (known misses)
``MqOwnFullThread<t>``         a store of thread t that needs ownership finds no room in its miss queue
``MqPrefetchFullThread<t>``    a prefetch of thread t that misses finds no room
``PrefetchFewMshrs``           a prefetch that misses finds fewer free MSHRs than it may take
``OwnLookupQueueFull``         a store buffer ownership lookup finds its thread's queue full
``OwnLookupNoThreadRoom``      an ownership lookup held back for its thread's last two entries while a
                               prefetch fits
``CorePrefetchDropped``        a core prefetch is dropped in S2
``PfDropPresent``              a MainPrefetch pass finds its line present
``PfDropInFlight``             a MainPrefetch pass joins a miss of its line in flight
``PfDropConflict``             a MainPrefetch pass conflicts with a pass ahead
``PfDropTagParity``            a pass that nothing ahead drops reads a bad tag
``PfDropEvicting``             a pass that no miss, hazard or tag error drops finds its line evicting
``PfDropNoVictim``             a pass that misses finds no way it may take
``PfDropMshrRoom``             a pass with nothing else against it lacks MSHR room
``PfDropThreadRoom``           such a pass has MSHR room and lacks thread room
``PfGiveback``                 S2 gives a pass's line back
``ErrDataCorrectedCore``       a core read finds a single-bit data error
``ErrDataUncorrectableCore``   a core read finds a double-bit error
``ErrDataCorrectedSnoop``      a snoop data read finds a single-bit error
``ErrDataUncorrectableSnoop``  a snoop data read finds a double-bit error
``ErrDataCorrectedEvict``      an eviction read finds a single-bit error
``ErrDataUncorrectableEvict``  an eviction read finds a double-bit error
``ErrTagCleanCore``            a core lookup drops a clean line with a bad tag
``ErrTagDirtyCore``            a core lookup drops a dirty line with a bad tag
``ErrTagCleanSnoop``           a missing snoop lookup drops a clean line with a bad tag
``ErrTagDirtySnoop``           a missing snoop lookup drops a dirty line with a bad tag
``ErrTagRewrite``              a bad tag under SM_A is reported and its rewrite registered
``ErrPoisonInFill``            a fill brings poisoned words
=============================  ===============================================================================

===================================  ===========  ============================================================
point                                unit         condition
===================================  ===========  ============================================================
``WriteQueueFullDrainWaits``         arbiter      a partial drain waits for write-half room
``WriteQueueFullScrubWaits``         arbiter      a scrub waits for write-half room
``CoreReadyLowForRoom``              arbiter      the core's ready falls only for write-half room
``ScrubQueueFullWordDropped``        side unit    a scrub is asked while the scrub queue is full
``WayReadSmA``                       way predict  a way under an SM_A MSHR is read without a partial tag match
``WayReadRewrite``                   way predict  the way of a pending tag rewrite is read without a match
``WayReadFillAhead``                 way predict  an invalid way is read since a fill in S1 or S2 validates it
``WayReadBadCopy``                   way predict  a way is read because its copy entry has bad parity
``WordReadNoBank``                   way predict  a word read with the prediction on reads no bank
``PartialTagAlias``                  way predict  more than one way of the set matches the partial tag
``ErrDataCorrectedSideRead``         side unit    a partial drain's read half finds a single-bit error
``ErrDataUncorrectableSideRead``     side unit    a partial drain's read half finds a double-bit error
``WriteQueueFullMainWriteInFlight``  side unit    every entry queued or on its way, an AMO or SC pass among
                                                  the pushes
``FillIntoDisabledWay``              pipeline     a fill installs into a way whose disable has begun
``LrHoldsFullNewLr``                 thread ctrl  an LR completes while every thread holds an LR hold
``FillHoldsAtLimit``                 thread ctrl  a fill hold starts while the room register is clear
``FillHoldTableFull``                thread ctrl  every fill hold entry is in use
``OwnershipFillHold``                thread ctrl  a fill hold starts for store ownership alone
``LrHoldEveryThread``                thread ctrl  every thread holds an LR hold
``LoadStoreOneFill``                 miss queues  one fill wakes a demand miss and grants another thread
                                                  ownership
``PrefetchAgedGrant``                miss queues  a prefetch granted as an ownership request once fully aged
``JoinedClassOwn``                   miss queues  a waiting primary takes the class of a joining store
``JoinedClassDemand``                miss queues  a waiting primary takes the class of a joining demand miss
``PrefetchHeldForMshrRoom``          miss queues  a prefetch waits for MSHR room with nothing else to grant
``MshrFullAllocWaits``               MSHRs        every MSHR is valid while an entry asks for one
``MshrStoreJoinsRead``               MSHRs        a store, SC or AMO miss joins an MSHR in IS_D
``FillBuffersFull``                  fill, evict  both fill buffers hold data while a read MSHR waits for data
``WbbFullVictimWaits``               fill, evict  every write-back buffer is busy while a dirty victim waits
``WbbFullSweepWaits``                fill, evict  every buffer is busy while a sweep or maintenance write-back
                                                  waits
``ResetMidFill``                     fill, evict  a reset while the fill buffers hold data
``ResetMidEviction``                 fill, evict  a reset while a write-back buffer is busy
``SnoopTableFull``                   snoop table  every snoop entry busy, so no snoop credit is out
``SnoopTakesWbbData``                snoop table  a snoop answered from a write-back buffer
``SnoopAfterWbAck``                  snoop table  a snoop finds its line only in a buffer no longer able to
                                                  give data
``ResetMidSnoop``                    snoop table  a reset while a snoop entry is busy
``ReqCreditsOut``                    L2 links     a request waits with no credit
``RspCreditsOut``                    L2 links     a response or CompAck waits with no credit
``DatCreditsOut``                    L2 links     a data beat waits with no credit
``RspInNoCredit``                    L2 links     the response queue is full, so the L2 has no response credit
``DatInNoCredit``                    L2 links     the fill buffers are full, so the L2 has no data credit
``BlockActiveFirst``                 L2 links     ``l1_active_o`` high while ``l2_active_i`` is low
``L2ActiveFirst``                    L2 links     ``l2_active_i`` high while ``l1_active_o`` is low
``LinkUpRequestWaits``               L2 links     the links come up with a request waiting
``SweepMeetsReservedWay``            reconfig     the disable sweep reads an entry reserved for a fill
``SweepPassesOverUsedLine``          reconfig     the disable sweep passes over a line in use, to sweep it
                                                  in its second lap
``SweepPassesOverEarly``             reconfig     it does so while fewer than two lines wait for buffers
``SweepSecondLapIssues``             reconfig     the second lap issues a pass
``RetireRefused``                    reconfig     a way retirement is refused
``RetireRefusedBusy``                reconfig     refused while a disable or maintenance is busy
``RetireRefusedWayOff``              reconfig     refused because its way is disabled
``RetireRefusedLastWay``             reconfig     refused because its way is the last enabled
``FillWithheldForHolds``             top          a fill waits for free fill hold entries
``RsvLostToSnoop``                   top          a SnpUnique removes a line a thread holds a reservation on
``ScAfterRsvLostToSnoop``            top          an SC completes after a SnpUnique took its reservation and
                                                  another thread had an access
``PfCandidateAtPageEnd``             prefetcher   a candidate is the last line of its page in its stride's
                                                  direction
``PfStreamReplaced``                 prefetcher   a training event replaces a valid stream
``PfCandidateSpent``                 prefetcher   a stride match spends a waiting candidate
``PfHeldForThreadRoom``              prefetcher   an offer is held for thread room alone
``PfHeldForMshrRoom``                prefetcher   an offer is held for MSHR room
``PfGivebackApplied``                prefetcher   a give-back is applied to its entry
``PfUsefulPrefetch``                 prefetch S2  S2 counts a prefetch useful
``PfLatePrefetch``                   prefetch S2  S2 counts a prefetch late
``DrainCancelQueued``                directed     a queued write half is cancelled because its line left
``CleanSupersededByWalker``          directed     a walker's clean completes while another walker buffer holds
                                                  a WriteClean of the line
``SharedLookupWaitRmw``              directed     a SnpShared lookup of an E line asks for a data pass
``SnoopBehindFill``                  directed     a snoop in S2 takes the state a fill of its line wrote one
                                                  cycle ahead (known miss)
===================================  ===========  ============================================================


