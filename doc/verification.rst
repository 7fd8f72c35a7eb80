Marikina-L1D verification
=========================

We verify the cache at its ports against one transaction-level reference
model, the coherence-order memory checker, which takes its rules from
Marikina-L1D interface. Directed and random top-level tests drive
the block through behavioural models of the core's thread pipeline, the L2
home agent and a peer L1. The hardest units also have testbenches of their
own. SymbiYosys proves block properties on a small build, the Murphi models of
Marikina-L1D protocol check the protocol, and one-line faults planted in
copies of the design show that the tests can fail.

Environment
-----------

The top-level testbench (``dv/tb/mkl1_tb.sv``) instantiates ``mkl1_top`` with
the parameters of the full or the minimal build and steps its models once a
cycle. Inputs change after the rising edge and outputs are sampled before it.
A test is a program of requests per thread, peer operations and APB
transfers, chosen with ``+test``.

Models
~~~~~~

- The thread pipeline model keeps each thread's requests in program order and
  offers at most one request a cycle, in round robin over the threads that may
  issue. ``+issue_pct`` throttles the offers. After a park or replay outcome it
  rewinds the thread to the stopped request, and it expects every younger
  request of that thread already taken to replay too. A parked thread offers
  nothing until its wake, and a woken request other than an SC may be held
  back by ``+wake_delay``. A woken SC goes ahead of the round robin, unless
  the core is throttled, so that the block takes it within 12 cycles of its
  wake.
- The L2 home model keeps memory, a directory of this cache and the peer, and
  one transaction per line. It answers after ``+l2_latency`` cycles (30 by
  default), snoops the other cache as the directory requires, drops the data
  of a WriteBack or WriteClean from a cache that no longer owns the line, and
  follows the credit and activity rules of Marikina-L1D interface, L2 links.
  Knobs set the credits it gives (``+req_credits``, ``+l1_rsp_credits``,
  ``+l1_dat_credits``), hold back credit returns (``+stall_pct``), skip send
  slots (``+link_gap_pct``) and poison CompData words (``+poison_pct``).
- The peer L1 reads, writes whole or partial words, and evicts. Its requests
  go through the home, which snoops this cache for them. A test schedules
  peer operations itself, and ``+peer_pct`` adds random ones on the lines this
  cache has used. A test may also have the home order a peer request just
  ahead of one of this cache's reads or upgrades of the same line. The home
  then snoops this cache for it even when its directory holds no copy here,
  unless ``+home_exact`` is given or the test sets it, in which case it
  snoops only as the directory requires. A test can also hold back the
  home's grants and the WbAck of a chosen line.
- The APB driver runs each test's register program alongside the traffic.

At the end of a run every thread issues a FENCE, the links are left to settle
for 64 quiet cycles, and the home then pulls every line of this cache back
with ReadUnique, so that the final value of every word is at the home or in
the peer.

Checks
~~~~~~

Every top-level run carries these checks:

- the coherence-order memory checker on every load, LR, SC and AMO result,
  every peer read, every CompData beat and every word of WriteBack, WriteClean
  and snoop data, and on the final value of every word
- the thread pipeline model's own checks: an outcome exactly three cycles
  after each taken request and for its thread, completion in program order,
  a replay for every younger request behind a park or replay, and a wake only
  for a parked thread
- the port assertions of ``dv/tb/mkl1_port_sva.sv``: known values on every
  control output, quiet links and credits while either side is inactive,
  every send on a held credit, credit counts within their limits, the outcome
  timing, wakes only for parked threads, and single writer in the home's
  directory
- the block properties of ``formal/mkl1_props.sv`` as concurrent assertions
  (see Formal) and the design's own assertions
- the SC re-issue watch, which fails a run in which the block takes an SC
  woken by its own upgrade more than 12 cycles after the wake, unless the
  test throttles the core
- the counts that a directed test requires of its case (see Tests)

Reference checker
~~~~~~~~~~~~~~~~~

The checker (``dv/ref/mkl1_ref_pkg.sv``) keeps, for every word that a test
touches, the writes that may still be read, a partial coherence order between
them and the window of cycles in which each became visible. Every read must be
explained by these writes under the rules below.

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
       write to the byte
   * - one point
     - an aligned read whose bytes cannot all come from one point of the
       coherence order, so a single-copy atomic read never mixes a newer
       write on one byte with an older one on another (a byte that the load
       may have taken from its own store buffer is exempt)
   * - lower bound
     - a read of a write older than every write that the reader's last read of
       that byte may have returned
   * - atomicity
     - a write of another source between an AMO's or SC's read and its write
   * - poison
     - the error flag on a read while no poison may stand in this cache's copy
       of the word, a poison bit on link data for a word that no poison
       reached, and data without the error flag from a word whose fill carried
       poison and that no later full-word write can have replaced

A byte matched by several writes keeps all of them as candidates. The one
point rule narrows each byte's candidates against the other bytes of the read,
and a byte left with one candidate is picked. A byte with several still
orders the writes before all of them ahead of the read and the writes after
all of them behind it. The end-of-test line of every run prints how many
reads were checked and how many bytes stayed ambiguous. A run that accesses
memory and checks no read fails.

Poison is followed per copy of the word. This cache's copy may hold poison
from a fill whose word carries the poison bit, or from a planted error, until a
clean fill or a later full-word write replaces it. The home's copy follows the
last poison bit on either data link. The peer model has no error flag, so a
peer read of a word whose home copy may be poisoned is counted and not
checked.

An SC must succeed when nothing the ports show could have cleared its
reservation. Tests that run sweeps or maintenance through APB turn this off,
because those clear reservations without a trace at the ports. An LR that
completes with the error flag sets no reservation and leaves the thread's
reservation as it was, on its own line or on another.

Backdoors
~~~~~~~~~

The error tests plant bit errors through ``dv/tb/mkl1_tb_backdoor.sv``, which
reads and writes the behavioural array of the RAM wrapper in every data bank
and tag RAM after the falling clock edge. It changes no port or behaviour of
the design. A test finds a stored word by its value, which must occur once in
the banks of its word group, and takes its way from the bank (word i of a group
for way v lives in bank (i + v) mod ways), which that way's tag must confirm.
A single-bit error changes nothing the checker expects. A double-bit error is
told to the checker as poison of the word, and a tag error on a dirty line as
the loss of the line. ``dv/tests/mkl1_tag_flip.sv`` flips a tag parity bit for
``parity_owned`` in the same way.

The cover points of ``dv/cover/mkl1_cover_reach.sv`` also record the set or
line at which each was reached. The ``reach_*`` tests read these records only
to tell whether a round reached its case.

Builds and seeds
~~~~~~~~~~~~~~~~

Every top-level test runs on the full build unless its list entry carries
``+build=minimal``. The testbench starts every flop of the design from a random
value, in the simulator and in Verilator, so each run also checks that nothing
relies on an initial value. Every seed is fixed in ``dv/tests/top.list``, and
``+trace`` prints every port event of a run.

How a test fails
~~~~~~~~~~~~~~~~

A model or checker that finds a fault logs an error, and the run then ends
with ``FAIL`` and a non-zero exit. An assertion prints its error in the log,
which the test runner takes as a failure. The cycle watchdog stops a run that
passes ``+max_cycles`` (200,000 by default), that completes no request for
20,000 cycles, or whose final drain does not finish. The runner also fails a
test after ``TEST_TIMEOUT`` seconds. A test listed as ``known-issue`` that
fails is named and counted without failing the run, and one that passes is
reported so that its entry gets updated.

Tests
-----

``make test`` runs the unit lists ``dv/unit/*/tests.list`` and the top-level
list ``dv/tests/top.list`` in both simulators. The tables below give every
top-level test by feature. A test whose entry names another ``+test`` runs
that program with other plusargs, and a name ending in ``_minimal`` runs on
the minimal build. The cover points column names the points of the Cover
points section that a test is written to reach, and a dash means that it aims
at none of them. A count required of a test is the least number of times its
case must occur for the run to pass.

Accesses and ordering
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points
   * - ``hit_miss``, ``hit_miss_minimal``
     - loads and stores of every thread that miss and then hit
     - –
   * - ``forward``
     - sub-word stores followed at once by overlapping loads of the same
       thread on lines that miss, so the data comes from the store buffer
     - –
   * - ``fence``
     - message passing: data, FENCE and flag by one thread, the other threads
       polling the flag and then reading the data
     - –
   * - ``misaligned``
     - misaligned loads, LR, SC and AMOs complete with the error flag and no
       effect
     - –
   * - ``prefetch``
     - prefetches for reading and writing, then accesses to the same lines,
       some held by the peer
     - –
   * - ``cbo``
     - CBO clean and invalidate on dirty, clean and absent lines, with stores
       of other threads right behind them
     - –
   * - ``order_narrow``, ``order_narrow_conflict``
     - loads and stores of every thread and the peer on a few hot words with
       every data byte 5A or A5, so only the checker's order rules tie a read
       to its write (the second on 20 lines of one set)
     - –
   * - ``order_same_word``
     - bursts of stores from one thread to one word with changing byte masks,
       so drains start while younger stores arrive, with other threads and the
       peer reading and writing the word
     - –
   * - ``dr06_one_line_two_ways``
     - DR-6: two threads miss on one line in consecutive cycles, and the line
       is read once and held in one way
     - –
   * - ``r3_02_masks_one_line_two_ways``
     - R3-2: two threads with disjoint partition masks miss on one absent line
       0 to 4 cycles apart. The line is read once with never two reads
       outstanding, and a store of one thread is seen by the other
       (required 20 misses of both, 4 one cycle and 4 two cycles behind)
     - –

Misses, coherence and snoops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points
   * - ``dirty_evict``, ``dirty_evict_minimal``
     - more dirty lines than ways in one set, so dirty victims are written
       back and read again
     - –
   * - ``snoop_states``, ``snoop_states_minimal``
     - peer reads and writes against lines held in I, S, E and M
     - –
   * - ``dr01_drain_readout``
     - DR-1: full-word drains of owned entries while the line is read out by
       an eviction or a snoop
     - –
   * - ``dr08_upgrade_loses_copy``
     - DR-8: an upgrade from S loses its copy to a peer write before its Comp
     - –
   * - ``dr09_store_after_writeclean``
     - DR-9: a store behind a WriteClean, with a peer read of the line in
       between and the request link slowed
     - –
   * - ``rv2_case2_writeclean_snoop``
     - R2-2: the same with one request credit and 40% of credit returns held
       back a cycle
     - –
   * - ``writeclean_twice``
     - two WriteCleans of a line in flight with a store between them and a
       peer read swept across the two WbAcks. The first WbAck must leave the
       line dirty and a snoop between them gets dirty data
     - –
   * - ``dr12_snoop_burst``
     - DR-12: four snoops in a row, the first three to dirty lines
     - –
   * - ``rv2_case1_evicting_store``
     - R2-1: stores to a line marked evicting while every write-back buffer is
       busy
     - –
   * - ``rv2_case3_upgrade_invalidate``
     - R2-3: a store upgrades an S line while a CBO invalidates it
     - –
   * - ``rv2_case5_merged_park``
     - R2-5: eight threads park on one line, and the peer asks for it right
       after the fill while other snoops keep the pipeline busy
     - –
   * - ``credit_starve``
     - random traffic with one credit on each link toward the L2, half the
       credit returns held back a cycle and 30% of the home's send slots
       skipped
     - –

Atomics
~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points
   * - ``amo``, ``amo_minimal``, ``rule_word_lock``
     - every AMO function at both sizes from every thread on shared words,
       with peer writes mixed in (the third at seed 2)
     - –
   * - ``lrsc_loop``, ``rv2_case4_lrsc_livelock``
     - constrained LR/SC increment loops of every thread on one word while the
       peer reads and writes the line, and every thread finishes its count
       (R2-4 at seed 2)
     - –
   * - ``lrsc_peer_loops``, ``lrsc_peer_loops_minimal``
     - LR/SC loops of every thread on a line of its own against the peer's
       loop over the same lines. No line sees more than three SCs fail in a
       row across both caches (required 24 SCs of this cache lost to a
       SnpUnique and 24 peer SCs done)
     - –
   * - ``dr07_sc_clears_reservation``
     - DR-7: the SC of one thread makes the SC of another on the same line
       fail
     - –
   * - ``lr_write_clears``
     - a reservation is cleared by another thread's AMO or store to the line
     - –
   * - ``lr_removal_clears``
     - the same, and by a CBO invalidate of the line and by its eviction
     - –
   * - ``removal_refill``
     - LR, a CBO invalidate of the line by another thread, a load that brings
       the line back, then the SC, which must fail
     - –
   * - ``dr10_rmw_lock``
     - DR-10: sub-word stores and loads of every thread in one word group,
       with peer reads of dirty lines
     - –
   * - ``rmw_back_to_back``
     - one thread sends AMOs and SCs to one word in consecutive cycles, and
       every result follows program order
     - –

Registers, reconfiguration and maintenance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points
   * - ``reg_reset``, ``reg_reset_minimal``
     - reset values, read-back of every writable field, read-only and
       unmapped addresses, with the first read set up in the first cycle
       after the internal reset ends
     - –
   * - ``reg_counters``
     - counters against the port events: accesses, parks, wakes and replays
       exactly, hits and misses within what the ports show, nothing counted
       while disabled
     - –
   * - ``way_refuse_last``
     - ways 0 to 6 disabled one by one under traffic, the last enabled way
       refused, a command refused while a disable is busy, and the refused bit
       cleared by writing 1
     - –
   * - ``way_disable_inflight``
     - DR-11: a way disabled while fills of threads that may allocate only in
       it are open. The fills complete, the sweep removes the lines, and the
       threads then allocate elsewhere
     - –
   * - ``dr04_sweep_progress``
     - DR-4: ways disabled and enabled again while every thread streams over
       dirty lines in every way
     - –
   * - ``dr11_empty_partition``
     - the same, with thread 0's mask left with no enabled way
     - –
   * - ``part_alloc``
     - thread 0 allocates only in way 0 and the others only in ways 1 to 7,
       and their lines never evict each other
     - –
   * - ``thread_park``
     - threads 2 and 5 held through ``THREAD_PARK`` while every thread runs.
       They report quiesced with their stores visible, get no wake and
       complete nothing until released
     - –
   * - ``maint_directed``
     - clean, invalidate and flush by set and way and by address on dirty
       lines of known sets and ways, checked at the links and by reloading
     - –
   * - ``maint_random``
     - random traffic while clean, invalidate and flush by set and way, by
       address and of the whole cache run back to back
     - –

Reset
~~~~~

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points
   * - ``reset_mid_traffic``, ``reset_mid_traffic_minimal``
     - requests from the first cycle after reset, then resets at cycles 1,500
       and 4,000 with the peer running
     - –
   * - ``reset_first_access``
     - ``hit_miss`` with a three-cycle reset at cycle 60 and requests offered
       from the first cycle after it
     - –
   * - ``rv2_case6_reset_links``
     - R2-6: eight-cycle resets of this cache at cycles 1,200 and 2,600 while
       the home keeps running, so the links go down and up with traffic open
     - –
   * - ``reg_reset_mid``
     - a reset in mid-traffic, then a register read in the first cycle after
       it and every register back at its reset value
     - –

A request without a complete outcome when the reset hits is issued again
after it. The checker restarts the history of a line with traffic less than
256 cycles before the reset, because the block may lose writes that the links
already showed. A byte of such a line that no write open to the read can
explain holds the value that the reset left, and that value becomes the
byte's oldest write. This includes a byte whose value a buffered store
happens to repeat, once the read's other bytes rule that store out.
``err_reset`` covers a reset with errors logged.

Error path
~~~~~~~~~~

The error tests take their expected registers, link words and outcomes from
Marikina-L1D interface, Errors. Each counts the case it was written for and
fails when the count falls short. They run on the full build unless the name
says minimal, where a flipped data bit is data and the test expects the
flipped value at the ports.

.. list-table::
   :header-rows: 1

   * - test
     - what is planted and checked
     - cover points
   * - ``err_correct_core``
     - single-bit errors in data and check bits read by a load, an LR, an AMO
       and an SC that merges over the word: corrected result, scrub within 64
       cycles, counts, status, log and ``irq_o``
     - –
   * - ``err_correct_link``
     - single-bit errors read by SnpShared, SnpUnique and an eviction: the
       corrected word on the link, the report, and the scrub after SnpShared
     - –
   * - ``err_scrub_race``
     - DR-2: a store of another thread leads or trails a corrected load by -8
       to +5 cycles. The word ends with the store and a good check code, and
       some round must drain the store between the corrected read and the
       scrub and some round scrub first
     - –
   * - ``err_uncorrectable_core``
     - double-bit errors read by a load, an LR, an AMO and an SC: error flag,
       the word still uncorrectable on the next read, report and interrupt
     - –
   * - ``err_uncorrectable_link``
     - double-bit errors read by SnpShared and by an eviction: poison on the
       word alone, report and interrupt
     - –
   * - ``err_tag_parity``, ``err_tag_parity_minimal``
     - a tag bit and the parity bit of clean lines, a tag bit of a dirty line,
       and a clean line found by a SnpUnique lookup: the line fetched again or
       lost, the snoop answers, and the report (none in the minimal build)
     - –
   * - ``err_tag_upgrade``, ``err_tag_upgrade_minimal``
     - R2-3: a tag error on a line in SM_A. The tag is rewritten from the
       MSHR, the line is not read again and the store is seen after FENCE
     - –
   * - ``err_tag_busy``, ``err_tag_busy_minimal``
     - a tag error on a line in SM_A while every other thread streams hits
       with a slow L2. The loads of the line hit with the right data and the
       tag is rewritten. Then tag errors found by back-to-back lookups on a
       clean and a dirty line, and on a line in SM_A and a clean line
     - –
   * - ``err_tag_two_upgrades``, ``err_tag_two_upgrades_minimal``
     - two lines in SM_A in different sets get tag errors found by
       back-to-back lookups. Both tags are rewritten, neither line is read
       again, both stores are kept and two errors of kind 3 are reported
     - –
   * - ``tag_parity_queued_upgrade``
     - a store's upgrade of a line in S waits in its miss queue behind 16
       MSHRs held by the home, a tag error is planted in the line's way,
       another thread loads the line and two threads then miss on new lines
       of its set. After a FENCE, and after a flush of the whole cache, the
       store must be seen. 24 rounds sweep the gap before the misses, the
       way, the parity bit, the release spacing and the stores queued ahead
       of the upgrade. All 24 reach the window (the line's request goes out
       after the load and both misses), none with a line of the set filled
       before that request. Before the fix of the tag parity drop the store
       was lost in the 18 rounds that send the line as a ReadUnique
       (``SideWriteOwnsLine`` failed first, at cycle 642). It passes in both
       simulators since
     - –
   * - ``err_retire``
     - threshold 4 written with a low-byte strobe and four corrected errors in
       clean lines of way 6 while every thread runs and the peer snoops. The
       way is retired, its dirty lines are written back, and misses avoid it
       until it is enabled again
     - –
   * - ``err_retire_refused``
     - way 6 reaches its threshold while a disable of way 1, a whole-cache
       clean or its own disable is busy, and as the last enabled way. The
       refused bit is set, nothing else changes, and each case must see a
       report in way 6 while the other operation is busy
     - –
   * - ``err_registers``, ``err_registers_minimal``
     - ``PSTRB`` on the error registers, the log keeping its first error until
       ``ERR_STATUS`` is written, ``irq_o`` masked and unmasked, and every
       error register reading zero in the minimal build
     - –
   * - ``err_poison``
     - loads over lines whose fills carry poison: status, log, counts and the
       error counter, and a write of 1 clearing them
     - –
   * - ``err_poison_hit``
     - every word of every fill poisoned, half of the lines shared with the
       peer. Loads from the array and after a byte store merged into the word
       all carry the error flag
     - –
   * - ``err_code_sweep``
     - all 2,556 double-bit and 72 single-bit errors of one stored word, each
       read by a load, with exact counts
     - –
   * - ``err_random_1``, ``err_random_2``, ``err_random_double``
     - random traffic with the peer and single-bit errors planted blind in the
       busy sets every 4 to 12 cycles, a fifth of them double-bit in the last
     - –
   * - ``err_random_double_peer``
     - the same with random peer writes, failing below two peer writes to
       words that poison reached and two core reads of them after such a write
     - –
   * - ``err_scrub_full``
     - 24 corrected loads in a burst from every thread. Every load returns the
       good word and is reported once, and some words must be left without a
       scrub. Those keep their error until a later load or partial store
       corrects and reports them
     - –
   * - ``err_two_words``, ``err_two_words_minimal``
     - errors in two words of one line read out by SnpShared, SnpUnique and an
       eviction, and by loads. Poison marks exactly the double-bit words, and
       only the first bad word is reported and scrubbed
     - –
   * - ``err_reset``, ``err_reset_minimal``
     - errors found, reported and planted, then a reset under traffic. An APB
       read in the first cycle after it, every error register and the error
       counter read their reset values, and loads of every planted word
       return the home's data without the error flag
     - –
   * - ``parity_owned``
     - a write prefetch brings a line in M, owned stores wait behind a store
       that misses, and a tag parity error drops the line. The stores must be
       visible after the thread's FENCE
     - –

Random traffic
~~~~~~~~~~~~~~

The random program draws each thread's requests from a pool of words with a
given number of lines and sets. Its knobs are the test name and the plusargs
of the list entry.

.. list-table::
   :header-rows: 1

   * - test
     - traffic
     - cover points
   * - ``random_mix_1``, ``random_init``, ``random_mix_minimal``
     - every kind of request on 24 lines in 4 sets (``random_init`` at seed 6)
     - –
   * - ``random_mix_2``
     - the same with the core offering a request in 60% of cycles
     - –
   * - ``random_loads``
     - loads only
     - –
   * - ``random_stores``, ``random_stores_long``
     - stores and loads, the second with 600 requests a thread
     - –
   * - ``random_hot``
     - 4 lines in 2 sets
     - –
   * - ``random_hot_peer``
     - the same with random peer operations in 10% of cycles
     - –
   * - ``random_hot_peer_poison``, ``dr05_poison_merge``
     - ``random_hot`` with 5% of CompData words poisoned (DR-5), the first
       also with the random peer and failing below two peer writes to words
       that poison reached and two core reads of them after such a write
     - –
   * - ``random_peer_1``, ``random_peer_2``, ``random_peer_minimal``
     - peer operations numbering 40% of a thread's requests
       (``random_peer_2`` with an L2 latency of 8)
     - –
   * - ``random_set_conflict``, ``random_set_conflict_minimal``
     - 40 lines in one set
     - –
   * - ``random_long``
     - 600 requests a thread in four phases with the peer
     - –
   * - ``dr02_scrub_drain``
     - DR-2: loads and another thread's drains on one word, traffic only
       (``err_scrub_race`` plants the error)
     - –

Targets
~~~~~~~

Each target test prints its figure and fails when the figure misses the
requirement. Each also has a make target that runs it alone in Verilator and
prints the figure.

.. list-table::
   :header-rows: 1

   * - test
     - what it measures
     - make target
     - cover points
   * - ``perf_hit``
     - the access rate of an all-hit stream of eight threads (70% loads, 30%
       stores, half of them full words, over both word groups) over 3,000
       cycles
     - ``make perf-hit``
     - –
   * - ``perf_miss``
     - the same with 10% of accesses to new lines against a 30-cycle L2
     - ``make perf-miss``
     - –
   * - ``snoop_latency``
     - the response time of peer snoops to clean or absent lines, the first
       data of snoops to dirty lines, and the first data of snoops to held
       lines (at least 100 clean snoops, and every class measured)
     - ``make snoop-latency``
     - –
   * - ``park_progress``
     - the completion of every parked load after its fill under conflicting
       peer snoops
     - ``make park-progress``
     - –
   * - ``way_disable_cost``
     - the disable of a fully dirty way under an all-hit stream of every
       thread, its duration and the access rate kept against the 600 cycles
       before it
     - ``make way-disable`` (seeds 1, 2 and 3), ``make way-disable-pf``
       with the prefetcher on
     - –
   * - ``pf_way_disable_cost``
     - the same disable while every thread loads one word a line along an
       array of its own (strides of +1, +2, -1 and +3 lines) with the
       prefetcher on at distance 4 and allocating in the other ways; at
       least one hardware prefetch a thread must go out during the disable.
       With ``+moved_streams`` the seed deals the strides to the threads
       and moves each stream's start line
     - ``make way-disable-stride`` (seeds 1 to 5, with
       ``+moved_streams``)
     - –
   * - ``dr13_word_group_stores``
     - DR-13: the access rate of an all-hit stream in one word group with
       sub-word stores, a listed limit that the test prints and does not hold
       to the target
     - –
     - –

Corner cases
~~~~~~~~~~~~

Each corner case of the requirements has a test that counts, from the core
and link transfers alone, how often its case happened. The counts are printed
as ``corner:`` lines at the end of the run.

.. list-table::
   :header-rows: 1

   * - corner case
     - test
     - what is counted
     - required
     - cover points
   * - an invalidating snoop between fill data and fill completion
     - ``snoop_fill_race``, ``snoop_fill_race_fast_l2``
     - a SnpUnique to a line after its CompData and before a load parked on
       the line and woken by that fill has completed
     - 4
     - –
   * - a load and a store of two threads merging into one MSHR
     - ``merge``, ``merge_minimal``, ``merge_busy``
     - a load parked on a line and a later store of another thread to it, both
       before the fill, with one read request, and the store's ownership shown
       as that read being ReadUnique or as a CleanUnique after the fill
     - 6 and 6 (``merge_busy``, with four MSHRs busy, 16 and 16)
     - –
   * - a way disabled while a fill targets it
     - ``way_disable_fill``
     - a way disable written while a read of a thread that may allocate only
       in that way is out with no data back
     - every round
     - –
   * - LR/SC across a thread switch with an intervening snoop
     - ``lrsc``, ``lrsc_minimal``, ``lrsc_loop``
     - an LR, a request of another thread, a SnpUnique answered and the SC
       failing, and the same with only a SnpShared and the SC succeeding
     - 4 and 4 (``lrsc_loop``, in the loops of eight threads, 2 and 2)
     - –
   * - a dirty eviction racing a snoop to the same line
     - ``evict_snoop_race``
     - a snoop to the dirty victim after the evicting load is taken, before
       the eviction read shows, in a write-back buffer before WriteBack, and
       between WriteBack and WbAck
     - 2, 2 and 2
     - –

The home sends no snoop between CompData and CompAck, so the snoop that
``snoop_fill_race`` counts comes after the CompAck while the woken loads are
still in flight and the line is held. The merge tests have the peer read every
line first, so the load's fill is granted in S and the store's upgrade shows on
the links. The eviction windows are told apart by what the links show, since
the eviction read itself is not visible.

Progress and holds
~~~~~~~~~~~~~~~~~~

These tests take the bounds of Marikina-L1D interface, Line holds, to the
ports. Their counts are printed as ``progress:`` or ``review3:`` lines.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points
   * - ``hold_table``
     - rounds of eight LRs on eight lines in consecutive cycles, and rounds in
       which eight SCs park on their upgrades while the core offers a request
       one cycle in twenty. Every snoop to a held line starts its answer
       within 24 cycles, and parked loads of the LR rounds complete within 64
       cycles of their fill (required 4 snoops while every thread holds an LR
       line and 2 while at least five fill holds are live)
     - ``LrHoldEveryThread``, ``FillHoldsAtLimit``
   * - ``hold_table_full``
     - four loads whose threads wait 20 cycles after their wake and four SCs
       parked on their upgrades, with the four Comps sent back to back, so
       that eight fill holds are live at once (required in 8 rounds, and 96
       woken SCs succeed). Fails as listed in Marikina-L1D known issues
     - ``FillHoldTableFull``
   * - ``dr03_chained_holds``
     - DR-3: LR loops of every thread on one line with peer writes to it
     - –
   * - ``sc_reissue_hold``
     - an SC parks on its upgrade and its thread re-issues slowly, and the
       fill hold lasts until the SC is back (``ScHoldKept``)
     - –
   * - ``capture_words``
     - eight threads park on one line, each on a word other than word 0, the
       peer writes the line near its fill and the core re-issues at half rate
       against an 80-cycle L2. Every parked load completes within 64 cycles
       of its line's fill
     - –
   * - ``r3_01_woken_load_amo_stream``, ``r3_01_woken_load_amo_stream_minimal``
     - R3-1: a woken load meets AMOs of another thread on its line timed just
       ahead of its re-issues, and completes within 64 cycles of its fill
       (required 48 woken loads, 36 re-issues one to three cycles and 24
       exactly two cycles after an AMO)
     - –
   * - ``miss_side_write_stream``, ``miss_side_write_stream_minimal``
     - with one way enabled, a miss whose victim takes a stream of AMOs or
       sub-word stores of other threads must go out within 64 cycles of the
       load's first presentation, and its load completes within 64 cycles of
       its fill (required in 18 of 36 rounds)
     - –

The SC re-issue watch prints an ``sc_reissue:`` line in every run with the SCs
woken by their upgrade and the latest re-issue. ``hold_table``,
``random_mix_2`` and ``model_sc_reissue_hold`` throttle the core, so their
late SCs are only counted.

Protocol model cases
~~~~~~~~~~~~~~~~~~~~

Each counterexample of the protocol models runs as a top-level test of the
same name, described by a case in ``dv/tests/cases``. The ports cannot put the
two events of a case into one cycle, so each test sweeps the offset between
them, one round per offset on fresh lines, decides from the link messages
whether the case occurred, and fails when it occurred in no round.
Marikina-L1D protocol, Findings, gives the rule each case settled and the
rounds that reach it.

.. list-table::
   :header-rows: 1

   * - test
     - case
     - cover points
   * - ``model_buffer_claim``
     - a WriteClean of a line is in flight when a miss in its set evicts it,
       and each read-out takes a buffer of its own
     - –
   * - ``model_capture_own_store``
     - six threads store to a line and wait on its fill with the core at one
       slot in four, so re-issued loads find the line evicted and complete
       from their captured words merged with their own stores
     - –
   * - ``model_evict_before_fill``
     - a line's eviction read waits for a buffer while a SnpUnique takes it,
       and the miss that chose its way sends its request only after that read
     - –
   * - ``model_fill_bypass_data``
     - a load one cycle behind a fill hits the line and returns the filled
       data
     - –
   * - ``model_lrsc_readunique_livelock``
     - LR/SC loops in this cache and the peer on one line. No LR miss asks for
       ownership and no more than three SCs in a row fail across both caches
     - –
   * - ``model_owned_entry_after_wback``
     - a WbAck makes a line E under an owned store buffer entry, and the drain
       makes it M
     - –
   * - ``model_sc_behind_snoop``
     - an SC reaches a line while a SnpShared owes its data pass, and the
       snoop data holds the SC's write
     - –
   * - ``model_sc_drain_window``
     - another thread's store drains into a line while an SC to it is in
       flight, and the store ends up last
     - –
   * - ``model_sc_reissue_hold``
     - a woken SC re-issues inside its upgrade's fill hold, ahead of the
       peer's SnpUnique, and succeeds
     - –
   * - ``model_snoop_data_after_evict``
     - a SnpShared to a dirty line owes its data pass when a miss moves the
       line to a write-back buffer, and the data pass answers from the buffer
     - –
   * - ``model_snoop_from_array``
     - a newer store is in a line while its WriteClean is in flight and a
       SnpShared arrives, and the answer comes from the array
     - –
   * - ``model_stale_writeclean``
     - the same with the home ordering the peer read ahead of the WriteClean,
       so it drops the WriteClean's older data
     - –
   * - ``model_store_between_snoop_passes``
     - a store hits M between a SnpShared's lookup and its data pass, and asks
       for ownership again before it drains
     - –
   * - ``model_sweep_skips_upgrade``
     - an invalidate by address meets a line in S under an upgrade, waits for
       the upgrade and writes the store back
     - –
   * - ``model_upgrade_loses_copy``
     - a SnpUnique takes a line in S under an upgrade, the upgrade continues
       in the same way and its CompData M installs the store
     - –
   * - ``model_victim_downgraded``
     - a SnpShared reaches a dirty line between a miss choosing it as victim
       and its eviction read, which then drops it
     - –
   * - ``model_wback_clean_pending``
     - a store drains while a line's WriteClean is in flight, and the WbAck
       leaves the line dirty
     - –

Cases reached only by a directed test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests sweep the offset between their events like the model cases. A
round counts only when the cover point of its case recorded the round's set
or line, and the test fails below its required count.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - cover points
   * - ``reach_drain_cancel``
     - a partial drain of an E line waits in the write-half queue when the
       line leaves its way as the clean victim of another thread's miss. The
       write half writes nothing and the store asks for ownership again
       (required 4 rounds)
     - ``DrainCancelQueued``
   * - ``reach_shared_wait_rmw``, ``reach_shared_wait_rmw_minimal``
     - a SnpShared lookup finds an E line while a partial drain's word is
       locked and waits. The snoop takes dirty data or the drain asks for
       ownership again (required 4 rounds)
     - ``SharedLookupWaitRmw``
   * - ``reach_clean_twice``
     - two WriteCleans of one line from a set and way clean and the
       whole-cache clean, with a store between them and a peer read waiting
       behind the first. The line stays dirty until the second WbAck
       (required 8 rounds)
     - ``CleanSupersededByWalker``
   * - ``reach_snoop_behind_fill``
     - a snoop lookup of a line one cycle behind the fill pass of that line,
       with the peer writing the line around this cache's read or upgrade
       (required 1 round). Fails as listed in Marikina-L1D known issues
     - ``SnoopBehindFill``

Write-half room and queued prefetches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take two rules of Marikina-L1D interface to the ports: the
core's ready falls for room in the side unit's queue of write halves, so no
accepted request is replayed or parked for it (section Core requests), and
a kept prefetch waits at most 64 cycles for an MSHR (section Memory
ordering). The reference checker holds every result, AMO results included,
and the final memory in each of them. Counts are printed as ``room:`` or
``progress:`` lines, and a run fails below its required count.

The write-half streams run on the even words of lines that their threads
own, so every AMO or SC reads word group 0 and every write half waits for a
bank of that group. At the ports we count the AMOs and successful SCs taken
in the cycle after another one, which is what fills the queue.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - required
   * - ``err_scrub_room``, ``err_scrub_room_two``, ``err_scrub_room_three``,
       ``err_scrub_room_five``
     - AMO streams of 7, 2, 3 and 5 threads, with thread 0 reading a word
       with a single-bit error beside them. Every read returns the corrected
       word, the error is counted as corrected and the word is scrubbed by
       the end of each of 12 rounds
     - 40 AMOs per stream thread taken in the cycle after another
   * - ``err_scrub_room_sc``
     - the same with LR/SC pairs of seven threads in place of the AMOs
       (``+room_op=sc``), every SC succeeding
     - 12 SCs per stream thread taken in the cycle after another
   * - ``err_scrub_room_mixed``
     - AMOs, LR/SC pairs and partial stores in turn on the same words
       (``+room_op=mixed``), with six peer reads and writes of the stream
       lines in every round
     - 8 AMOs or SCs per stream thread taken in the cycle after another
   * - ``err_scrub_room_partial``
     - thread 1 runs partial stores, each round followed by a FENCE and a
       read of each word, beside the AMO streams of threads 2 to 7
       (``+room_op=partial``), so partial drains meet a queue kept near full
     - 40 AMOs per AMO thread taken in the cycle after another
   * - ``room_lrsc_amo``, ``room_lrsc_amo_minimal``
     - AM-2: threads 1 to 7 run back-to-back AMOs while thread 0 runs 48
       LR/SC loops on a line of its own that the peer reads again 4 to 40
       cycles after each read. Every LR or SC of thread 0 that parked
       completes within 64 cycles of the Comp or CompData of its line after
       its first park, and every SC succeeds
     - 16 woken SCs taken while AMOs filled at least 8 of the 16 cycles
       before them, 16 SnpShared of the loop line, 400 AMOs taken in the
       cycle after another
   * - ``room_aged_prefetch``
     - AM-3: thread 0 may allocate only in way 5 and threads 1 to 7 only in
       the others. In 10 rounds, with the home holding every grant, threads
       1 to 7 put 11 to 15 reads out and thread 0 takes three core
       prefetches of new lines in a row. No prefetch may be kept with fewer
       than two MSHRs free after the reads out and the prefetches kept
       before it. In 4 more rounds thread 0 invalidates a dirty line of its
       own with a CBO, the home answers its WriteBack after 120 cycles, and
       thread 0 prefetches the line while it waits in the write-back
       buffer. The home then lets the grants go and threads 1 to 7 run store
       loops on new lines. With the loops running, way 5 is disabled and
       thread 0 held through ``THREAD_PARK``. The disable finishes within
       600 cycles and ``THREAD_QUIESCED`` shows thread 0 within 1,000 cycles
       of the hold. The interface gives no figure for the second, so the
       test allows several times the 64-cycle wait, a turn among the threads
       and an L2 round trip
     - 2 of 14 rounds in which a prefetch's request went out after at least
       8 ownership requests of stores taken after it
   * - ``room_aged_busy``
     - AM-3 with no write-back on the prefetch's line. Thread 1 writes back a
       dirty line with a CBO and loads it, and the home holds the WbAck, so
       the load's miss waits in its queue. With the home holding every
       grant, threads 2 to 7 store to new lines until 4 or 5 MSHRs are free.
       Thread 0 takes a core prefetch of a new line, thread 2 a load of a
       new line in the next cycle, and threads 3 to 7 run store loops, while
       the home lets the WbAck go from 1 cycle before to 4 cycles after the
       prefetch's turn. The grants stay held for 160 cycles and the loops
       run 200 cycles more. A prefetch that ``COUNTER[54]`` reports dropped
       sends nothing, and one kept has its request out before the loops stop
     - 1 of 12 rounds in which a kept prefetch's request went out at least
       65 cycles after it was taken and before the loops stopped
   * - ``room_prefetch_busy``
     - the home holds every grant while threads 1 to 7 have 21 misses out,
       and thread 0 takes a PREFETCH.W or PREFETCH.R of a new line once 16
       reads are unanswered. Under the drop rule of Marikina-L1D
       architecture, section Misses, MSHRs and fills, the prefetch is
       dropped: no request for its line goes out, before or after the home
       lets the grants go, thread 0 reads quiesced, and ``COUNTER[54]`` rises
       by one
     - 6 of 6 rounds with every MSHR busy from the prefetch's acceptance to
       its pass

We ran each of them at seed 1 in both simulators on the design with the
write-half room and the aged prefetch, with these counts (the same in
both):

.. list-table::
   :header-rows: 1

   * - test
     - result
     - counts
   * - ``err_scrub_room``
     - passes
     - 984 AMOs in the cycle after another, at most 11 in 16 cycles
   * - ``err_scrub_room_two``
     - passes
     - 273, at most 10 in 16 cycles
   * - ``err_scrub_room_three``
     - passes
     - 403, at most 11 in 16 cycles
   * - ``err_scrub_room_five``
     - passes
     - 703, at most 10 in 16 cycles
   * - ``err_scrub_room_sc``
     - passes
     - 926 SCs in the cycle after another, at most 7 in 16 cycles
   * - ``err_scrub_room_mixed``
     - passes
     - 221, at most 8 in 16 cycles, 672 partial stores
   * - ``err_scrub_room_partial``
     - passes
     - 780 AMOs, at most 11 in 16 cycles, 288 partial stores
   * - ``room_lrsc_amo``, ``room_lrsc_amo_minimal``
     - passes
     - 48 of 48 SCs succeed, latest 18 cycles after its line's grant, 48
       woken SCs beside the AMOs, 48 SnpShared, 781 AMOs in the cycle after
       another
   * - ``room_aged_prefetch``
     - passes
     - 4 of 14 rounds, each prefetch of a line in a write-back buffer sent
       154 cycles after it was taken, behind 13 ownership requests; disable
       within 264 cycles, quiesced within 54
   * - ``room_prefetch_busy``
     - passes
     - 6 of 6 rounds
   * - ``room_aged_busy``
     - passes
     - 3 of 12 rounds (the WbAck 1 and 2 cycles after the prefetch's turn),
       each prefetch sent 177 to 182 cycles after it was taken, about 20
       cycles after the grants were let go, with 3 reads and upgrades sent
       between that release and the prefetch's request and 8 to 23
       ownership requests of stores taken before the release sent after
       it; the other 9 sent their prefetch within 12 cycles

On the released design the AMO runs with three or more threads and
``room_lrsc_amo`` stopped on the assertion that the write-half queue is
never pushed while full, and ``room_prefetch_busy`` found ``COUNTER[54]``
left unchanged by the drops. ``room_aged_prefetch``, run on a copy of the
released design in the simulator, kept each prefetch of a line in a
write-back buffer waiting about 2,500 cycles, until the store loops
stopped, so neither the disable nor the quiesced report came within its
limit. Its first 10 rounds never left a kept prefetch waiting, on either
design, because a prefetch kept by the room rule of its pass is granted in
the first cycle in which it can be. ``room_aged_busy`` therefore has a
WbAck make a queued load miss ready in the cycles after the prefetch's
pass, so that the miss and the load behind the prefetch take the grants
ahead of it and the spare count falls below what the prefetch's grant
needs.

Unit testbenches
----------------

The units that are hardest to reach from the ports have self-checking
testbenches of their own, at the ports given in Marikina-L1D unit interfaces.

.. list-table::
   :header-rows: 1

   * - unit
     - tests
     - what they check
   * - thread control
     - ``thread_ctrl_seed1``, ``thread_ctrl_seed5``, ``thread_ctrl_reset``
     - park reasons, wake timing, the configuration park and the holds, with
       random hold and park phases, and a reset that falls while a wake event
       is on the inputs
   * - miss queues and MSHRs
     - ``mshr_full``, ``mshr_small``, ``mshr_full_short_age``,
       ``mshr_small_short_age``, ``pf_join_class``, ``pf_hw_entries``,
       ``pf_aged``, ``pf_mshr_room``
     - allocation order, merges and upgrades, prefetches, victim order, the
       wait for a write-back buffer and SM_A to IM_D, then random traffic
       against a reference model, on the full and the formal sizes (the
       ``_short_age`` runs with ``PrefetchAge`` at 4, so that queued
       prefetches age often), and the prefetch rules below
   * - store buffer
     - ``store_buffer_full``, ``store_buffer_full_seed7``,
       ``store_buffer_small``
     - directed cases, then random traffic against a queue model
   * - pipeline
     - ``tb_pipe``, ``tb_pipe_arb``
     - hits, misaligned accesses, stores and forwarding, drains, partial
       drains, AMOs and SCs and misses with behavioural neighbours, LRs that
       complete with the error flag (misaligned, or on a poisoned word of
       the reserved line) without any reservation event, the MainPrefetch
       pass, training and prefetched bits below, and the arbiter against a
       cycle model
   * - coherence and fill path
     - ``coherence_links``
     - link handshakes, clean and dirty snoops, held lines, write-back and
       fill buffers, the wait for an install, starvation, reset under traffic,
       poison and word locks, then a random phase
   * - atomics
     - ``atomics_seed1``
     - the reservation rules and every AMO function against a reference
   * - replacement
     - ``replace_full``, ``replace_small``, ``replace_no_partition``
     - tree-PLRU against a sequential walk, with and without partitioning
   * - reference checker
     - ``ref_checker``
     - hand-made traces that the checker must refuse or take (see Deliberate
       test bugs)

The prefetch rules of the pipeline and the miss queues (Marikina-L1D
interface, Hardware prefetch, and architecture, Stride prefetcher and
Misses, MSHRs and fills) are each shown by a unit test:

.. list-table::
   :header-rows: 1

   * - rule
     - unit test
   * - a MainPrefetch pass is dropped on a present line (any state for a load
       stream, E or M for a store stream), an evicting line, a miss in flight
       in an MSHR or queue entry, a tag parity error, no free victim and a
       fill of its line one pass ahead, with no miss, give-back, reserved
       way, PLRU touch, error or core outcome
     - ``tb_pipe``
   * - a pass short of thread room or MSHR room alone, a store stream's
       upgrade included, gives its line back; one that is present or has
       another drop reason gives nothing back even without room; a pass at
       exactly both limits is sent
     - ``tb_pipe``
   * - a store stream upgrades its S line
     - ``tb_pipe``
   * - load, LR, AMO and store misses and joins train as loads or stores, a
       store that finds its line in S trains as a miss; SC, software
       prefetch, CBO, FENCE and hits on unmarked lines do not train
     - ``tb_pipe``
   * - the first demand hit on a marked line (load or store) clears the bit,
       trains and counts useful; a fill without the mark clears the way's
       bit
     - ``tb_pipe``
   * - a store, AMO or SC upgrade of a marked S line does not use it (the
       store and the AMO train as misses, the SC does not train), a hit
       before the Comp does, and the Comp installs the line unmarked
     - ``tb_pipe``
   * - a join of a ``hw_only`` MSHR is late, a join of another MSHR is not,
       and a fill offered as prefetched after a join leaves the line unmarked
     - ``tb_pipe``
   * - a tag parity drop of a queued upgrade's way, by a pass for its own line
       or for another line, leaves the way I and reserved and ends the
       upgrade, so a miss of another line takes another way. A sweep by set
       and way of such a way with a bad tag skips it
     - ``tb_pipe``
   * - ``hw_only`` is set by a hardware miss and cleared by a join of the
       entry or of its MSHR
     - ``pf_hw_entries``
   * - a thread takes three hardware prefetches and no fourth, and a store's
       ownership request only while two entries are free, which leaves the
       last entry to the demand miss
     - ``pf_hw_entries``, and ``mshr_full`` in every cycle
   * - a prefetch enters only with ``prefetch_min_free`` spare MSHRs and is
       granted while one fewer stays free
     - ``pf_mshr_room``, and ``mshr_full`` and ``mshr_small`` in every cycle
   * - a prefetch, core or hardware, queued for ``PrefetchAge`` cycles is
       granted as an ownership request while ownership requests still wait
     - ``pf_aged``, and ``mshr_full_short_age`` and
       ``mshr_small_short_age`` in every cycle (32 and 11 aged grants in the
       team simulator, 37 and 10 in Verilator)
   * - a queued entry takes the class of a joining store or demand miss
     - ``pf_join_class``

The tests of ``tb_pipe`` were each seen to fail on a copy of the RTL with
one rule broken: the in-flight, parity, conflict and evicting drops removed,
the joined mark ignored, the give-back on every short pass, the MSHR room
ignored, stores or SCs trained wrongly, a store upgrade counted as a use, E
taken as absent for a store stream, late joins counted always or never, and
a fill marking every line. The LR check failed on a copy whose LR on a
poisoned word sets a reservation. A line is marked evicting only in M, or in S
after a SnpShared, so only a store stream that finds its line evicting in S
tells that drop reason from a present line, and ``tb_pipe`` makes that case
with a dirty victim and a SnpShared lookup and data pass. The rules of the
stream table itself are shown by the prefetcher's own unit testbench
(below).

Stride prefetcher
-----------------

The stride prefetcher is verified by its own unit testbench and by top-level
tests that run with ``+pf_enable``, which writes ``PREFETCH_CTRL`` after every
reset for the threads of its mask, at the distance of ``+pf_distance``. The
test's own register accesses start once that write after the first reset is
done, so that a test that times its accesses does not see it. A
monitor classifies every read and ownership request as a demand's or a
hardware prefetch's and checks each prefetch against an exact stream table
of its thread.

- Unit tests: the unit testbench of ``mkl1_prefetch`` (``dv/unit/prefetch``),
  which compares the unit every cycle with a cycle model of the stream table
  written from the specification, in ``prefetch_stride_found``,
  ``prefetch_stride_change``, ``prefetch_zero_delta``, ``prefetch_page_end``,
  ``prefetch_negative_stride``, ``prefetch_two_streams_lru``,
  ``prefetch_distance``, ``prefetch_enable_clear``,
  ``prefetch_reset_mid_stream``, ``prefetch_take_with_event``,
  ``prefetch_round_robin``, ``prefetch_hold_thread_room``,
  ``prefetch_hold_mshr_room`` (also with four MSHRs),
  ``prefetch_giveback``, ``prefetch_giveback_refused``,
  ``prefetch_giveback_stale``, ``prefetch_spent_candidate`` and the
  ``prefetch_random_*`` runs (below);
  ``prefetch_smoke_seed1`` and ``prefetch_smoke_two_threads`` against the
  designer's own model, with the rooms open and no give-back,
  ``apb_prefetch_ctrl`` and ``apb_prefetch_ctrl_off`` for ``PREFETCH_CTRL``
  and ``BUILD``,
  ``err_prefetch_counters`` for counters 57 to 61, and ``pf_join_class`` and
  ``pf_hw_entries`` on the MSHR testbench.
- Top-level tests: ``pf_streams_load``, ``pf_streams_load_distance8``,
  ``pf_streams_store``, ``pf_streams_store_distance1``, ``pf_snoop``,
  ``pf_snoop_exact``,
  ``pf_way_disable``, ``pf_partition``, ``pf_quiesce``, ``pf_reset``,
  ``pf_mshrs_full``, ``pf_parked_stream``, ``pf_useful_count``,
  ``pf_minimal``, ``pf_random``, ``pf_random_peer``, ``pf_join_class``,
  ``pf_join_class_alone``, ``pf_join_class_after_writeback`` and
  ``model_prefetch_late_join``.
- Release tests with the prefetcher on for every thread:
  ``random_mix_1_pf``, ``random_peer_1_pf``, ``random_hot_peer_pf``,
  ``lrsc_peer_loops_pf``, ``perf_hit_pf``, ``perf_miss_pf``,
  ``snoop_latency_pf``, ``park_progress_pf`` and ``way_disable_cost_pf``
  (also ``make way-disable-pf`` on three seeds), and the way-disable target
  under stride streams, ``pf_way_disable_cost`` (``make
  way-disable-stride``).
- Target: ``perf_stride`` (``make perf-stride``) measures the access rate of
  eight stride streams with the prefetcher off and on, and the share of
  prefetch fills used. It also prints, for each 3,000-cycle window, the
  lines that demands found filled, joined late or missed (from the monitor)
  and the average of busy MSHRs, fill passes and main slots a cycle. The
  last three cannot be seen at the ports, so probes bound to the MSHR file
  and to the pipeline's S2 register sum them while the window is open.
  They are printed to show which bound holds the rate and are never
  checked.

Unit model
~~~~~~~~~~

The model follows the cycle rules of Marikina-L1D unit interfaces, section
Prefetcher. Besides training, the candidate fill and the offer order, it
keeps the unit's takes of the last three cycles and checks every cycle:

- the hold of a thread's offer while its registered free miss queue entries,
  less its takes in flight, are below two, and of every offer while the
  spare MSHRs, less all takes in flight, are below what a prefetch needs;
- a give-back in the S2 cycle of its take, which lowers the count and takes
  back a waiting candidate of the entry, and is ignored when the entry was
  renewed or its thread disabled since the take, when the count is already
  zero, or when the take met an earlier give-back;
- a stride match at count zero, which spends the waiting candidate so the
  entry asks next for the line one stride past the access;
- no fill of a thread's register while its pass is in S2.

The directed tests check the spacing of takes under each hold (four cycles
apart at the bare room, two cycles with one entry more), a give-back with
and without a waiting candidate, with a take or a stride match in its cycle,
at count zero, after a new stride, after a new page and after a clear
enable, and the spend of a load and a store candidate.
``prefetch_giveback_stale`` gives back takes whose thread's enable was low,
or whose entry took a new stride, in each cycle from the take to the
give-back, and one whose entry took a new page. It also shows that a repeat
of the last line, or a new stride of the other entry, leaves the take fresh.

The random runs play the pipeline's S2 slot. A take's pass reaches S2 two
cycles after the take, and in a cycle without a pass a demand miss, an
ownership request or a core prefetch of a random thread may arrive, each
only while its own room allows it. A model of the miss queues and MSHRs
queues these misses, grants one MSHR a cycle (demand, then ownership and
aged prefetches, then prefetches while the spare allows), releases each MSHR
and its entry 8 to 120 cycles after the grant, and registers the thread
rooms and the spare MSHRs as the miss queues do. A pass in S2 is dropped for
another reason at random, and otherwise given back exactly when the rooms
shown in its S2 are below the prefetch limits. Every such drop must follow a
core miss of the thread (or of any thread, for the MSHR room) since the
view of the rooms that let the offer through, which the testbench checks.
The stimulus also drops the enable of a thread whose pass is given back,
and renews the entry of a pass in flight, so that stale give-backs occur.

.. list-table::
   :header-rows: 1

   * - run
     - rooms
     - build, cycles
   * - ``prefetch_random_seed1``, ``_seed2``, ``_seed3``
     - model
     - full, 200,000
   * - ``prefetch_random_two_threads``
     - model
     - two threads, 200,000
   * - ``prefetch_random_small_mshrs``
     - model
     - four MSHRs, 800,000
   * - ``prefetch_random_rooms_seed1``, ``_seed3``
     - random
     - full, 200,000
   * - ``prefetch_random_rooms_two_threads``
     - random
     - two threads, 200,000
   * - ``prefetch_random_rooms_small_mshrs``
     - random
     - four MSHRs, 200,000

With rooms from the model, no pass is given back in the cycle its thread's
candidate is taken, because the room that drops the pass also holds that
thread's offer, and two threads cannot queue enough misses to hold for MSHR
room. The runs with random rooms therefore stay: they move both rooms around
their limits and give back the pass in S2 at rates from none to nine in ten.
Each random run must reach every case of the model that its rooms can reach
at least once, and a hundred give-backs applied and a hundred holds of each
kind it can reach. Every run must see ten give-backs of a renewed entry,
and a run with rooms from the model also ten of a disabled thread.

All 29 tests of ``dv/unit/prefetch/tests.list`` pass in the team simulator
(``make test``) and in Verilator, each run with the simulator commands of
``make test``. The unit showed no difference from the model. Mutant rows 40
to 42 are still killed by ``prefetch_random_seed1`` with rooms from the
model (``make mutants MUTANT_SELECT='40 41 42'`` in the team simulator).

The review cases of the prefetcher are covered by ``pf_join_class`` and
``pf_join_class_after_writeback`` (PF-1),
``pf_mshrs_full`` and ``pf_way_disable`` (PF-2), ``pf_parked_stream`` and
``perf_stride`` (PF-3), ``pf_quiesce`` (PF-4) and ``pf_useful_count``
(PF-5).

Monitor at the ports
~~~~~~~~~~~~~~~~~~~~

The prefetcher shows at the ports only through its L2 requests, the timing
of later accesses, ``PREFETCH_CTRL`` and counters 57 to 61, so the
top-level testbench checks it there with a monitor of its own
(``dv/tb/mkl1_pf_pkg.sv``) that runs in every top-level test.

- Every ReadShared, ReadUnique and CleanUnique is a demand's when a load,
  LR, AMO or SC of its line is parked on a miss or a store of the line has
  asked for ownership and not had it. It is of unclear cause when a store
  of the line may still be buffered, an LR or AMO parked while its thread's
  stores drained, or a core prefetch asked for the line. An access of the
  line that is in the pipeline at the request decides by its outcome.
  Anything else is a hardware prefetch.
- A store that had too little queue room for its ownership request joins
  a hardware prefetch of its line sent meanwhile only if a later lookup
  finds room before the fill. So when no load of the line is parked on a
  miss and a stream of some thread could have asked for the line, a
  request for which only such a store waits is of unclear cause. Such a
  request can be a prefetch that is never late only if its pass is one of
  those that counter 58 counts and the ports show as a demand's, so the
  counter checks allow at most that many.
- The monitor keeps its own stream tables, written from Marikina-L1D
  interface, section Hardware prefetch, and trains them on what the ports
  show: a load that parks on a miss, a store whose pass found its line
  absent, shared or with its miss in flight, and the first hit on a line
  whose last fill was a hardware prefetch that nothing joined. An access
  whose training the ports do not show makes the thread's table inexact
  until its streams are next emptied.
- A store, AMO or SC that finds a prefetched line in S sends its upgrade and
  trains as a miss, but does not use the fill. The prefetch stays open
  until the upgrade's Comp, so a load that hits the line before the Comp is
  its first use and a training event. A load taken after the CompAck finds
  the line without the mark, and one taken between the Comp and the
  CompAck is left unclear, since the ports do not show when the Comp's fill
  pass ran.
- Against an exact table a hardware prefetch must be a line its stream may
  ask for, of the stream's kind, from an access at least 7 cycles before
  the request. Against an inexact table the thread must have had four
  accesses in the page. No prefetch may be for a thread that is turned off
  or held, beyond three it may already have queued, and none after
  ``THREAD_QUIESCED`` reads one for it until it is released. At that read
  every prefetch of the thread must have had its grant. Those three must be
  lines its streams could ask for when it was turned off, or, when its
  table was inexact then, lines of a page in which it had four accesses.
- A thread held through ``THREAD_PARK`` parks at its next request, and a
  request taken before the hold is handled as usual. The park of a request
  taken within two cycles of the write that holds its thread may be either,
  so the monitor takes the request's miss as of unclear cause and the
  thread's table as inexact.
- Every read and upgrade holds an MSHR, and an entry of its thread's miss
  queue, at least from its request to its grant. The monitor places a
  hardware prefetch in the thread whose streams alone explain it, and a
  demand miss or ownership request in a thread when that thread alone waits
  for the line (a load parked on the miss or a store waiting for ownership)
  and no stream of another thread could have asked for the line.
- A hardware prefetch enters its miss queue only while its thread has two
  entries free and at least two MSHRs are spare (one in builds under eight
  MSHRs), both read from registers written in the cycle before. The monitor
  dates the entry no earlier than 6 cycles after the access from which its
  stream could ask for the line. It then moves the date past every cycle
  that follows one in which three entries of the thread, or 15 MSHRs, were
  busy at the ports, and past every cycle in which three other prefetches
  or ownership requests of the thread were waiting, since a fourth never
  finds room beside them. A prefetch left with no cycle before its request
  fails the run.
- At most three hardware prefetches of a thread may wait for their grant,
  and at most 15 in all, the 16 MSHRs less the two a prefetch must find
  free plus the one it takes (every MSHR in builds under eight). The second
  bound holds only if the prefetch allocated last among those waiting had
  not been queued for 64 cycles, because an aged prefetch is allocated
  without the room rule. A prefetch sent before another one entered its
  queue was allocated before it, so the bound is checked at a request when
  some waiting prefetch is young by its entry date and so is every waiting
  prefetch sent after that date.
- The prefetches a thread may still send after it is turned off or held
  must reach the link within 64 cycles plus 8 for the passes in flight and
  an ownership request's turn, which the monitor bounds by three times the
  home's latency plus 16 cycles.
- A demand access that misses on the next line of a confident stream fails
  the run when a prefetch of a line two or more strides further along went
  out at least 32 cycles before it and the line itself had no request and no
  copy since the stream could first ask for it. The line one stride further
  is left out, because a take in the cycle of a give-back still makes its
  pass ahead of the line given back. A give-back and a spent
  candidate leave no such gap. A link message of the line's set, or a core
  access of the line, since then excuses the gap, since a hazard drop or a
  set with no free way is then possible.
- Reads of ``PREFETCH_CTRL`` must return what was written, or zero in a
  build without the prefetcher. With the prefetcher off, any request the
  monitor takes for a hardware prefetch fails the run, so every test of
  release 1.0 also checks that none is sent.

With the monitor as it stands we ran every test whose name begins with
``pf_`` or ``room_``, 35 top-level tests and four miss queue unit tests
(``make test TEST_FILTER='^(pf_|room_)'``, with and without
``SIM=verilator``). All pass in both simulators but ``pf_join_class_alone``
and ``pf_stress_errors_alias``, whose failures there lay outside the
monitor, and no run reported a monitor error. Both pass on the merged
design, the first under the rule for a core prefetch behind a CBO of its
line and the second with the line properties' rule for a bad tag. The skip
check met at most three demand misses behind a prefetch two strides ahead
in any run, all excused. On the monitor before its rule for a store
waiting for room, ``model_prefetch_late_join``, ``prefetch_queue_full`` and
the release tests whose names end in ``_pf`` passed, and ``perf_stride``
failed only on its access-rate target. None of them was run again.

The room checks made in each stride test are counted by the monitor and
printed at its end. The table gives them from the team simulator at the
seed of ``dv/tests/top.list``, with the MSHR room checks of the monitor
that dated every entry from its stream alone for comparison. A prefetch
tied to one thread is checked against its thread's room. Verilator gives
the same counts but for the random tests, whose traffic differs there
(``pf_random`` 21 of 219 checked for MSHR room and 92 tied to one thread,
``pf_random_peer`` 32 of 244 and 103).

.. list-table::
   :header-rows: 1

   * - test
     - hardware prefetches
     - MSHR room checked, dated by the stream alone
     - MSHR room checked
     - tied to one thread
     - dated later by the thread room, by the MSHR room
   * - ``pf_streams_load``
     - 679
     - 30
     - 37
     - 679
     - 1, 0
   * - ``pf_streams_load_distance8``
     - 691
     - 29
     - 45
     - 691
     - 13, 0
   * - ``pf_streams_store``
     - 365
     - 29
     - 37
     - 365
     - 9, 0
   * - ``pf_streams_store_distance1``
     - 1,064
     - 1,062
     - 1,062
     - 1,064
     - 0, 0
   * - ``pf_snoop``
     - 656
     - 59
     - 81
     - 656
     - 27, 0
   * - ``pf_way_disable``
     - 416
     - 9
     - 28
     - 416
     - 0, 7
   * - ``pf_partition``
     - 186
     - 7
     - 15
     - 186
     - 11, 0
   * - ``pf_quiesce``
     - 1,701
     - 19
     - 97
     - 1,701
     - 19, 17
   * - ``pf_reset``
     - 1,535
     - 147
     - 180
     - 1,535
     - 26, 0
   * - ``pf_mshrs_full``
     - 1,098
     - 6
     - 83
     - 1,098
     - 28, 10
   * - ``pf_parked_stream``
     - 125
     - 125
     - 125
     - 125
     - 0, 0
   * - ``pf_useful_count``
     - 98
     - 11
     - 11
     - 98
     - 1, 0
   * - ``pf_random``
     - 258
     - 12
     - 14
     - 74
     - 0, 0
   * - ``pf_random_peer``
     - 284
     - 12
     - 16
     - 120
     - 2, 0
   * - ``pf_upgrade_hit``
     - 12
     - 12
     - 12
     - 12
     - 0, 0

The tests that read the counters check that every pass is sent or dropped,
that at least as many were sent as the link showed, that the passes whose
request went out as a demand's were joined and so counted late, and that
the useful count lies within the first hits the ports show. The figures
below are from Verilator at the seed of ``dv/tests/top.list``, and the
rows that say so were also run in the team simulator.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks and counts
     - result
   * - ``pf_streams_load``, ``pf_streams_store``
     - a stream on every thread with strides of -3 to +5 lines across pages,
       every prefetch against an exact table, counters against the ports,
       at least 32 first hits on prefetched lines
     - pass in both simulators; 679 prefetches of loads, all checked
       exactly, 32 first hits (the least the test takes)
   * - ``pf_streams_store_distance1``
     - the store streams at distance 1, each store followed by pad hits
       enough for the next line's prefetch to arrive first (six at a
       30-cycle L2, against three at distance 4)
     - pass in both simulators; 930 first hits of 1,064 prefetches
   * - ``pf_snoop``
     - SnpShared and SnpUnique to lines a prefetch filled and to lines
       whose ReadShared or ReadUnique prefetch waits for its CompData,
       snoops while a prefetch's CleanUnique waits for its Comp, and snoops
       within four cycles of a prefetch's CompAck, answered within 8 and 12
       cycles where only a prefetch filled the line. The home orders a peer
       read or write ahead of 40% of the prefetches, or just behind them,
       and snoops this cache for it at once, even when its directory holds
       no copy here, and a store stream on lines held shared has every
       prefetch CleanUnique overtaken by a peer write.
     - pass in both simulators; 28 SnpShared and 37 SnpUnique to filled
       lines, 9 and 10 while a prefetch waited for its CompData, 25 while a
       CleanUnique waited, 12 within four cycles of the CompAck
   * - ``pf_snoop_exact``
     - the cases of ``pf_snoop`` with a home that snoops only as its
       directory requires. Before the prefetcher is turned on, other
       threads load lines 4 to 43 of each stream and invalidate them with a
       CBO. Clean evictions are silent, so the directory still lists an S
       or E copy here when the stream prefetches the line, and a peer read
       or write put ahead of that prefetch snoops this cache while the
       prefetch waits for its CompData. The streams are 120 accesses long.
       At least one such snoop must meet a ReadShared and one a ReadUnique
     - pass in both simulators; 18 SnpShared and 29 SnpUnique to filled
       lines, 11 and 12 while a prefetch waited for its CompData (14 of
       them to a ReadShared, 9 to a ReadUnique), 25 while a CleanUnique
       waited, 8 within four cycles of the CompAck
   * - ``pf_way_disable``
     - a way disabled while prefetches of one-way threads are headed for it
     - pass; 3 headed for the way, 302 later prefetches of those threads
   * - ``pf_partition``
     - the way of every stream line, found by cleaning each set and way
     - pass
   * - ``pf_quiesce``
     - six rounds of held threads, five with a prefetch in flight
     - pass in both simulators; 245 reads of ``THREAD_QUIESCED`` checked
   * - ``pf_reset``
     - two resets in mid-stream, ``PREFETCH_CTRL`` in the first cycle after
       each
     - pass
   * - ``pf_mshrs_full``
     - seven streams at distance 8 against a 200-cycle L2, demand misses
       and a way disable meanwhile, every parked demand within 1,000 cycles
     - pass; worst demand 230 cycles
   * - ``pf_parked_stream``
     - prefetches sent while the stream's thread is parked on a miss
     - pass
   * - ``pf_upgrade_hit``
     - thread 0 trains a load stream, and the peer holds three of its
       prefetched lines so that they are granted S. Thread 1 then upgrades
       each: a store and an AMO while the home holds the Comp of the
       CleanUnique and a load of thread 0 hits the line, and a store whose
       Comp comes before that load. Two rounds, the first loading once the
       CleanUnique is out and the second one cycle after thread 1's access.
       A hit before the Comp must raise counter 60 by one and not counter
       61, and its stream must send the ReadShared of the line four strides
       on. The hit after the Comp must raise neither counter and bring no
       request.
     - pass in both simulators; 4 hits before the Comp, each counted useful
       at the ports and in
       the counters and each followed by its stream's next ReadShared, 2
       after the Comp, neither useful nor followed by a request
   * - ``pf_useful_count``
     - fills of an SC upgrade, a store's ownership, core prefetches and a
       demand miss, then hits: counters 57 to 61 stay zero; then a stream
       with stores joining its prefetches
     - pass; 76 useful at the ports and in the counters, 18 late at the
       ports and 66 in the counters, which also count passes whose miss
       went out as a demand's
   * - ``pf_minimal``
     - the minimal build: ``PREFETCH_CTRL`` reads zero, streams send no
       prefetch
     - pass
   * - ``pf_random``, ``pf_random_peer``
     - random traffic of every kind on sixteen shared pages, the random
       accesses mostly on four of them, with stride runs between, and on the
       even threads long stride runs within a page over all sixteen (twice
       the cache), at least 20 hardware prefetches
     - pass in both simulators; 219 and 244 prefetches
   * - ``pf_join_class``
     - PF-1: a store joining a queued ``PREFETCH.W`` under other threads'
       ownership requests, its request within 1,000 cycles. In every round
       a ``PREFETCH.W`` that counter 54 reports dropped must send no
       request for its line before the store is taken, and one kept must
       have a ReadUnique or CleanUnique as the line's first request
     - pass in both simulators; 9 of 16 rounds counted as joined, the
       ownership request at most 215 cycles after the store, but none of
       them took its ``PREFETCH.W`` after the WriteBack, so a join is not
       shown (see Marikina-L1D known issues)
   * - ``pf_join_class_alone``
     - the rounds of ``pf_join_class`` at gaps of 0, 3 and 6 cycles and
       delays of 0 and 12, without the store, FENCE and load, so that
       nothing else asks for line B, and eight rounds whose ``PREFETCH.W``
       is taken after a FENCE that follows the CBO, or 0 or 3 cycles after
       the CBO's WriteBack, with the other threads' stores starting with
       the CBO or 12 cycles after the ``PREFETCH.W``. A ``PREFETCH.W`` that
       counter 54 reports dropped sends no request for B, and one kept
       sends exactly one ReadUnique or CleanUnique and no ReadShared. A
       ``PREFETCH.W`` taken after the FENCE or the WriteBack must be one of
       the two. One taken before the WriteBack with no FENCE may instead
       find B still in M, send nothing and count no drop. Each of the four
       outcomes must be seen at least once
     - pass in both simulators; at seed 1, 4 rounds kept and 7 dropped
       the ``PREFETCH.W`` under the kept-or-dropped rule, and of the three
       taken before the WriteBack, 2 found B present and 1 was dropped
   * - ``pf_join_class_after_writeback``
     - PF-1 with the ``PREFETCH.W`` taken 0 or 3 cycles after the CBO's
       WriteBack, so that it finds B evicting, and the store, FENCE and load
       10 cycles after it, while a kept ``PREFETCH.W`` still waits for the
       WbAck. The other threads' stores start 4 or 12 cycles after the
       ``PREFETCH.W`` and run for 1,400 cycles. The checks of
       ``pf_join_class``, and at least one round in which the store joined
       a ``PREFETCH.W`` taken after the WriteBack
     - pass in both simulators; at seed 1 all 4 rounds kept the
       ``PREFETCH.W`` and had the store join it, the ownership request at
       most 112 cycles after the store
   * - ``model_prefetch_late_join``
     - a store of another thread to the line of a prefetch at distance 1,
       swept in 1-cycle steps across the last CompData beat and across the
       prefetch's pass and request, with and without demand misses of five
       threads competing for the MSHRs, then a load of the line: no
       prefetch is counted both late and useful (counters 58, 60 and 61 per
       round), at least 4 joins near the fill and 2 before the request
     - pass in both simulators; of 192 rounds 126 sent the prefetch, 34
       stores joined it between 8 cycles before and 1 after the last
       CompData beat, 27 before its request, and none was counted useful
       after a join
   * - ``perf_stride``
     - the access rate off and on and the share of prefetch fills used, and
       the lines found filled, joined late and missed, the busy MSHRs, and
       fill passes and main slots a cycle
     - 1.17 times, a missed target, with the main slot taken in 0.993 of
       the cycles while the prefetcher is on (see Marikina-L1D known
       issues)

``pf_join_class`` was written to fail on release 1.0 and did not. A later
display of every core prefetch pass showed that its one joined round there
was a dropped PREFETCH.W, which counter 54 did not count then, and that line
B had been evicted before the later rounds, so their CBO wrote nothing back.
With the drop counted and B made dirty before each round, 9 of the 16
rounds count no drop and have the store's request go out after the WbAck.
Their PREFETCH.W is taken before the CBO's WriteBack, though, and may find
B still present, so these rounds do not show that the store joined it. The
test has not been run on release 1.0 since.

Prefetch drops and a lost WriteClean line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three top-level tests reach cases that only a planted tag error or a
line on its way out of the array brings about. Two of them aim at a drop
reason of a MainPrefetch pass. A load stream of thread 0 with stride +1
cannot ask for line ``k + d`` (``d`` the distance) before its access ``k``
has trained it. The event aimed at that line's pass (a planted error or an
invalidate) is moved across the access round by round, and the ports show
which rounds sent the prefetch. The reference checker checks every access, and each round ends
with a flush of the whole cache.

- ``pf_reach_tag_parity`` plants a tag parity error, through the array
  backdoor, in a line of thread 1 that sits in the set of line ``k + d``
  (``k`` = 5, ``d`` = 4). The line is clean in even rounds and dirty in odd
  ones, and the parity bit or a tag bit is flipped. Three rounds plant
  before access ``k`` is first taken and 13 from its completion on, in
  steps of 6 cycles. A pass that reads a bad tag drops its prefetch and
  reports nothing (Marikina-L1D architecture, The MainPrefetch pass), so
  the error counts must not move before the line's own demand access, and
  must then show exactly one error of kind 3 or 4 in its way, with its
  status bit, log entry and ``COUNTER[56]``. A round planted before access
  ``k`` was taken must send no prefetch of the line. A clean line is read
  again on its next load, and a dirty one is answered I without data on a
  peer read.
- ``pf_reach_evicting`` has thread 1 hold line ``k + 1`` in M and
  invalidate it by address (``OpCboInval``), which marks the line evicting
  until its eviction read. Four other threads first clean a dirty line each
  by address, so every write-back buffer holds a WriteClean until its WbAck
  and the mark lasts about one round trip of a 150-cycle L2. A clean by
  address leaves no mark (Marikina-L1D unit interfaces, Reconfiguration),
  so it serves only for these. The run uses distance 1, so the stream asks
  for the line within a few cycles of the access that trains it. No read
  of the line may go out before its WriteBack. The earliest pass of the
  line is the acceptance of that training access plus the monitor's lead
  of 7 cycles. A round counts as a pass on the marked line when the CBO was
  taken at least 16 cycles before the earliest pass, the WriteBack came
  after it, and no prefetch of the line went out before the line's own
  access. The 16 cycles are a testbench margin for the maintenance lookup
  that sets the mark.
- ``snoop_lost_writeclean`` has thread 0 hold a line in M while the peer
  writes it, and then clean it by address. The home takes the peer's
  request first and holds its snoop for 60 cycles (``+snoop_delay``), so
  the WriteClean waits for its WbAck behind it. The line's tag is flipped
  between the WriteClean and the snoop, 0 to 18 cycles after the
  WriteClean, and the snoop lookup (even rounds) or a load in the same set
  (odd rounds) finds it. The snoop then meets only the WriteClean copy,
  which cannot give data. Every round must answer the snoop I without data,
  report one tag error on a dirty line, acknowledge the WriteClean and read
  the line again on its next load.

The tag error is not seen at the ports, so ``pf_reach_tag_parity`` marks
the planted set busy in the port monitor while the bad tag stands, which
the monitor takes as an excuse for a skipped stream line. Without it the
skip check fails the first round.

We ran the three at seed 1 with ``make test-top-poppy
TEST_FILTER='^pf_reach_|^snoop_lost'``, and in Verilator with the
full-build binary of ``make test-top-verilator`` and the same arguments
(the minimal build's binary was not built). The counts were the same in
both simulators.

.. list-table::
   :header-rows: 1

   * - test
     - required at the ports
     - result
   * - ``pf_reach_tag_parity``
     - one round planted before access ``k`` without a prefetch of the
       line, one planted after access ``k`` completed that still sent none,
       and one that sent it
     - pass; 3, 7 and 6 of 16 rounds
   * - ``pf_reach_evicting``
     - one round with the pass on the marked line, and one whose prefetch
       went out after the WriteBack
     - pass; 9 and 1 of 12 rounds, the other 2 with the CBO too close to
       the pass to tell
   * - ``snoop_lost_writeclean``
     - every round answered I without data with the WriteClean still open
     - pass; 8 of 8 rounds

A coverage run of these three tests alone, with the full-build coverage
binary of ``make coverage`` and ``dv/tests/coverage_report.py`` over
their data, gave ``PfDropTagParity`` 10 hits, ``PfDropEvicting`` 9 and
``SnoopAfterWbAck`` 8, the same numbers as the rounds the ports counted.
The whole ``make coverage`` of the CI run on the present design reached
all three.

Stress with the prefetcher on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The random, reset, error and reconfiguration tests of release 1.0 give every
line a 4 KiB page of its own (``word_address`` puts the tag in the page
number), so no page ever sees the four accesses of one stride that make a
stream confident. With ``+pf_enable`` they therefore send no hardware
prefetch at all, and they check only that none is sent and that the later
start of the program, behind the testbench's write of ``PREFETCH_CTRL``,
breaks nothing. The listed runs ``random_mix_1_pf``, ``random_peer_1_pf``,
``random_hot_peer_pf`` and ``lrsc_peer_loops_pf`` also send none (Verilator,
at their list seeds).

The stress tests (``dv/tests/mkl1_pf_stress_tests.svh``) therefore give
every thread a stride stream of its own, with strides of -3 to +5 lines
across pages, and put a random access of every kind from a pool of 16 hot
lines after every fifth step. Threads 1, 5 and 7 walk store streams, each
store followed by three hits on a line of the thread's own. The reference
checker and the prefetch monitor check every run.

.. list-table::
   :header-rows: 1

   * - test
     - what it does and checks
   * - ``pf_stress_reset``, ``pf_stress_reset_l2``,
       ``pf_stress_reset_starve``
     - twelve resets of this block alone, the home running on (the second
       with ``+l2_reset``, so the L2 side goes down with the block, and the
       third with one credit on each outbound link, credit returns held in
       half the cycles, gaps in 30% of the home's send slots and 3% of
       CompData words poisoned), of 1,
       2, 3, 5 and 8 cycles. Each is asserted at one of four points of a
       hardware prefetch in turn: three or more prefetches waiting for their
       grant, between the two CompData beats of one, a load parked on a
       prefetch's line, and the cycle of a prefetch's CompAck. Each point
       must be met at least twice. After each reset the round waits until
       the streams have trained again and sent four prefetches, within 3,000
       cycles. The threads offer requests from the first cycle after each
       reset ends, and the first one must be taken within 16 cycles of the
       release (the bound of ``err_reset``, since the interface lets ready
       rise later). The monitor drops its stream tables at every reset, so a
       prefetch of a stream trained before it fails the run.
   * - ``pf_stress_errors``
     - single-bit data errors and tag parity errors planted every 6 to 14
       cycles, mostly in the line a hardware prefetch filled last. Tag errors
       go only into lines of load streams, which no thread writes, and the
       flipped tag is kept unlike the other ways' tags of its set. Nothing
       may read as uncorrectable or as a dirty tag error, and at least 5
       corrected and 5 tag errors must be counted.
   * - ``pf_stress_errors_alias``
     - the same with ``+tag_alias``: the flipped bit is the one in which the
       tag differs from another way's tag of the set, so the bad way holds
       the tag of a line present beside it and must never hit for it
   * - ``pf_stress_reconfig``
     - 28 actions in random order while the streams run: a way disable and
       its enable, partition masks of three or more ways, a hold through
       ``THREAD_PARK`` until ``THREAD_QUIESCED`` shows it, and
       ``PREFETCH_CTRL`` with random threads and distances. The home orders
       a peer read or write ahead of, or just behind, one hardware prefetch
       in four, and the random peer runs at 2%. It must begin at least two
       way disables and two holds with a prefetch waiting, and send at least
       10 snoops to lines a prefetch filled and 2 to lines whose prefetch
       waited for its grant.
   * - ``pf_stress_reconfig_streams``
     - the same with ``+stress_random_every=0``: the streams run without
       random accesses between their steps, so the monitor's stream tables
       stay exact but after a park near a ``THREAD_PARK`` write

A prefetch pass that meets a bad tag is dropped without giving its line
back, which the monitor's skip check would take for a skipped line, so
``pf_stress_errors`` marks the set as active to the monitor for 300 cycles
after each tag error it plants. The skip check is therefore weaker in the
sets of those errors.

The results below are from the seeds of ``dv/tests/top.list``. Times are
wall and CPU seconds on the shared machine, whose load average was between
20 and 30 while they ran.

.. list-table::
   :header-rows: 1

   * - test
     - team simulator
     - Verilator
   * - ``pf_stress_reset``
     - pass (7,535 cycles, 35 s wall, 30 s CPU): 383 prefetches, 12
       resets, each point met three times, 31 prefetches waiting at the
       resets, the first request taken at most 3 cycles after each release
     - pass (7,679 cycles, 33 s wall, 7 s CPU), the first request taken at
       most 3 cycles after each release
   * - ``pf_stress_reset_l2``
     - pass (7,722 cycles, 30 s wall, 27 s CPU): 393 prefetches, 30 waiting
       at the resets
     - pass (7,656 cycles, 32 s wall, 7 s CPU)
   * - ``pf_stress_reset_starve``
     - pass (9,546 cycles, 34 s wall, 34 s CPU): 366 prefetches, 36 waiting
       at the resets
     - pass (9,287 cycles, 35 s wall, 7 s CPU)
   * - ``pf_stress_errors``
     - pass (9,338 cycles, 24 s wall, 20 s CPU): 274 data and 88 tag errors
       planted, 348 of them in the line a prefetch filled last; 66
       corrected and 79 clean tag errors counted, none uncorrectable or
       dirty
     - pass (9,391 cycles, 39 s wall, 10 s CPU): 236 data and 114 tag
       errors planted, 60 corrected and 105 tag errors counted
   * - ``pf_stress_errors_alias``
     - pass (9,385 cycles, 32 s wall, 18 s CPU): 42 of 96 tag errors equal
       to another way's tag
     - pass (9,360 cycles, 14 s wall, 8 s CPU): 47 of 110 tag errors equal
       to another way's tag
   * - ``pf_stress_reconfig``
     - pass (13,790 cycles): 691 prefetches, 383 checked against exact
       tables, 305 by page only and 3 after their thread was turned off, 6
       way disables and 3 holds begun with a prefetch waiting, 92 peer
       requests beside a prefetch, 33 snoops to filled and 42 to waiting
       prefetches
     - pass (13,625 cycles): 665 prefetches, 393 checked against exact
       tables, 264 by page only and 8 after their thread was turned off
   * - ``pf_stress_reconfig_streams``
     - pass (13,696 cycles): 569 prefetches, 555 checked against exact
       tables, 11 by page only after parks near a ``THREAD_PARK`` write
       and 3 after their thread was turned off, 4 way disables and 7 holds
       begun with a prefetch waiting
     - pass, with the same counts

The two reconfiguration lines pass since the port monitor allows the last
prefetches of a thread turned off with an inexact stream table and takes a
park near a ``THREAD_PARK`` write as unclear. With that monitor and the
reference checker's fixes, we ran all seven lines again in both simulators.
The first four gave the cycles and figures above. ``pf_stress_errors_alias``
passes since the line properties take a way whose tag fails parity as
holding no line (Formal).

Together the nine stress and probe lines added to ``dv/tests/top.list``
took 243 s of CPU in the team simulator and 51 s in Verilator in these
runs, most of them on a machine loaded as above. With the load lower, the
Verilator runs of all nine took 41 s of CPU and
``pf_stress_reconfig_streams`` took 20 s in the team simulator.

Probe of the release 1.0 tests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

We ran 44 random, reset, error and reconfiguration tests of
``dv/tests/top.list`` with ``+pf_enable=0xff`` at ``+pf_distance`` 1, 4 and
8, each distance at a seed of its own, with the plusargs of their list
lines: ``credit_starve``, ``random_init``, ``random_mix_1``,
``random_mix_2``, ``random_loads``, ``random_hot``, ``random_peer_1``,
``random_peer_2``, ``random_set_conflict``, ``random_long``,
``random_hot_peer``, ``random_hot_peer_poison``, ``random_stores``,
``random_stores_long``, ``maint_random``, ``reset_mid_traffic``,
``reset_first_access``, ``rv2_case6_reset_links``, ``reg_reset_mid``,
``reset_timed``, ``reset_l2_down``, ``err_reset``, ``err_random_1``,
``err_random_2``, ``err_random_double``, ``err_random_double_peer``,
``err_poison``, ``err_retire``, ``err_scrub_race``, ``err_tag_parity``,
``err_tag_upgrade``, ``err_tag_busy``, ``err_correct_core``,
``err_uncorrectable_core``, ``err_scrub_full``, ``err_two_words``,
``way_disable_fill``, ``way_refuse_last``, ``way_disable_inflight``,
``part_alloc``, ``thread_park``, ``maint_directed``,
``dr04_sweep_progress`` and ``dr11_empty_partition``. None of the runs sent
a hardware prefetch (see above), so what they found is not the
prefetcher's.

.. list-table::
   :header-rows: 1

   * - simulator
     - seeds
     - runs
     - result
   * - Verilator
     - 119 to 152
     - 132
     - 129 pass, 3 fail (``reg_reset_mid`` at each distance)
   * - Verilator
     - 219 to 252
     - 129 (without ``reg_reset_mid``)
     - 129 pass
   * - team simulator
     - 119 to 152
     - 129 (without ``reg_reset_mid``)
     - 126 pass, 3 fail
   * - team simulator
     - 219 to 252
     - 129 (without ``reg_reset_mid``)
     - 129 pass

The failures and their causes:

.. list-table::
   :header-rows: 1

   * - run
     - cause
   * - ``reg_reset_mid`` at seeds 123, 133 and 143 (Verilator)
     - testbench: with ``+pf_enable`` the program starts only after the
       testbench's write of ``PREFETCH_CTRL``, and the test requires its
       first register read in the release cycle. The test is not run with
       the prefetcher on.
   * - ``random_hot_peer_poison`` at seed 142, distance 4 (team simulator)
     - stimulus: the checker's count of its list line
       (``+ref_poison_peer_writes=2``) saw 10 peer writes to poisoned words
       but only one core read after them at this seed. No fault.
   * - ``reset_timed`` at seed 121, distance 1 (team simulator), also
       without ``+pf_enable``
     - reference checker: a store of thread 3 was still buffered when the
       line was written back without it, about 190 cycles after a reset on
       an eviction, and one of its bytes repeats the value the reset left.
       The checker ruled the store out for that byte at the write-back but
       gave the byte no base value, so it refused the next CompData of the
       line, which by Marikina-L1D interface, Memory ordering, is legal
   * - ``err_random_double_peer`` at seed 152, distance 8 (team simulator)
     - reference checker: it dropped a thread's reservation at an LR of
       another line that completes with the error flag, which the block
       keeps, as Marikina-L1D interface, Memory ordering, requires

The last two are in ``dv/tests/top.list`` as ``reset_timed_pf_seed121`` and
``err_random_double_peer_pf_seed152``. With both checker faults fixed (see
Reference checker, and the hand-made traces under Deliberate test bugs),
both lines and ``reset_timed`` at seed 121 without ``+pf_enable`` pass in
both simulators. We added no other release run with ``+pf_enable`` to the
list, since none sends a hardware prefetch.

Formal
------

We prove block properties on the formal build of the top (the formal column
of Marikina-L1D interface, Parameters and builds). The RAM wrapper runs its
behavioural model, so the tag and data RAMs are memories with free initial
contents. ``make formal`` runs every task of ``formal/proofs.list`` with
SymbiYosys, which reads the design through Yosys's ``read_slang``, and prints
one line per task with its engine, depth, wall-clock and CPU time, and the
step at which each cover was reached. Each task may take 900 s
(``FORMAL_TIMEOUT``). Only a completed proof passes. A task marked
``known-issue`` that fails is reported without failing the run, and fails it
once it passes.

The properties live in one checker, ``mkl1_props``, which
``formal/mkl1_props_bind.sv`` binds into every ``mkl1_top``. It reads the line
state flops, the tag RAMs, the MSHRs and the link credit counters through the
hierarchy, so no design file is changed. In the proofs each property is an
immediate assertion over small monitor registers. In simulation the same
checker carries them as concurrent assertions, and the top-level testbench
binds it in every test. The design's own concurrent assertions are left out
of the proofs (``MKL1_NO_SVA``), because the proof front end takes none of
them. ``DirtyKept`` and ``DirtyOnce`` name the snoop table's and the
write-back buffers' states by their encodings, so a change of those encodings
needs the checker changed with it.

Harness
~~~~~~~

The harness ``formal/mkl1_formal_top.sv`` drives every input freely within
these rules of Marikina-L1D interface:

- ``rst_ni`` is low in the first cycle only, and ``l2_active_i`` may rise at
  any time and then stays high.
- The core presents legal threads, operations and AMO functions, and a thread
  presents nothing from the cycle after its park outcome up to and including
  its wake. Data, masks, sizes and addresses are free.
- APB transfers follow setup and access with address and data held, and every
  register may be written.
- The home returns a credit on an L1-to-L2 link only while both activity
  signals are high and it holds fewer than two of that link's credits out,
  sends on an L2-to-L1 link only on a credit it holds, and sinks every
  message at once.
- The home answers each MSHR request once: ReadShared with CompData S or E,
  ReadUnique with CompData M, and CleanUnique with CompData M or, while it has
  sent no SnpUnique since reset, with Comp. A data transfer is beat 0 then
  beat 1. A write-back buffer's request gets one WbAck at any later time.
- At most one snoop is outstanding, no snoop goes to a line from its CompData
  or Comp until the CompAck, and no CompData or Comp leaves for a line whose
  snoop is unanswered.

The last two rules are the home's obligations that the line, MSHR and single
writer properties need. Every task runs with the full set.

The peer cache is abstract. For one watched line the checker keeps the state
that the home has granted this cache and not yet taken back. Whatever the home
has not granted here, the peer may hold, so single writer or multiple readers
holds exactly when this cache never holds more than its grant. The watch takes
the line of the next ReadShared or ReadUnique while no line is watched, and
ends once the grant is back to I with no request open and no dirty copy of the
line held.

Scripted starts
~~~~~~~~~~~~~~~

Some cases lie deeper than the proofs from reset can reach: a dirty
eviction, a trained prefetch stream and a full write-half queue. The tasks for
them start from the end of a fixed run instead.
``formal/mkl1_formal_start.sv`` wraps the harness above and drives the core,
the APB master and the home for the first cycles of the run. Its parameter
``Start`` picks the run (``StartEviction``, ``StartStream`` or ``StartSide``,
from ``formal/mkl1_formal_pkg.sv``), and the task sets it with read_slang's
``-G``. During the run the home returns every request and response credit
that the rules allow (and data credits in the stream run only), answers the lowest pending MSHR with CompData (S for
ReadShared, M otherwise) as soon as it holds a data credit, acknowledges a
WriteBack at once and sends no snoop.

The proof script simulates the run with the harness's assumptions as
assertions, so a run that breaks a rule stops the task, and keeps the final
state as the initial state of the proof. The RAMs and the flops without reset
start at zero, which is one legal choice of their free contents, so the start
state is reachable and a failure from it is real. ``StartRunDone`` asserts at
the first step that the run has ended. Every input is free from there, and
the depths of these tasks count steps from the end of the run.

.. list-table::
   :header-rows: 1

   * - ``Start``
     - cycles
     - run
     - start state
   * - ``StartEviction``
     - 31
     - Thread 0 stores to line A. Once A is dirty, thread 1 loads line B and
       then line C, all in set 0.
     - A dirty and marked for eviction, B clean in the other way, thread 1
       parked on the miss of C, and no data credit, so the proof decides when
       the eviction's data may leave and whether a snoop to A comes before,
       during or after it. ``StartWatched`` and ``StartDirty`` assert that A
       is watched and dirty.
   * - ``StartStream``
     - 52
     - ``PREFETCH_CTRL`` turns thread 0's prefetcher on at distance 8, and
       thread 0 loads word 0 of lines 0 to 3 of one page, each once the miss
       before it has filled.
     - Thread 0's stream confident, with the fourth load still waiting for
       its data (``StartEnabled``, ``StartConfident``).
   * - ``StartSide``
     - 34
     - Thread 0 stores a whole word to line A, and once the store has drained
       into the line in M, thread 1 loads line B of the same set. The home
       answers only the store's miss.
     - A in M and the ReadShared of B open.

The prefetcher needs four training misses of one thread, so no MainPrefetch
pass is reached within the depths that the proofs from reset can afford. In
the formal build a hardware prefetch needs one spare MSHR
(``prefetch_min_free`` of a build under eight MSHRs) and two free entries of
its thread's queue, which has two, so thread 0 sends its first prefetch only
after the fourth load has filled (Marikina-L1D interface, Hardware prefetch).

The side unit's write-half queue fills only after AMOs or SCs hit, which
needs a line in E or M. In the side run the harness cuts the queue to two
entries (``RmwWriteDepth`` of ``mkl1_pipe``, set by a ``defparam``), so that
two AMOs, or an AMO and a read half, can fill it. The other runs keep the
pipeline's eight entries.

Tasks
~~~~~

Proofs from reset are bounded model checks with ABC's ``bmc3``, except the two
outcome properties, which ABC's ``pdr`` proves unbounded. A depth counts
cycles from the first, reset cycle, and a property holds in every cycle below
it. The cover tasks run Yosys-SMTBMC with Bitwuzla and fail if a cover is not
reached within the depth. ``evict_aged_reach`` runs Boolector instead,
because with Bitwuzla it reached its cover at step 15 in two minutes but
then spent the rest of the 900 s limit writing the trace.

===========================  =========  =============  ========  ==================================
task                         depth      engine         start     properties or covers
===========================  =========  =============  ========  ==================================
``line_one_way``             19         bmc3           reset     ``LineOneWay``
``line_pending``             15         bmc3           reset     ``LinePendingOneWay``
``mshr_one_line``            16         bmc3           reset     ``MshrOneLine``
``credits_out``              18         bmc3           reset     ``CreditsOutKept``
``credits_in``               18         bmc3           reset     ``CreditsInKept``
``credits_limit``            18         bmc3           reset     ``CreditsInLimit``
``outcome``                  unbounded  pdr            reset     ``OutcomeOnTime``
``outcome_order``            unbounded  pdr            reset     ``OutcomeOrder``
``one_writer``               16         bmc3           reset     ``OneWriter``
``side_write``               18         bmc3           reset     ``SideWriteSparesRmw``
``word_lock``                16         bmc3           reset     ``SideWriteOwnsLine``,
                                                                 ``DataPassUnlocked``
``fill_s0``                  18         bmc3           reset     ``FillWritesInS0``
``evict_one_writer``         14         bmc3           eviction  ``OneWriter``
``evict_lines``              14         bmc3           eviction  ``LineOneWay``,
                                                                 ``LinePendingOneWay``,
                                                                 ``MshrOneLine``
``evict_credits``            14         bmc3           eviction  ``CreditsOutKept``,
                                                                 ``CreditsInKept``,
                                                                 ``CreditsInLimit``
``evict_dirty``              14         bmc3           eviction  ``DirtyKept``, ``DirtyOnce``
``reach_early``              9          smtbmc, cover  reset     ``ReachTaken``, ``OrderReached``,
                                                                 ``ReachWake``
``reach_fill``               13         smtbmc, cover  reset     ``ReachRequest``,
                                                                 ``ReachTwoMshrs``,
                                                                 ``ReachCompData``,
                                                                 ``WatchExclusive``
``reach_snoop``              13         smtbmc, cover  reset     ``ReachSnoopAnswer``
``reach_ack``                17         smtbmc, cover  reset     ``ReachCompAck``
``evict_reach``              12         smtbmc, cover  eviction  ``EvictWatchedLine``,
                                                                 ``EvictBufferTaken``,
                                                                 ``EvictDataLeft``,
                                                                 ``EvictSnoopAnswer``
``evict_refill``             12         smtbmc, cover  eviction  ``EvictFill``, ``EvictRefill``
``fill_spacing``             unbounded  pdr            reset     ``FillCompletionsSpaced``
``fill_holds``               induction  smtbmc         holds     ``FillHoldsWithinTable``, on thread
                             depth 20                            control alone
``prefetch_rules``           14         bmc3           prefetch  ``PrefetchNoOutcome``,
                                                                 ``PrefetchCounted``,
                                                                 ``ReservedWayNamed``,
                                                                 ``QuiescedPrefetchIdle``,
                                                                 ``HwMissHasRoom``,
                                                                 ``LastEntryLeft``,
                                                                 ``PrefetchGivenBack``
``reach_prefetch_pass``      14         smtbmc, cover  prefetch  ``PrefetchPass``, ``PrefetchDropped``
``reach_prefetch_miss``      14         smtbmc, cover  prefetch  ``PrefetchMiss``
``reach_prefetch_giveback``  14         smtbmc, cover  prefetch  ``PrefetchGivenBack``
``side_room``                14         bmc3           side      ``SideNoPushFull``,
                                                                 ``SideRoomKept``,
                                                                 ``SideMainWriteCounted``
``side_room_full``           12         smtbmc, cover  side      ``SideTakenFullMainWrite``,
                                                                 ``SideQueueFull``
``evict_aged``               16         bmc3           eviction  ``AgedPrefetchAsksGrant``, with
                                                                 ``PrefetchAge`` 2
``evict_aged_reach``         16         smtbmc, cover  eviction  ``AgedPrefetchAsksFull``, with
                                                                 ``PrefetchAge`` 2
``prefetch_unit``            induction  smtbmc         unit      ``OfferHasRoom``,
                             depth 4                             ``UnitMatchesModel``, the
                                                                 give-back properties and two
                                                                 lemmas, on the prefetcher alone
``reach_prefetch_unit``      13         smtbmc, cover  unit      the give-back and hold cases
===========================  =========  =============  ========  ==================================

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - ``LineOneWay``
     - no two valid ways of a set hold the same tag
   * - ``LinePendingOneWay``
     - the line of a valid MSHR is valid in no way of its set but the MSHR's
       own
   * - ``MshrOneLine``
     - no two valid MSHRs hold the same line
   * - ``CreditsOutKept``
     - on each L1-to-L2 link the block's credit count plus the message on the
       wire equals the credits returned minus the messages received
   * - ``CreditsInKept``
     - on each L2-to-L1 link the credits the home holds plus the credit pulse
       on the wire equal the receiver's granted count
   * - ``CreditsInLimit``
     - each receiver's granted count stays within its free entries, and those
       within the link's capacity (4, 4 beats, 4)
   * - ``OutcomeOnTime``
     - an outcome comes exactly three cycles after each taken request, for its
       thread, and at no other time
   * - ``OutcomeOrder``
     - after a park or replay outcome, every request of its thread taken since
       the stopped request replays, and so does one taken in the outcome's
       own cycle
   * - ``OneWriter``
     - a valid way holding the watched line means the home has granted it,
       and E or M there means the home has granted E or M
   * - ``DirtyKept``
     - once the watched line has a dirty copy here (a way in M not copied by a
       WriteClean since its last write, a write-back buffer that owes its
       data, or a snoop answer that owes its data), a cycle without one comes
       only right after the line's last data beat to the L2, or after a tag
       parity error, which drops a dirty line by design
   * - ``DirtyOnce``
     - no two write-back buffers hold the watched line's data for a WriteBack,
       and none does while a way holds the line in M without the evicting mark
   * - ``SideWriteSparesRmw``
     - no side write goes to the word, in its way, that an aligned SC or AMO
       in S1 or S2 has read, unless that pass replays or parks
   * - ``SideWriteOwnsLine``
     - a drain or the write half of an SC or AMO writes only a way that holds
       its line in E or M in that cycle (scrubs are left out)
   * - ``DataPassUnlocked``
     - a snoop data pass reads the data banks only while no word lock is held
       in its set
   * - ``FillWritesInS0``
     - a fill with data that the pipeline takes writes its line into the data
       array, at its set and way, in the same cycle
   * - ``SideNoPushFull``
     - the write-half queue is never pushed while it is full, even in a cycle
       that pops it
   * - ``SideRoomKept``
     - the queued write halves, the pushes in flight and the registered ready
       together never exceed the queue's depth (Marikina-L1D architecture,
       Write-half room)
   * - ``SideMainWriteCounted``
     - a write half from S2 comes only from an AMO or SC pass that the room
       count held
   * - ``ScHoldKept``
     - a fill hold on the line of an SC parked on its miss or upgrade stays
       until that SC is back in S2, it completes, or the hold's 16 cycles are
       up (simulation only)
   * - ``HwMissHasRoom``
     - a hardware prefetch miss reaches the miss queue only while its thread
       has ``MqMinFreeEntries`` free entries and ``prefetch_min_free`` MSHRs
       are spare, both as registered at the end of the cycle before
   * - ``LastEntryLeft``
     - a hardware prefetch miss or a store's ownership request reaches the
       miss queue only under the same thread room, so it never takes one of
       the thread's last ``MqMinFreeEntries - 1`` entries
   * - ``PrefetchGivenBack``
     - S2 raises the give-back exactly for a MainPrefetch pass that it drops
       for room alone, and the give-back carries the thread and line that
       the pipeline took two cycles before
   * - ``AgedPrefetchAsksGrant``
     - once a prefetch has waited ``PrefetchAge`` cycles for an MSHR and no
       longer waits for a write-back buffer, the miss queue asks for a
       grant, whatever the MSHR room, and offers no prefetch that has
       neither aged nor been joined
   * - ``OfferHasRoom``
     - the prefetcher offers a thread's candidate only while the rooms shown
       in the cycle before, less the takes of the three cycles before (of
       the thread, and of every thread for the MSHRs), meet both limits
   * - ``UnitMatchesModel``
     - the prefetcher's offer, its candidate and its idle threads equal those
       of the stream table model in every cycle
   * - ``GivebackLineKept``
     - after a give-back that lowers its entry's count, every offer of that
       thread in the entry's page is the line given back, until that line is
       taken or an event of the thread or a clear enable ends the watch
   * - ``GivebackLineOffered``
     - while that watch is open, the prefetcher offers the line given back
       in every cycle in which the model offers it
   * - ``DisabledGivebackIgnored``, ``RenewedGivebackIgnored``,
       ``CancelledGivebackIgnored``, ``ZeroCountGivebackIgnored``
     - once a give-back of a thread has been ignored for that reason (its
       thread disabled, its entry renewed, its take cancelled by an earlier
       give-back, or a count of zero), the thread's offers and idle flag
       equal the model's in every later cycle


A way whose stored tag fails parity never hits (Marikina-L1D interface,
Errors), so ``LineOneWay``, ``LinePendingOneWay`` and ``OneWriter`` count it
as holding no line. A way under an upgrade is the exception. While an MSHR
in SM_A names it, or that MSHR has its Comp and waits for its fill, the way
keeps the MSHR's line whatever its stored tag. A way whose tag passes
parity counts exactly as before. Only an error planted in simulation makes
a bad tag, because the design writes every tag with its parity, so the
proofs check these three properties on good tags alone.

The room properties rebuild the rooms from the miss queue's entries and the
MSHRs, as Marikina-L1D unit interfaces, section Miss queues and MSHRs, defines
the registers: a thread's entries valid in the cycle before or in this one,
and the MSHRs free in the cycle before less the primaries queued then and the
primary that arrived then. They do not read ``mq_free`` or ``mshr_spare``.
``PrefetchGivenBack`` takes the drop reasons other than room from the lookup
results that S2 hands its prefetch decision (hit, state, conflict, parity
error, join, evicting line and victim), so it checks the room and the record
of the pass, not the lookup. In simulation it is written as two concurrent
assertions, one with the take two cycles back through ``$past``.

The four rules that the pipeline model of Marikina-L1D protocol needed are
``ScHoldKept``, ``SideWriteSparesRmw``, ``SideWriteOwnsLine`` with
``DataPassUnlocked``, and ``FillWritesInS0``. ``DataPassUnlocked`` counts as
word locks the SC and AMO passes in S1 and S2 and the side unit's list of
words read and not yet written back, which it reads from the design. Both
word lock properties fail on a copy of the design whose arbiter ignores the
locks in a data pass's set.

Covers
~~~~~~

The cover tasks show the traffic that the proofs reach. Only ``reach_early``
and ``side_room_full`` run the full harness. The others narrow it, because a cover found with fewer
free inputs is still a run of the full harness:

- ``MKL1_NARROW_TRAFFIC`` keeps the APB master idle, brings the L2 side up at
  once and sends only doubleword accesses to word 0 of two lines of set 0
  (``reach_fill``, ``reach_snoop``, ``reach_ack``)
- ``MKL1_NO_CORE`` also keeps the core idle (``reach_snoop``)
- ``MKL1_ONE_LOADER`` lets only thread 0 load, from one line (``reach_ack``)
- ``MKL1_QUIET_AFTER_START`` keeps the core and the APB master idle after a
  scripted start (``evict_reach``, ``evict_refill``, ``reach_prefetch_miss``),
  and with ``MKL1_CORE_AFTER_START`` only the APB master
  (``reach_prefetch_pass``, ``reach_prefetch_giveback``,
  ``evict_aged_reach``)
- ``MKL1_NO_SNOOP_AFTER_START`` keeps the snoop link idle after the start
  (the three ``reach_prefetch_*`` tasks and ``evict_aged_reach``)

The prefetcher now offers a candidate only while both rooms hold after the
passes already in the pipeline, so a pass is dropped only for something the
offer could not see, such as a demand miss that arrives meanwhile. With the
core idle after the trained start, ``PrefetchDropped`` was not reached
within 14 steps on the merged design, so the drop covers let the core run.

======================  ==============================================================
task                    step at which each cover is reached
======================  ==============================================================
``reach_early``         ``ReachTaken`` 4, ``OrderReached`` 8, ``ReachWake`` 8
``reach_fill``          ``ReachRequest`` 9, ``ReachTwoMshrs`` 10, ``ReachCompData`` 11,
                        ``WatchExclusive`` 12
``reach_snoop``         ``ReachSnoopAnswer`` 12
``reach_ack``           ``ReachCompAck`` 16
``evict_reach``         ``EvictWatchedLine`` 5, ``EvictBufferTaken`` 5,
                        ``EvictDataLeft`` 7, ``EvictSnoopAnswer`` 7
``evict_refill``        ``EvictFill`` 9, ``EvictRefill`` 9
``side_room_full``      ``SideTakenFullMainWrite`` 3, ``SideQueueFull`` 5
``evict_aged_reach``    ``AgedPrefetchAsksFull`` 15
``reach_prefetch``      ``PrefetchPass`` 9, ``PrefetchDropped`` 9 (``_pass``),
                        ``PrefetchMiss`` 9 (``_miss``), ``PrefetchGivenBack`` 9
                        (``_giveback``)
======================  ==============================================================

The proofs from reset at depth 18 therefore cover one miss with its fill, a
second busy MSHR, the snoops around them and the first CompAck, and those at
depth 15 and 16 end before the first CompAck. The ``evict_*`` proofs cover the
WriteBack of a dirty line, a snoop that takes its data from the write-back
buffer, the data leaving on the link and a second fill into the set, in every
order the free inputs allow, and four more cycles after the last of these.
The prefetch proofs cover the first MainPrefetch pass, its miss, and a pass
dropped for room with its give-back, each in S2 at step 9, and five cycles
after them.

Prefetch rules on the merged design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the tasks below with ``make formal FORMAL_LIST=...`` on the merged
design of the amended room, give-back and aging rules, at most two at a time
on a shared machine, so the wall-clock time is two to three times the CPU
time. The first run of ``reach_prefetch_pass``, with the core idle after the
start, did not reach ``PrefetchDropped`` (smtbmc, depth 14, 265 s) and
failed. The task now lets the core run, as the Covers section says. Every
task of ``formal/proofs.list`` but the write-half room tasks (``side_room``,
``side_room_full``) was run, and every one passed.

.. list-table::
   :header-rows: 1

   * - task
     - result
     - engine, depth
     - wall-clock
     - CPU
   * - ``prefetch_rules``
     - pass
     - bmc3, 14 from the trained start
     - 446 s
     - 225 s
   * - ``reach_prefetch_pass``
     - pass
     - smtbmc, 14 from the trained start
     - 320 s
     - 178 s
   * - ``reach_prefetch_miss``
     - pass
     - smtbmc, 14 from the trained start
     - 146 s
     - 101 s
   * - ``reach_prefetch_giveback``
     - pass
     - smtbmc, 14 from the trained start
     - 358 s
     - 143 s
   * - ``mshr_one_line``
     - pass
     - bmc3, 16 from reset
     - 248 s
     - 92 s
   * - ``line_pending``
     - pass
     - bmc3, 15 from reset
     - 232 s
     - 78 s
   * - ``one_writer``
     - pass
     - bmc3, 16 from reset
     - 170 s
     - 99 s
   * - ``outcome_order``
     - pass
     - pdr, unbounded from reset
     - 138 s
     - 75 s
   * - ``evict_lines``
     - pass
     - bmc3, 14 from the eviction start
     - 117 s
     - 81 s
   * - ``outcome``
     - pass
     - pdr, unbounded from reset
     - 116 s
     - 62 s
   * - ``evict_credits``
     - pass
     - bmc3, 14 from the eviction start
     - 138 s
     - 81 s
   * - ``evict_dirty``
     - pass
     - bmc3, 14 from the eviction start
     - 229 s
     - 109 s
   * - ``evict_one_writer``
     - pass
     - bmc3, 14 from the eviction start
     - 228 s
     - 107 s
   * - ``fill_s0``
     - pass
     - bmc3, 18 from reset
     - 135 s
     - 64 s
   * - ``credits_out``
     - pass
     - bmc3, 18 from reset
     - 152 s
     - 71 s
   * - ``credits_in``
     - pass
     - bmc3, 18 from reset
     - 152 s
     - 76 s
   * - ``credits_limit``
     - pass
     - bmc3, 18 from reset
     - 157 s
     - 78 s
   * - ``line_one_way``
     - pass
     - bmc3, 18 from reset
     - 125 s
     - 79 s
   * - ``word_lock``
     - pass
     - bmc3, 16 from reset
     - 125 s
     - 82 s
   * - ``side_write``
     - pass
     - bmc3, 18 from reset
     - 85 s
     - 78 s
   * - ``fill_spacing``
     - pass
     - pdr, unbounded from reset
     - 77 s
     - 75 s
   * - ``fill_holds``
     - pass
     - smtbmc, induction of depth 20
     - 14 s
     - 18 s
   * - ``reach_early``
     - pass
     - smtbmc, 9 from reset
     - 64 s
     - 63 s
   * - ``reach_fill``
     - pass
     - smtbmc, 13 from reset
     - 200 s
     - 197 s
   * - ``reach_snoop``
     - pass
     - smtbmc, 13 from reset
     - 61 s
     - 62 s
   * - ``reach_ack``
     - pass
     - smtbmc, 17 from reset
     - 329 s
     - 330 s
   * - ``evict_reach``
     - pass
     - smtbmc, 12 from the eviction start
     - 93 s
     - 96 s
   * - ``evict_refill``
     - pass
     - smtbmc, 12 from the eviction start
     - 140 s
     - 140 s


Each new property of ``prefetch_rules`` fails on a copy of ``rtl/`` with one
line changed, in that task at depth 14, and each faulty run took two to four
minutes. The design itself was not changed. The fault against
``AgedPrefetchAsksGrant`` is under Aging of a queued prefetch.

.. list-table::
   :header-rows: 1

   * - fault on the copy
     - property that failed
     - step
   * - ``mkl1_pipe_s2_pf``: ``giveback_o = fetchable && !room`` becomes
       ``1'b0``
     - ``PrefetchGivenBack``
     - 9
   * - ``mkl1_pipe_s2_core``: a missing store's ownership request no longer
       waits for ``own_room_i``
     - ``LastEntryLeft``
     - 4
   * - ``mkl1_pipe_s2_pf``: the pass's room no longer needs its thread's
       room (``room = mshr_room_i``)
     - ``HwMissHasRoom``
     - 10
   * - ``mkl1_pipe_s2_pf``: the pass's room no longer needs the MSHR room
       (``room = thread_room_i[thread_i]``)
     - ``HwMissHasRoom``
     - 9

In every faulty run ABC's ``bmc3`` reported the failing output, and
SymbiYosys then stopped with an error while writing the trace (Marikina-L1D
known issues, Formal). We named the property from the output number and the
model's witness map.

Scripted starts on one harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran every task from a scripted start on the one start harness,
``formal/mkl1_formal_start.sv``, with ``make formal FORMAL_LIST=...
FORMAL_JOBS=2``, at the depths of the Tasks table, while the
machine had a load average of about 30. Every one passed, and every cover
was reached at the same step as before (Covers table). The CPU times lie
between 5 percent below and 30 percent above those of the merged-design run,
on a busier machine.

.. list-table::
   :header-rows: 1

   * - task
     - result
     - engine, depth from the start
     - wall-clock
     - CPU
   * - ``prefetch_rules``
     - pass
     - bmc3, 14
     - 509 s
     - 247 s
   * - ``reach_prefetch_pass``
     - pass
     - smtbmc, 14
     - 472 s
     - 232 s
   * - ``reach_prefetch_giveback``
     - pass
     - smtbmc, 14
     - 315 s
     - 145 s
   * - ``reach_prefetch_miss``
     - pass
     - smtbmc, 14
     - 211 s
     - 111 s
   * - ``evict_refill``
     - pass
     - smtbmc, 12
     - 341 s
     - 175 s
   * - ``evict_dirty``
     - pass
     - bmc3, 14
     - 240 s
     - 124 s
   * - ``evict_one_writer``
     - pass
     - bmc3, 14
     - 208 s
     - 109 s
   * - ``evict_credits``
     - pass
     - bmc3, 14
     - 168 s
     - 92 s
   * - ``evict_lines``
     - pass
     - bmc3, 14
     - 166 s
     - 96 s
   * - ``evict_reach``
     - pass
     - smtbmc, 12
     - 161 s
     - 91 s
   * - ``side_room``
     - pass
     - bmc3, 14
     - 121 s
     - 71 s
   * - ``side_room_full``
     - pass
     - smtbmc, 12
     - 57 s
     - 47 s

Faults against the other prefetch properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each fault below was planted in a copy of ``rtl/`` and run as
``prefetch_rules`` on the one start harness, at depth 14 from the trained
start, with only the group of its property selected (``MKL1_PROPS``). Every
run failed on its property, and each took about two minutes. As with the
faults above, ABC's ``bmc3`` reported the failing output and SymbiYosys then
stopped with an error while writing the trace, so we named the property from
the output number and the model's witness map.

.. list-table::
   :header-rows: 1

   * - fault on the copy
     - property that failed
     - step
   * - ``mkl1_pipe_s2``: ``outcome_valid_o = kind_i == MainCore`` becomes
       ``kind_i inside {MainCore, MainPrefetch}``, so a MainPrefetch pass
       gives a core outcome
     - ``PrefetchNoOutcome``
     - 9
   * - ``mkl1_pipe_s2_pf``: ``events_o.drop = pass_i && !miss_go_o`` gains
       ``&& !giveback_o``, so a pass dropped for room is counted as neither
       sent nor dropped
     - ``PrefetchCounted``
     - 9
   * - ``mkl1_pipe_s2``: a MainPrefetch pass reserves its victim when it
       gives its line back (``victim_go = pf_victim_go || pf_giveback``),
       with no miss sent
     - ``ReservedWayNamed``
     - 10
   * - ``mkl1_top``: ``pf_idle = pf_cand_idle & ~pf_busy`` loses
       ``& ~pf_busy``, so a thread counts as quiesced with a pass in S0 to S2
     - ``QuiescedPrefetchIdle``
     - 9

Aging of a queued prefetch
~~~~~~~~~~~~~~~~~~~~~~~~~~

No proof reaches 64 cycles, so the aging rule is proved on the formal build
with the age cut to two cycles: the start harness passes ``PrefetchAge`` 2 to
``mkl1_top``, whose default is ``PrefetchAgeCycles`` (64), and the checker
takes the same parameter through the bind. The tasks start at the eviction,
because a kept prefetch is granted in the first cycle it can be unless a
more urgent miss is released in that cycle or it waits for a write-back
buffer (Marikina-L1D known issues, Checks that leave gaps). From the
eviction start a prefetch of line A can wait while A's WriteBack is open,
and the proof decides whether the home returns the data credit and the
WbAck before or after the prefetch has aged.

``AgedPrefetchAsksGrant`` counts the cycles of each queued primary from its
entry in the miss queue, as the miss queue's own counter does, so a
prefetch counts as aged in cycle c + 3 if its miss arrived in cycle c. It
reads the class of an entry from the miss queue's encoding
(``ClassPrefetch`` is 2), so a change of that encoding needs the checker
changed with it. ``AgedPrefetchAsksFull`` covers an aged prefetch that asks
while both MSHRs are busy and nothing else waits, which a prefetch that had
not aged could not do.

.. list-table::
   :header-rows: 1

   * - task
     - result
     - engine, depth from the start
     - wall-clock
     - CPU
   * - ``evict_aged``
     - pass
     - bmc3, 16
     - 154 s
     - 88 s
   * - ``evict_aged_reach``
     - pass, ``AgedPrefetchAsksFull`` at step 15
     - smtbmc, 16
     - 131 s
     - 108 s

On a copy of ``rtl/`` whose miss queue no longer counts an aged prefetch as
an ownership candidate (``|| aged[t*MqDepth+e]`` taken out of
``own_cand``), ``evict_aged`` failed on ``AgedPrefetchAsksGrant`` at step
15, named as above from ABC's output and the witness map.

Bad tags in the line properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pf_stress_errors_alias`` plants tag errors that make a way's tag equal
to another way's tag of its set, and ``LineOneWay`` failed on it while the
checker counted every valid way by its tag bits alone. With the parity
rule of Properties these tests passed in both simulators at the seeds of
``dv/tests/top.list``: ``pf_stress_errors``, ``pf_stress_errors_alias``,
the eight ``err_tag_*`` runs (bad tags on clean, dirty and upgrading
lines, in both builds), ``err_reset`` in both builds, ``parity_owned``,
``room_aged_prefetch`` and ``room_aged_busy``.

The rule must not hide a real second copy. We planted the fault below in a
copy of ``rtl/`` as a deliberate test bug and ran ``line_one_way`` on it
with the present checker. The run reports the failing output, and
SymbiYosys then stops with an error while writing the trace (Marikina-L1D
known issues, Formal). ``LineOneWay`` is the only assertion of that task in
the model's witness map.

.. list-table::
   :header-rows: 1

   * - fault on the copy
     - depth
     - result
   * - ``mkl1_miss_queue``: ``arrive_follower = arrive_mshr_hit_i ||
       (|pending_hit)`` loses ``arrive_mshr_hit_i``, so a miss that reaches
       the queue after an MSHR has taken its line is not joined to that
       MSHR and becomes a second primary of the line
     - 18
     - pass (61 s of CPU time), because the second copy appears only at
       step 18
   * - the same
     - 19
     - ``LineOneWay`` fails at step 18 (100 s of CPU time)

``line_one_way`` therefore runs at depth 19, one step deeper than the other
proofs from reset.

Prefetcher unit alone
~~~~~~~~~~~~~~~~~~~~~

The give-back and offer rules of ``mkl1_prefetch`` are proved on the unit
alone (``formal/mkl1_formal_prefetch_unit.sv``), with two threads, two MSHRs
and queues of four entries, so that a thread's room can sit below, at and
above its limit with passes in flight. Every input is free within the port
rules of Marikina-L1D unit interfaces, section Prefetcher: one reset in the
first cycle, enables of the two threads only, a distance of 1 to 8, rooms
within the queue depth and the MSHR count, and a give-back only in the S2
cycle of a take, carrying that take's thread and line.

The harness holds a model of the stream table written from that section,
with its entries, older bits, candidate registers, both round robin
pointers, take records and room holds. A take record keeps what has made
the take stale so far (a clear enable, a new stride, a new page, or a
give-back that met the take). The properties compare the unit's ports
(``cand_valid_o``, ``cand_o``, ``idle_o``) with the model, with the port
history, or with the line of the give-back itself.

``prefetch_unit`` proves every property unbounded by k-induction of depth 4.
Two lemmas make the properties inductive. ``ModelTracksUnit`` states that the
unit's registers hold the model's state, and it is the only check that reads
the unit's registers. ``ModelConsistent`` states the model's own invariants
(the pointer at ``last + (count + 1) * stride``, a waiting candidate at its
entry's next line and in its page, different pages in a thread's entries, an
open watch at its entry's next line) and that the port history agrees with
the model's take records. ``ModelTracksUnit`` names the unit's registers, so
a change of them needs the lemma changed with it. A bounded run of
``UnitMatchesModel`` alone took 44 s for step 8 with ``bmc3`` and longer for
each step after, so we chose induction.

A give-back of a take whose entry was renewed since the take always meets a
count of zero, because a renewed entry is offered again only after two more
stride matches. Its stale test therefore shows at the ports only when the
count test is also missing. A give-back of a disabled thread's take meets an
empty entry, or a new entry whose next event with a nonzero delta renews it
and clears any count the give-back left, so no fault in the give-back logic
alone shows at the ports. A copy whose give-back skips the enable and
entry-valid tests passed ``DisabledGivebackIgnored`` to depth 16 (narrowed,
as below). A copy without the renewal tests alone showed no failure of
``RenewedGivebackIgnored`` up to step 13 and ran out of its 900 s on step 14.
``DisabledGivebackIgnored`` fails on a fault that keeps a disabled thread's
entries.

Each fault below was planted as a deliberate test bug in a copy of
``rtl/mkl1_prefetch.sv``, never in the design, and run as a bounded check of
the one property, 16 deep, without the lemmas. The runs marked narrowed let
only thread 0 train, on two pages, which keeps every trace a run of the full
harness (``MKL1_UNIT_NARROW``). The full harness on the cancelled-take fault
had passed step 12 and was still on step 13 when we stopped it.

.. list-table::
   :header-rows: 1

   * - fault on the copy
     - property that failed
     - step
   * - the MSHR hold counts the takes of the last two cycles only
       (``s2_take_q`` left out of ``passes``)
     - ``OfferHasRoom``
     - 10
   * - a candidate is filled at confidence 1
     - ``UnitMatchesModel``
     - 6
   * - a give-back no longer empties its entry's waiting candidate register
       (``given_back`` left out of ``cancel``)
     - ``GivebackLineKept``
     - 10
   * - a give-back moves the pointer back but leaves the count
     - ``GivebackLineOffered``
     - 11
   * - a take that met a give-back of its entry stays live
     - ``CancelledGivebackIgnored``
     - 14, narrowed
   * - the give-back ignores a renewal and a count of zero
     - ``RenewedGivebackIgnored``
     - 11, narrowed
   * - the give-back ignores a count of zero
     - ``ZeroCountGivebackIgnored``
     - 10
   * - a clear enable no longer empties the thread's entries
     - ``DisabledGivebackIgnored``
     - 10, narrowed

We ran both tasks with ``make formal FORMAL_LIST=...`` on one job, on a
machine shared with other runs. Every cover of ``reach_prefetch_unit`` was
reached: ``ReachThreadHeld`` and
``ReachMshrHeld`` at step 7, the applied give-back (alone, with a take of its
entry, with a stride match, and with the waiting candidate taken back), the
give-back at a count of zero and the three stale give-backs of a new stride,
a new page and a clear enable at step 9, and ``ReachStaleCancelled`` and
``ReachLineTakenAgain`` at step 11.

.. list-table::
   :header-rows: 1

   * - task
     - result
     - engine, depth
     - wall-clock
     - CPU
   * - ``prefetch_unit``
     - pass
     - smtbmc, induction of depth 4
     - 117 s
     - 78 s
   * - ``reach_prefetch_unit``
     - pass
     - smtbmc, 13 from reset
     - 26 s
     - 16 s

Time of make formal
~~~~~~~~~~~~~~~~~~~

We ran the whole of ``make formal`` once on the present design and checker,
with ``FORMAL_JOBS=2`` on the shared machine while its load average was 15
to 30. All 32 tasks passed, and every cover was reached at the step that
the Covers table gives. The step took 1,973 s of wall-clock time and
3,069 s of CPU time, and its longest task, ``reach_ack``, took 432 s of the
900 s that each task may take. The step has not been timed on 8 cores since
the CI run that took 534 s, before the two aging tasks were added. The
two tasks of the prefetcher unit were added after this run and were timed
alone (Prefetcher unit alone).

.. list-table::
   :header-rows: 1

   * - task
     - engine, depth
     - wall-clock
     - CPU
   * - ``reach_ack``
     - smtbmc, 17
     - 432 s
     - 308 s
   * - ``evict_reach``
     - smtbmc, 12
     - 161 s
     - 102 s
   * - ``reach_fill``
     - smtbmc, 13
     - 296 s
     - 195 s
   * - ``evict_refill``
     - smtbmc, 12
     - 320 s
     - 194 s
   * - ``word_lock``
     - bmc3, 16
     - 147 s
     - 84 s
   * - ``mshr_one_line``
     - bmc3, 16
     - 162 s
     - 91 s
   * - ``one_writer``
     - bmc3, 16
     - 192 s
     - 109 s
   * - ``line_pending``
     - bmc3, 15
     - 138 s
     - 79 s
   * - ``reach_snoop``
     - smtbmc, 13
     - 83 s
     - 52 s
   * - ``evict_one_writer``
     - bmc3, 14
     - 154 s
     - 103 s
   * - ``evict_dirty``
     - bmc3, 14
     - 132 s
     - 99 s
   * - ``evict_lines``
     - bmc3, 14
     - 100 s
     - 84 s
   * - ``evict_credits``
     - bmc3, 14
     - 80 s
     - 71 s
   * - ``credits_in``
     - bmc3, 18
     - 57 s
     - 59 s
   * - ``credits_limit``
     - bmc3, 18
     - 56 s
     - 63 s
   * - ``line_one_way``
     - bmc3, 19
     - 73 s
     - 82 s
   * - ``side_write``
     - bmc3, 18
     - 48 s
     - 56 s
   * - ``fill_s0``
     - bmc3, 18
     - 49 s
     - 58 s
   * - ``outcome_order``
     - pdr, unbounded
     - 66 s
     - 76 s
   * - ``outcome``
     - pdr, unbounded
     - 48 s
     - 56 s
   * - ``credits_out``
     - bmc3, 18
     - 53 s
     - 61 s
   * - ``reach_early``
     - smtbmc, 9
     - 43 s
     - 47 s
   * - ``fill_spacing``
     - pdr, unbounded
     - 46 s
     - 55 s
   * - ``fill_holds``
     - smtbmc, induction of depth 20
     - 8 s
     - 13 s
   * - ``reach_prefetch_pass``
     - smtbmc, 14
     - 169 s
     - 171 s
   * - ``reach_prefetch_miss``
     - smtbmc, 14
     - 88 s
     - 89 s
   * - ``reach_prefetch_giveback``
     - smtbmc, 14
     - 108 s
     - 108 s
   * - ``prefetch_rules``
     - bmc3, 14
     - 270 s
     - 192 s
   * - ``side_room``
     - bmc3, 14
     - 55 s
     - 61 s
   * - ``side_room_full``
     - smtbmc, 12
     - 42 s
     - 45 s
   * - ``evict_aged``
     - bmc3, 16
     - 72 s
     - 83 s
   * - ``evict_aged_reach``
     - smtbmc, 16
     - 117 s
     - 123 s

Mutants
-------

``dv/mutants/mutants.tsv`` holds 54 one-line faults, each planted as a
deliberate test bug in a copy of ``rtl/`` and never in the design. A row gives
its file and line, whether the line is control or data (27 of each), the
operator, the old and new text, the test that must catch it and its CI mark.
``dv/mutants/draw.py`` draws lines with ``shuf`` from a fixed random source
and picks each fault from a fixed list of operators. A row leaves the table
only when its mutant does not build or its line is gone, and a later draw
only adds rows.

Rows 1 to 39 were drawn across the units before the prefetcher. Rows 40 to 52
were drawn afterwards, one draw per unit, in the prefetcher, its S2 pass, the
prefetched bits, and the lines of the miss queue and the arbiter that the
amended room rules changed. For the last two, ``draw.py --changed-since
e711998`` keeps only lines that differ from the design before the amended miss
queue and write-half room were merged. Row 44 (the S2 pass's miss kind stuck
at zero) left the table because an enum output set to ``'0`` does not build,
and row 52 was drawn in the same unit in its place.

Rows 53 to 64 were drawn in the other files that the prefetcher and the
amended room rules changed: the side unit, the S2 stage, its hazard part and
the MSHRs. ``draw.py --changed-since d878cca`` keeps only the lines that
differ from the design before the prefetcher was merged, and ``--data`` sets
how many of a draw's rows come from data lines. We drew 8 data rows and 4
control rows, so that the table holds as many rows of each kind. The S2 core
part changed in one line, an ``end else if`` that the script never draws, so
it has no new row. The table was committed before any of these rows ran.

.. list-table::
   :header-rows: 1

   * - rows
     - unit
     - control
     - data
   * - 40 to 43
     - ``mkl1_prefetch``
     - 40, 41
     - 42, 43
   * - 45, 52
     - ``mkl1_pipe_s2_pf``
     - 52
     - 45
   * - 46, 47
     - ``mkl1_line_prefetched``
     - 46
     - 47
   * - 48, 49
     - ``mkl1_miss_queue`` (changed lines)
     - 48
     - 49
   * - 50, 51
     - ``mkl1_pipe_arb`` (changed lines)
     - 50
     - 51
   * - 53 to 56
     - ``mkl1_pipe_rmw`` (changed lines)
     - 53
     - 54, 55, 56
   * - 57 to 61
     - ``mkl1_pipe_s2`` (changed lines)
     - 57
     - 58, 59, 60, 61
   * - 62
     - ``mkl1_pipe_s2_hazard`` (changed lines)
     - 62
     -
   * - 63, 64
     - ``mkl1_mshr`` (changed lines)
     - 63
     - 64

An edit above a row's line moves it. The row is then moved to the nearest
line with its old text, which the runner also does when it plants a row
whose line has moved, and prints. The miss queue, write-half room and
prefetcher changes moved 16 rows in this way (2, 3, 7, 9, 10, 12, 16, 21,
23, 31, 32, 34, 35, 36, 38 and 39). The formatter realigned the line of row
1 (``written_valid_o`` of the side unit), so the row takes its present
spacing in its old and new text with the same statement and fault. The
``PrefetchAge`` parameter of the miss queue later moved rows 48 and 49 down
by four lines, and no other row's line changed.

``make mutants`` runs every row marked ``yes`` or ``waived`` with
``dv/mutants/run_mutants.sh``. It applies each row to its own copy, runs each
row's test on the unchanged design and on the copy, ``MUTANT_JOBS`` runs at a
time with the equivalence proofs started first, and then prints one line per
row in table order and a summary. A row is judged only when its test passes
on the unchanged design. A build error or a wall-clock time-out is no kill,
while the testbench's cycle watchdog is. The runner prints the line it
planted on whenever that differs from the line the row names. ``MUTANT_SELECT``
takes a list of row ids instead of the rows marked for CI, or ``all``.

A row whose test is ``eqy`` is settled by an eqy proof that the mutated module
equals the design's (``dv/mutants/m<id>.eqy``), and a row whose test is
``sby`` by a SymbiYosys proof on the mutated module (``dv/mutants/m<id>.sby``,
with its property bound in by ``dv/mutants/m<id>_check.sv``). A script that
needs the units around the module reads the whole mutated copy from the
``design.f`` that the runner writes. Only a completed proof counts. A
``waived`` row runs its test and is reported as waived if it survives.

Results
~~~~~~~

Every row is marked for CI, so ``make mutants`` runs the whole table. Its
last run was in the team simulator on the present design, the one with the
``PrefetchAge`` parameter, and the present testbench, whose port monitor
takes a request that only a store waiting for room waits on as of unclear
cause. It ran with ``MUTANT_JOBS=2`` and one eqy worker
(``MUTANT_EQY_JOBS=1``) on the shared 8-core machine and took 607 s. Every
row was planted on the line it names and every baseline passed.

.. list-table::
   :header-rows: 1

   * - result
     - rows
     - count
   * - killed by a failed check, assertion or error message
     - every row not named below
     - 40
   * - killed by the cycle watchdog
     - 10, 19, 21, 27, 29, 32, 35, 61
     - 8
   * - proved equivalent
     - 9, 36, 43, 60
     - 4
   * - survived, waived
     - 8, 30
     - 2
   * - survived or not judged
     - none
     - 0

The rows first ran whole with ``make mutants MUTANT_SELECT=all
MUTANT_JOBS=2`` in the team simulator on the design with the prefetcher
merged, before the new tests. Every row was planted on the line it names.
Every baseline passed, 40 rows were killed, rows 9, 36 and 43 were proved
equivalent again, rows 8 and 30 survived as waived, and 9 of the new rows
survived the test that the
draw named for their unit (54 to 58 and 60 to 63). Rows 53, 59 and 64 were
killed by ``amo``, ``random_mix_1`` and ``merge``. Each survivor was then
given a test written from Marikina-L1D interface, or a proof, and the row
now names it. Run with ``make mutants MUTANT_SELECT=<ids>`` in the team
simulator, each is settled as below.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - first test
     - settled by
   * - 54
     - a side write marks way 0 of its set dirty instead of the written way
     - ``amo``
     - ``side_write_ways``, killed by the reference checker (the L2 sent
       back a value that a later store had overwritten, so the store's
       write-back was lost)
   * - 55
     - every side write is taken as thread 0's
     - ``amo``
     - ``capture_own_drain``, killed by the reference checker (a re-issued
       load read its captured word without its own store)
   * - 56
     - the arbiter checks the banks of a queued write half as if it were in
       way 0
     - ``amo``
     - ``side_write_ways``, killed by ``DataSideBankFree``
   * - 57
     - a pass dropped for room gives back a candidate of all zeros instead of
       its own
     - ``random_mix_1``
     - ``pf_room_pressure_loads``, killed by ``GivebackOfRecordedTake``
   * - 58
     - S2 always finds MSHR room for a prefetch
     - ``random_mix_1``
     - ``pf_room_pressure_loads``, killed by ``HwHadRoom``
   * - 60
     - in builds without the prefetcher, S2 sends a miss for every
       MainPrefetch pass
     - ``random_mix_1``
     - proved equivalent by SymbiYosys (``dv/mutants/m60.sby``, ``abc
       pdr``, unbounded): in the pipeline of a build without the prefetcher
       no MainPrefetch pass reaches S2, so the line is never read
   * - 61
     - a hardware prefetch miss is queued as thread 0's
     - ``random_mix_1``
     - ``pf_room_pressure_loads``, killed by ``S2PrefetchMissRoom`` and then
       the cycle watchdog
   * - 62
     - a miss sent one cycle ahead on the line is taken as a prefetch's
       whatever its kind
     - ``random_mix_1``
     - ``pf_counts_demand_joins``, killed by counter 61 reading 280 with
       every prefetcher off
   * - 63
     - a join to a miss still in the miss queue never finds it prefetch-only
     - ``merge``
     - ``pf_room_pressure_loads``, killed by the counter check (counter 61
       short of the late joins seen at the ports)

The new tests are in ``dv/tests/mkl1_mutant_tests.svh``.

- ``side_write_ways`` keeps every thread out of ways 0 to 3. A store that
  hits an E line waits in its buffer behind a store that misses, another
  thread cleans the line meanwhile, and the line is then evicted and read
  again. Each round ends with AMOs to the low words of resident lines while
  other threads miss, so fills and write halves share the data banks.
- ``capture_own_drain`` has threads 1 to 7 write part of their own word of a
  line and load the word, while thread 0 evicts the line around its fill in
  one allowed way. A load re-issued after the write-back completes from its
  captured word, which holds its own bytes only through its own drain.
- ``pf_room_pressure`` runs a stream on every thread at distance 8 against a
  150-cycle L2, so lookups are dropped for MSHR and queue room and give their
  lines back. Threads 6 and 7 stream stores. ``pf_room_pressure_loads`` is
  the same test with load streams only. Both check the counters against the
  ports, the exact stream tables and the counts of drops, prefetches and late
  joins they need.
- ``pf_counts_demand_joins`` leaves every prefetcher off and has all threads
  access one new line at a time, so accesses join the miss sent one cycle
  ahead. Counters 57 to 61 must stay at zero.

``pf_room_pressure`` failed when the rows were run, at seed 1 and seed 2
alike. Its check expected one more late prefetch than counter 61 showed,
because the port monitor took a hardware prefetch as the request of a store
that never joined it. The monitor now takes such a request as of unclear
cause (Monitor at the ports), and the test passes in both simulators
(``make test-top-poppy`` and ``make test-top-verilator`` with
``TEST_FILTER='^pf_room_pressure'``, seed 1). We then ran it against rows
57, 58, 61 and 63 in the team simulator, with a copy of the table that names
it for them.

.. list-table::
   :header-rows: 1

   * - row
     - ``pf_room_pressure``
     - ``pf_room_pressure_loads``
   * - 57
     - killed by ``GivebackOfRecordedTake``
     - killed by ``GivebackOfRecordedTake``
   * - 58
     - killed by ``HwHadRoom``
     - killed by ``HwHadRoom``
   * - 61
     - killed by ``S2PrefetchMissRoom`` and then the cycle watchdog
     - killed by ``S2PrefetchMissRoom`` and then the cycle watchdog
   * - 63
     - survives, counter 61 at 516 late prefetches against 517 without the
       fault
     - killed, counter 61 at 728 where the ports show at least 735

Row 63 survives ``pf_room_pressure`` because the counter check now allows
as many prefetches that were never late as there were passes whose miss went
out as a demand's (44 in this run), so a count a few short still passes. The
load-only form sends no request of unclear cause and keeps the exact bound.
The four rows therefore keep naming ``pf_room_pressure_loads``.

Row 60's proof reads the pipeline of the formal build (two threads, two sets,
two ways, two MSHRs) without the prefetcher, with every input free. The
arbiter offers a MainPrefetch pass only with ``EnablePrefetch``, so the
argument does not rest on the sizes, but the full-size pipeline was not
proved. The same property fails at step 3 on a copy with the prefetcher, so
it can fail.

In Verilator we ran the rows below with ``make mutants SIM=verilator``, one
build job a run and the C++ compiled at ``-O0`` to shorten the builds on the
shared machine. Every baseline passed.

.. list-table::
   :header-rows: 1

   * - rows
     - tests
     - result
   * - 2, 3, 7, 12, 40, 41, 42, 48, 49, 50, 51
     - unit tests ``thread_ctrl_seed1``, ``tb_pipe_arb``,
       ``thread_ctrl_reset``, ``prefetch_random_seed1``, ``mshr_full`` and
       ``pf_mshr_room``
     - every row killed
   * - 54 to 58, 61 to 63
     - ``side_write_ways``, ``capture_own_drain``,
       ``pf_room_pressure_loads`` and ``pf_counts_demand_joins``
     - every row killed
   * - 48, 49
     - unit tests ``mshr_full`` and ``pf_mshr_room`` on their present
       lines, built with the Makefile's own Verilator options
     - both killed, 48 by the testbench's room model and 49 by
       ``HeldPrefetchWaits``
   * - 1, 10, 21, 23, 35, 45 to 47, 53, 64
     - ``forward``, ``hit_miss``, ``rv2_case5_merged_park``,
       ``pf_useful_count``, ``amo`` and ``merge`` on the present design
     - every row killed, 10 by the cycle watchdog, 21 by
       ``DoneIsDrainingHead`` and 35 by ``NoParkWhileParked``

The new tests also passed in Verilator (``make test SIM=verilator``), but
for ``pf_room_pressure``, which failed there on the same count before the
monitor's rule for a store waiting for room. The other rows drawn or moved
since the prefetcher (16, 31, 32, 34, 38, 39, 52 and 59) were not run in
Verilator. Each of their runs builds the whole testbench, which
took 11 minutes at ``-O0`` with one job on the shared machine, and we did
not have that time for all of them. The proofs (rows 9, 36, 43 and 60) do
not depend on the simulator.

The rows below survived the tests first written for them before the
prefetcher and are settled as shown. Every other row is killed by the test it
names.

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
     - the fill capture's park flag is set in every pass, not only in a core
       pass
     - proved equivalent by eqy (``dv/mutants/m9.eqy``): the capture takes the
       flag only together with a park, which only a core pass makes
   * - 12
     - the two wake-history entries of thread control come out of reset valid
     - ``thread_ctrl_reset``, a unit test with a wake event on the inputs
       through a one-cycle reset and a park on the same line right after it.
       At the top it cannot fail, because the reset synchronizer holds the
       block in reset for two clock edges
   * - 15
     - the fill capture records word 0 instead of the parked load's word
     - ``capture_words``
   * - 30
     - the MSHRs' request pick is fixed-priority instead of round robin
     - waived
   * - 31
     - a CBO invalidate of a clean line does not report the line as removed
     - ``removal_refill``
   * - 34
     - a tag parity drop clears the owned marks of way 7 instead of the
       dropped way
     - ``parity_owned``
   * - 36
     - the wake condition of a parked thread whose reason is none of the five
       is false instead of true
     - proved equivalent by SymbiYosys (``dv/mutants/m36.sby``, ``abc pdr``,
       unbounded): in every reachable state a parked thread that is not
       parking in that cycle has one of the five reasons, so the default arm
       is never read
   * - 43
     - the prefetcher's training store flag resets to one
     - proved equivalent by SymbiYosys (``dv/mutants/m43.sby``, ``abc pdr``,
       unbounded): every read of the flag is qualified by a set bit of the
       thread select, and whenever a bit is set the flag holds the store of
       the event of the cycle before, so its reset value is never read

Rows 8 and 30 only change the order in which requests that are ready at once
take the request link. Marikina-L1D interface leaves that order free and gives
no bound on the time a miss request waits for the link, so no check from the
specification can fail on either. Both would starve a requester only while
other requests stay ready in every cycle the link has a credit, which the MSHR
count and the write-back buffers' own limits end.

Row 36 rests on a reachable-state invariant. eqy matches the registers of the
two designs and cuts that invariant, and with the park registers unmatched its
induction gives no answer, so the proof is a SymbiYosys property instead. The
property fails at step 2 on a copy in which a park with no reason also stays
parked, so it can fail.

Row 43 survived ``prefetch_random_seed1``, as a reset value that is never
read must. An eqy script that kept the flag and the thread select out of the
register matching reported it equivalent, but the same script also reported
equivalent a copy whose flag is loaded with one on every event, which changes
the prefetch kind, so we do not count that result. The proof is a SymbiYosys
property instead (``dv/mutants/m43_check.sv``). It fails at step 2 on that
second copy, so it can fail.

Deliberate test bugs
--------------------

``make checker-bugs`` shows that the reference checker catches what it must.
It runs outside CI, each check once with the checker before its order rules
(taken from the repository's history at ``CHECKER_BASE``, the base column
below) and once with the present one.

The first set is hand-made traces fed straight into the checker
(``dv/unit/ref``, also the unit test ``ref_checker``). The figures are the
checker's own error counts from ``make checker-bugs``.

========  ====  =======  ===================================================
expected  base  present  trace
========  ====  =======  ===================================================
refused   0     8        thread 1 stores A, B, A, B, and thread 0 reads B, A,
                         B, A
taken     0     0        the same stores, and thread 0 reads A, B, A, B
refused   0     4        stores A, B, A, and a read of B on the low half and A
                         on the high half
taken     0     0        the same stores, and whole reads of B and then A
taken     0     0        A, then B on the low half, and a read of B low and A
                         high
refused   0     4        B, A, then B on the low half, and a read of A low and
                         B high
taken     0     0        a thread's own buffered byte next to another
                         thread's visible store
refused   8     8        thread 0 stores A, loads A, stores B, and loads A
                         again
refused   8     8        thread 0 stores A and loads thread 1's visible B,
                         then thread 2 loads A
taken     0     0        the same, with thread 2 loading B
refused   0     8        stores A, B, A, a read of A, then a read of the
                         initial value
taken     0     0        the same, with the second read of A
refused   0     4        stores A, A over the word and B on the low half, a
                         read of A high and B low, then a read of the initial
                         high half with B low
taken     8     0        a poisoned fill, a full-word peer write, a clean fill
                         and a load of the peer's value
refused   0     1        the same, with the load completing with the error
                         flag
taken     0     0        a poisoned fill, a peer write of the low half, a
                         poisoned fill and a load with the error flag
refused   0     1        write-back data with a poison bit on a word that no
                         poison reached
taken     1     0        an LR, then an LR of a line in another set that
                         completes with the error flag, then an SC to the
                         first line that succeeds
refused   1     1        the same, with the second LR completing and the SC
                         succeeding
taken     1     0        an LR, then an LR of the same word that completes
                         with the error flag, then an SC to another word of
                         the line that succeeds
refused   0     1        the same, with the SC failing
taken     0     0        a reset, a buffered partial store that repeats one
                         byte of the value left by it, then a fill, a
                         write-back and a fill of that value
refused   4     4        the same up to the write-back, then a FENCE of the
                         store's thread and a load of the old value
refused   0     1        a store and a FENCE with no read before the end of
                         the run
taken     0     0        no access before the end of the run
========  ====  =======  ===================================================

The second set is the one-line faults of ``dv/ref/checker_bugs.tsv``. These
are deliberate test bugs, planted by the mutant runner in a copy of ``rtl/``
and never in the design, and each is run against one test. Every build of this
set, the unchanged design included, leaves out the design's assertions, the
bound block properties and the port assertions (``MKL1_NO_SVA``), so the
checker alone judges the run. The watchdog stays. A row may carry a probe, an
expression that the runner adds to the copy and that prints a line in each
cycle in which the fault acted. A test named ``name:seed`` is the test of that
name at another seed. The last column records which checkers report errors,
and ``make checker-bugs`` fails when a run differs from it. Every row gives
its recorded catch.

===  ======  =======  =======  ==============================================
row  base    present  catch    fault, test, and what the run showed
===  ======  =======  =======  ==============================================
6    0       0        neither  every snoop data pass reads a write-back
                               buffer, in ``order_narrow`` (no probe, the run
                               as without it)
7    0       0        neither  a CBO invalidate does not report the line as
                               removed, in ``order_narrow_conflict`` (no
                               probe, the run as without it)
8    0       0        neither  an owned-mark clear names way 7, in
                               ``order_narrow`` (no probe, the run as without
                               it)
9    0       0        neither  the fill capture register keeps word 0, in
                               ``order_narrow_conflict`` (no probe, the run
                               changed)
10   0       0        neither  the MSHR request mask is never registered, in
                               ``order_narrow_conflict`` (no probe, the run
                               changed)
11   45,516  46,960   both     an eviction's line-state write of I leaves S,
                               in ``order_narrow_conflict`` (no probe, the
                               run changed)
12   0       0        neither  a tag parity drop's line-state write of I
                               leaves S, in ``random_peer_1`` (no probe, the
                               run as without it)
13   30      15       both     the fill capture stays valid after the woken
                               load completes, in ``order_narrow`` (probe:
                               129 lookups found a capture of a thread no
                               longer parked)
14   0       9        present  a load served from the fill capture takes
                               bytes 4 to 7 from the array, in
                               ``order_narrow`` (probe: 2 responses equal to
                               neither word)
15   0       0        neither  the same fault, in ``random_peer_1`` (probe:
                               none)
16   0       6        present  the same fault, in ``order_narrow:5`` (probe:
                               3 responses)
17   0       0        neither  a snoop data pass ignores the word locks, in
                               ``order_narrow:3`` (probe: 19 data passes on a
                               locked set)
18   0       0        neither  an eviction read ignores the word locks, in
                               ``order_narrow_conflict`` (probe: 78 eviction
                               reads on a locked set)
19   0       0        neither  a snoop lookup reports the WriteClean buffer
                               of a line that also has a WriteBack buffer, in
                               ``random_peer_2`` (probe: none)
20   1       1        both     the fill capture ignores its own thread's
                               drains, so a woken load misses an older store
                               of its thread that drained after the fill, in
                               ``order_narrow:2`` (probe: 5 drains into a
                               captured word)
===  ======  =======  =======  ==============================================

The figures are from a run in the team simulator on the design with the
prefetcher. Since the rows were first run, the design and the testbench have
changed, so the same faults act at other points of the same tests. Rows 16
and 18 changed their catch. Both gave the same results with the checker as
it stood before its fixes for an LR with the error flag and for bytes left by
a reset, so the change comes from the runs, not from those fixes.

Rows 14 and 16 separate the two checkers. Their loads return a word made of
the captured fill word and the array word, which the present checker refuses
because no single point of the coherence order gives all the bytes. Row 20
breaks program order for one address, and both checkers report it only
through later reads of the word, never at the woken load itself. The probes
of rows 13, 17 and 18 count passes that may concern another line of the set,
so their counts are upper bounds. Rows 13, 17 and 18, whose faults act
with few or no checker errors, are listed in Marikina-L1D known issues.

CI
--

``.ci/run`` runs ``make lint elab test coverage mutants formal`` on a clean
clone with an empty ``HOME`` and ends with one line ``N passed, N failed``,
the sum of the summary lines of ``make test``, ``make coverage`` and ``make
formal``. Every step runs as many jobs at a time as ``nproc`` reports, and
the runners print each job's wall-clock and CPU time next to its result.

- ``make test`` runs the unit lists and then the top-level list in the team
  simulator. The top-level tests of ``TB_FIRST`` in ``dv/dv.mk``, the
  prefetcher tests among them, take three to eight times the median CPU time,
  so they start first.
- ``make coverage`` builds the full and minimal testbenches side by side,
  with half the cores each, while the unit testbenches build. Unit tests that
  share a top, file list and parameters share one binary, so the 38 unit
  tests take 21 builds. Then the 183 top-level runs and the 38 unit runs
  share one pool, longest first by the times of the same tests in the test
  step.
- ``make mutants`` runs the baselines, the mutants' runs and the four
  equivalence proofs in one pool, the proofs first.
- ``make formal`` starts the tasks of ``FORMAL_FIRST`` (``reach_ack``,
  ``prefetch_rules``, ``reach_fill`` and ``evict_refill``) first.

Verilator leaves ``-j`` off its own make call when it finds a jobserver in
``MAKEFLAGS``. Under the ``make -j2`` that builds the two coverage
testbenches, each therefore compiled one file at a time. Every Verilator
build now runs with ``MAKEFLAGS`` cleared.

The last run (``.ci/run`` on a clean clone with an empty HOME, 8 cores,
while a layout and a synthesis of the block ran beside it) took 2,915 s:
lint 59 s, elab 6 s, test 631 s, coverage 1,178 s, mutants 303 s and formal
738 s, with every step passed and 34 of 34 formal tasks. The coverage step
took longest because its two testbench builds ran beside the layout's
placement and routing.

An earlier run (on a clean clone with an empty HOME, 8 cores, while a
layout of the block ran beside it) took
1,684 s: lint 14 s, elab 1 s, test 266 s, coverage 669 s, mutants 200 s and
formal 534 s, with 30 of 30 formal tasks passed. Its mutants step ran the
table before the rows were moved to their present lines and failed on that.
``make mutants`` on the present table then passed alone in 370 s. The
earlier run below shows where the time went on a machine shared with other
builds.

One CI run (``.ci/run`` on a clean clone, 8 cores) gave the times below. It
ran the scripts as they were before ``TB_FIRST``, the separate limit of the
unit builds (``COV_BUILD_TIMEOUT``), the timing of the coverage testbench
builds and the last three tasks of ``FORMAL_FIRST`` were added. The run took
6,650 s and ended with ``344 passed, 24 failed``. Other builds and simulations shared the machine, with a
load average between 15 and 80, so each job's wall-clock time was several
times its CPU time. The CPU column adds up the CPU time of the step's jobs as
the runners report it. The coverage testbench builds and the two equivalence
proofs of ``make mutants`` were not timed.

.. list-table::
   :header-rows: 1

   * - step
     - time
     - CPU time of its jobs
     - longest job
   * - ``make lint``
     - 18 s
     - not counted
     - not counted
   * - ``make elab``
     - 1 s
     - not counted
     - not counted
   * - ``make test``
     - 1,257 s
     - 1,782 s in 221 tests
     - ``pf_join_class``, 414 s (55 s CPU)
   * - ``make coverage``
     - 2,754 s
     - 1,426 s in 20 of the 21 unit builds, 517 s in 218 runs
     - the two testbench builds, side by side, 2,227 s
   * - ``make mutants``
     - 540 s
     - 261 s in 47 simulations
     - the eqy proof of row 9, 524 s
   * - ``make formal``
     - 2,080 s
     - 2,003 s in 27 tasks
     - ``reach_ack``, ``reach_fill`` and ``evict_refill``, stopped at their
       900 s limit, and ``prefetch_rules``, 480 s (306 s CPU)

Results
-------

These are the results of the released design. A figure that the work now
under way will change is kept in the README with its make target.

.. list-table::
   :header-rows: 1

   * - check
     - required
     - result
     - make target
   * - lint, full and minimal builds
     - no warning without a listed waiver
     - passes
     - ``make lint``
   * - design check, full and minimal builds
     - no unintended latch, combinational loop, undriven or multiply driven
       net
     - passes
     - ``make elab``
   * - unit tests
     - every test passes
     - every test passes
     - ``make test``
   * - top-level tests, both simulators
     - every test passes, or fails as a listed known issue
     - every test passes but ``hold_table_full`` and
       ``reach_snoop_behind_fill``, which fail as listed
     - ``make test`` (``make test-top``)
   * - access rate, all hits
     - at least 0.95 per cycle
     - see README
     - ``make perf-hit``
   * - access rate, 10% misses, 30-cycle L2
     - at least 0.75 per cycle
     - see README
     - ``make perf-miss``
   * - snoop response, clean or absent, dirty and held lines
     - within 8, 12 and 24 cycles
     - see README
     - ``make snoop-latency``
   * - parked-load completion after its fill
     - within 64 cycles
     - see README
     - ``make park-progress``
   * - way disable of a fully dirty way, duration and access rate kept
     - within 600 cycles, at least 70%
     - see README
     - ``make way-disable``
   * - line and branch coverage, full and minimal builds
     - at least 90%
     - see README
     - ``make coverage``
   * - cover points
     - every point reached or listed as a known miss
     - see README
     - ``make coverage``
   * - formal proofs and covers
     - every task passes
     - every task passes
     - ``make formal``
   * - mutants
     - every row killed or proved equivalent, at most two waived
     - 54 rows (27 control, 27 data): 48 killed, 4 proved equivalent (rows
       9, 36, 43 and 60) and 2 waived (rows 8 and 30), in the team simulator
     - ``make mutants``
   * - deliberate test bugs of the reference checker
     - every row caught by exactly the checkers recorded
     - every row gives its recorded catch
     - ``make checker-bugs``
   * - protocol models
     - no error, each within five minutes
     - see Marikina-L1D protocol, Models
     - ``make model``
   * - synthesized netlist, ``hit_miss`` and control outputs after reset
     - passes, every control output known
     - see README
     - ``make pnr``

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
The rows of ``PfDropTagParity``, ``PfDropEvicting`` and ``SnoopAfterWbAck``
come instead from a coverage run of the three tests that reach them
(Stride prefetcher, Prefetch drops and a lost WriteClean line), and the
tables hold no other point of the MainPrefetch drops. The row of
``SnpSharedSmA`` comes from a coverage run of ``snoop_shared_upgrade``
alone.

The tests below were written for points that no earlier test reached, and
the reference checker checks every access in them. The first six count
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
   * - ``snoop_shared_upgrade``
     - a SnpShared of a line held in S, arriving after this cache's
       CleanUnique of the line left and before its Comp, for a peer read
       that the home put ahead of the CleanUnique, answered without data,
       with the CleanUnique then granted and the store seen by a later load
     - 8 of 8 rounds, each answered S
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

The same scrub test with more AMO threads and its variants are described
under Write-half room and queued prefetches. ``demand_behind_joined_prefetch``
was written for the ``MqDemandBusyThread`` points and reaches none of them
(Marikina-L1D known issues). It counts the rounds in which another
thread's load of line B and the thread's own load of line C were both
taken while the thread's core prefetch of B waited for the WbAck of B's
WriteBack (24 of 32 at seed 1), and checks that B is read once, after the
WbAck, that both loads of B return the thread's store and that the load of
C completes.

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
     - ``snoop_shared_upgrade``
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
   * - ``PfDropTagParity``
     - a MainPrefetch pass that nothing ahead of it drops reads a tag that
       fails parity
     - ``pf_reach_tag_parity``
   * - ``PfDropEvicting``
     - a MainPrefetch pass that no miss in flight, hazard or tag error
       drops finds its line marked evicting
     - ``pf_reach_evicting``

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
     - ``err_scrub_room_partial``
   * - ``WriteQueueFullScrubWaits``
     - a scrub waits because the write-half queue has no room for its read half
     - ``err_scrub_room_two``
   * - ``CoreReadyLowForRoom``
     - ``core_req_ready_o`` falls only because the write-half queue has no
       room for the core's next AMO or SC
     - ``err_scrub_room``, ``err_scrub_room_three``, ``err_scrub_room_mixed``
       and 4 more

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
   * - ``WriteQueueFullMainWriteInFlight``
     - every entry of the write-half queue is queued or on its way, with an
       AMO or SC pass in S1 or S2 among the pushes
     - ``err_scrub_room``, ``err_scrub_room_three``, ``room_lrsc_amo`` and 2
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
     - ``snoop_lost_writeclean``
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

The four points of ``dv/cover/mkl1_cover_reach.sv`` are aimed at by one
directed test each.

.. list-table::
   :header-rows: 1

   * - point
     - condition
     - reached by
   * - ``DrainCancelQueued``
     - a write half waiting in its queue is cancelled because its line left
       the way
     - ``reach_drain_cancel``
   * - ``CleanSupersededByWalker``
     - a clean read-out of the register command walker completes while
       another walker buffer holds a WriteClean of the same line
     - ``reach_clean_twice``
   * - ``SharedLookupWaitRmw``
     - a SnpShared lookup waits for the word lock of a read-modify-write in
       its line
     - ``reach_shared_wait_rmw``, ``reach_shared_wait_rmw_minimal``
   * - ``SnoopBehindFill``
     - a snoop in S2 takes the state that a fill of its line wrote one cycle
       ahead
     - none, a known miss
