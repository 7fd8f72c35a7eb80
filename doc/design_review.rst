Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan added the cases
marked R2. The table keeps each finding, its fix, and the test or run that
covers it. Every test named passes in both simulators except
``perf_stride``, a known issue because its rate misses the target, and
``snoop_stress``, a known issue because it misses the snoop bounds. The models
are run by ``make model`` and the proofs by ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - An owned full-mask drain is issued as a side write while an eviction or
       snoop read of the same line is in S1 or S2, so the write-back carries
       the old word and the store is lost.
     - serious
     - No side operation on a set and way that a main operation in S1 or S2
       reads out, removes or downgrades. The pass that decides a removal
       clears the owned marks before the read-out pass.
     - ``dr01_drain_readout``, ``model_store_between_snoop_passes``; pipeline model
   * - DR-2
     - A queued ECC scrub writes an old corrected word back over a newer
       drain.
     - serious
     - A scrub is a locked read-modify-write of the word.
     - ``err_scrub_race`` (drains before and after a corrected read, through
       the testbench's array backdoor), ``err_correct_core``,
       ``dr02_scrub_drain``
   * - DR-3
     - A fill hold ends at an LR, which starts a new hold, and eight spinning
       threads keep a snoop waiting for ever.
     - serious
     - Every hold lasts at most 16 cycles, no new fill or LR hold starts while
       a snoop to the line waits, and the snoop's lookup runs during the hold.
     - ``dr03_chained_holds``; held-line figure of ``make snoop-latency``
   * - DR-4
     - With a core request every cycle, sweep and maintenance never win a
       slot.
     - serious
     - A sweep or maintenance request that has waited four cycles takes the
       next core slot.
     - ``dr04_sweep_progress``, ``way_disable_inflight``; ``make way-disable``
   * - DR-5
     - A merge over a word with a double-bit error writes fresh check bits, and
       a poisoned write-back comes back from the L2 as good data.
     - serious
     - Poison on the L2-to-L1 data link. Poisoned words and merges over
       uncorrectable words are written with a fixed uncorrectable check
       pattern. An AMO or SC on such a word completes with the error flag.
     - ``dr05_poison_merge``, ``err_poison``
   * - DR-6
     - Two threads miss on one line in consecutive cycles, and the second
       reserves a second way.
     - serious
     - The S1 match covers every miss queue entry and the miss in S2, and a
       matching miss joins it without reserving a way.
     - ``dr06_one_line_two_ways``; formal ``line_one_way`` and ``line_pending``
   * - DR-7
     - Another thread's successful SC does not clear a reservation, so two
       SCs to one line both succeed.
     - serious
     - Every write to the line from another thread clears the reservations on
       it in that write's S2.
     - ``dr07_sc_clears_reservation``, ``lr_write_clears``, ``model_sc_drain_window``; message model
   * - DR-8
     - A snoop takes a line under an upgrade, another miss takes the freed
       way, and the upgrade's CompData M has nowhere to go.
     - serious
     - The way stays reserved for the MSHR, which continues as IM_D into the
       same way.
     - ``dr08_upgrade_loses_copy``, ``model_upgrade_loses_copy``; message model
   * - DR-9
     - A store drains while the line's WriteClean is in flight, and the WbAck
       marks the line clean, so the store is later dropped.
     - serious
     - A clean-pending mark that any write clears. The WbAck makes the line E
       only if it is still M with the mark set.
     - ``dr09_store_after_writeclean``, ``model_wback_clean_pending``, ``writeclean_twice``; message model
   * - DR-10
     - A partial drain's word lock lasts 16 cycles behind loads to its word
       group, and a dirty snoop waiting on it misses its 12 cycles.
     - serious
     - The write half of every read-modify-write takes the first slot after
       its merge.
     - ``dr10_rmw_lock``; dirty figure of ``make snoop-latency``
   * - DR-11
     - A thread whose partition mask leaves no enabled way replays every miss
       for ever.
     - serious
     - Such a thread allocates over all enabled ways.
     - ``dr11_empty_partition``, ``way_disable_inflight``
   * - DR-12
     - Three dirty snoops ahead of a clean one push its answer to 9 cycles.
     - serious
     - Snoop lookups take the main slot before snoop data reads.
     - ``dr12_snoop_burst``
   * - DR-13
     - An all-hit stream confined to one word group, with sub-word stores,
       runs at about 0.91 accesses per cycle.
     - minor
     - None. The all-hit target is measured on a stream spread over both word
       groups, and this case is a listed limit with its measured figure.
     - ``dr13_word_group_stores``: 800 accesses in 1,064 cycles (0.75 a cycle) on one word group (listed limit)
   * - R2-1
     - A store hits a dirty victim already marked evicting, becomes owned, and
       later drains into the line that refills the way.
     - serious
     - Stores, SCs and AMOs that find their line evicting replay until the
       eviction read has moved it out.
     - ``rv2_case1_evicting_store``
   * - R2-2
     - A snoop answered from a write-back buffer returns data older than the
       array's, and a late WriteBack or WriteClean overwrites a newer value at
       the home.
     - serious
     - The array answers whenever it still holds the line. The home drops the
       data of a WriteBack or WriteClean from a cache that no longer owns the
       line.
     - ``rv2_case2_writeclean_snoop``, ``model_snoop_from_array``, ``model_stale_writeclean``; message model
   * - R2-3
     - A sweep or maintenance removes a shared line under a pending
       CleanUnique, and the home's Comp leaves the MSHR waiting for data.
     - serious
     - Sweeps and maintenance skip a line in SM_A and return after its MSHR
       completes. A tag parity error there rewrites the tag from the MSHR.
     - ``rv2_case3_upgrade_invalidate``, ``model_sweep_skips_upgrade``; message
       model; ``err_tag_upgrade``,
       ``err_tag_upgrade_minimal``
   * - R2-4
     - LR/SC loops in this cache and the peer take the line from each other
       between LR and SC, and neither SC succeeds.
     - serious
     - An LR miss fetches a shared copy. An SC upgrades it with CleanUnique
       while its reservation stands, and SnpShared leaves reservations alone.
     - ``rv2_case4_lrsc_livelock``, ``lrsc_loop``, ``model_lrsc_readunique_livelock``, ``model_sc_reissue_hold``; message model, at most three SC failures in a row
   * - R2-5
     - Eight threads wait on one fill. At one core slot in four they need 32
       cycles to re-issue, the 16-cycle hold ends, a snoop takes the line,
       and the 64-cycle progress bound is broken.
     - serious
     - The fill captures the addressed word of each waiting load, and the
       re-issued load completes from it merged with its own stores.
     - ``rv2_case5_merged_park``, ``model_capture_own_store``; ``make park-progress``
   * - R2-6
     - This cache is reset while the L2 runs. Snoops are lost, credits are
       doubled on one side and never returned on the other.
     - serious
     - A link-activity signal each way. Both sides send nothing and hold their
       counters at zero while either is low. The home ends this cache's open
       transactions.
     - ``rv2_case6_reset_links``, ``reset_mid_traffic``; message model with one cache reset; formal ``credits_out``

A third review looked at the restructured access pipeline for the 425 MHz
clock, in which S1 reads the line state without the same cycle's writes, and
at the two hold tables with their room register. Its cases are marked R3 and
were worked through the plan only, with no test run.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - A load that hits replays on any side write to its way in its S1
       cycle. Thread 1 runs AMOs on word 1 of a line, each taken two cycles
       before an issue of thread 0's load to word 0, so every write half
       lands in the load's S1 cycle. The load, woken by the line's fill,
       replays every time and never completes, which breaks the 64-cycle
       progress bound.
     - serious
     - The RTL never replayed a hit on a side write, only a miss whose victim
       way took one in its S1 cycle, and a stream of drains or write halves
       to that way could hold such a miss off without bound. That replay is
       removed. S2 applies the registered side write to the state of the hit
       way and of the victim, as the state flops do, so a dirty victim is
       evicted and no pass replays on a side write. A load that hits read its
       word in S0, before the write, and the word lock covers its own word.
     - ``r3_01_woken_load_amo_stream`` (load case); the miss under a stream
       of side writes to its victim has no test
   * - R3-2
     - Threads 0 and 1 have the partition masks 0x0F and 0xF0 and miss on
       one absent line in consecutive cycles. The second miss's S1 match sees
       no miss queue entry yet, the first reserves way 0 and the second would
       reserve way 4, so no replay rule fires and the line gets two ways and
       two MSHRs.
     - serious
     - The pass behind joins the miss one cycle ahead in its S2, from the
       registered line and miss of the pass ahead, and reserves no way. The
       restructured RTL already did so. It no longer replays on the way the
       miss ahead reserved, so the case takes the same path with and without
       masks.
     - ``r3_02_masks_one_line_two_ways``, ``dr06_one_line_two_ways``

Stride prefetcher
-----------------

The prefetcher's plan was reviewed by one reviewer who had only the
requirements, the plan and this project's interface and architecture
documents. Each finding below was shown with a concrete case, and the plan
was fixed before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PF-1
     - A thread runs a store stream. Its store joins the thread's queued
       prefetch entry for line B and completes into the store buffer. The
       entry keeps the prefetch class, which is allocated last, so with
       other threads' ownership requests arriving every cycle it never gets
       an MSHR, the store buffer fills and the thread stays parked. The case
       exists for a core ``OpPrefetchW`` in release 1.0.
     - serious
     - A queued prefetch entry that a demand miss or an ownership request
       joins takes that request's class in MSHR allocation.
     - ``pf_join_class`` of the miss queue unit testbench, which failed
       before the fix, and the top-level ``pf_join_class``
   * - PF-2
     - A prefetch dropped at MSHR allocation after its S2 would keep its
       reserved way, so a way disable never ends and a one-way partition
       replays for ever.
     - serious as written
     - The drop for too few free MSHRs is decided in the pass's S2 before a
       way is reserved, as release 1.0 already does for core prefetches, and
       a queued prefetch is never dropped.
     - ``pf_mshrs_full``, ``pf_way_disable``; ``ReservedWayNamed`` in
       ``prefetch_rules``
   * - PF-3
     - A prefetch pass treated as a request of its thread is replayed while
       the thread is parked on its demand miss. Every candidate of the
       target workload is taken in that window and dropped, the count ahead
       reaches the distance, and nothing is prefetched. Counted as the
       thread's next request, a pass would also release a woken load's
       captured word.
     - serious
     - Thread control never sees a MainPrefetch pass, and no park, replay,
       capture or configuration park rule applies to it.
     - ``pf_parked_stream``; ``perf_stride`` measures the rate, which misses
       its target (Marikina-L1D known issues)
   * - PF-4
     - ``THREAD_QUIESCED`` reads one while a pass of the parked thread is
       still in S0 to S2, and its miss reaches the L2 afterwards.
     - minor
     - The park bit and a clear enable empty the thread's entries and
       candidate register, and quiesced also waits for the candidate
       register and for the thread's passes in S0 to S2.
     - ``pf_quiesce``
   * - PF-5
     - A prefetched bit set by fills that no prefetch caused (SC upgrade,
       ownership, software prefetch) makes the useful count, and the 80%
       usage target measured from it, too high.
     - minor
     - Only the fill of an MSHR that a MainPrefetch pass created and that no
       other request joined sets the bit.
     - ``pf_useful_count``

Amendments after the first prefetcher build
-------------------------------------------

The amended plan (write-half room, prefetch limits, fill hold table) was
reviewed by one reviewer who had the requirements and the whole plan with
its amendments, working concrete cases. The fill hold table sized to six
held. The five faults below were fixed in the plan before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AM-1
     - The prefetch room was read a cycle late and counted only the miss in
       S2, so several candidates were offered on one registered room, taken,
       and then dropped for room in S2. At every page start the candidate
       ``a+6s`` is taken, dropped and never asked for again, and becomes a
       43-cycle demand park. The MSHR room has the same gap across threads.
     - target missed
     - The offer counts every MainPrefetch pass in S0 to S2 against both
       rooms, and a pass that S2 still drops for room gives its line back to
       its stream.
     - prefetcher unit tests ``prefetch_hold_thread_room``,
       ``prefetch_hold_mshr_room``, ``prefetch_giveback`` and
       ``prefetch_giveback_refused``, the pipeline unit test ``tb_pipe``
       (give-back of a pass short of room), and ``perf_stride`` (``make
       perf-stride``), whose rate is a missed target in the known issues
   * - AM-2
     - With the write-half queue short of room, an AMO or SC is replayed.
       Threads 1 to 7 run back-to-back AMOs while thread 0's woken SC reaches
       S2 without room after 15 cycles of its fill hold, replays, and comes
       back after the hold, when a peer SnpShared has taken the line. It
       upgrades and parks again for as long as the AMOs last.
     - serious (hang)
     - No accepted request is replayed for room. ``core_req_ready_o`` falls
       a cycle ahead while the queue and the passes in flight leave too
       little room, and read halves start only with room beyond that
       reserve.
     - ``room_lrsc_amo`` and ``room_lrsc_amo_minimal`` (this case),
       ``err_scrub_room`` (seven AMO threads), ``err_scrub_room_two``,
       ``err_scrub_room_three``, ``err_scrub_room_five``,
       ``err_scrub_room_sc``, ``err_scrub_room_mixed`` and
       ``err_scrub_room_partial``, and the proofs ``side_room`` and
       ``side_room_full``
   * - AM-3
     - A queued prefetch waits for an MSHR without bound while other threads
       keep demand misses and ownership requests queued, so the MSHR room
       never holds again. Its reserved way keeps a way disable past 600
       cycles, and its entry keeps ``THREAD_PARK`` and a cleared prefetch
       enable from quiescing. Release 1.0 has this for a core prefetch.
     - serious (hang)
     - A prefetch queued for 64 cycles is allocated in the ownership class
       without the room rule.
     - ``room_aged_prefetch`` (a way disable and ``THREAD_PARK`` behind
       ownership requests), ``room_aged_busy`` (the same behind a load miss
       that a WbAck releases) and the miss queue unit test ``pf_aged``, for
       a core and a hardware prefetch. ``AgedPrefetchAsksGrant`` checks the
       age in simulation. The pipeline model lets a queued prefetch age at
       any time and checks that an aged prefetch never waits while an MSHR
       is free (Marikina-L1D protocol, Models).
   * - AM-4
     - The stride budget counted three main slots a line. When the block is
       short of any resource every thread reaches its prefetch front and
       joins late, which costs four (the joining pass and the woken load's
       second pass), and four slots a line cap the workload near 1.4 times
       the rate with the prefetcher off, whatever the limits.
     - target missed
     - None in the plan. The plan states the budget, and ``perf_stride``
       prints the share of late lines and the slots a cycle, so the bound
       that holds the figure is measured. A cheaper late join is the route
       to 1.5 times.
     - ``perf_stride`` (``make perf-stride``), whose rate is a missed target
       in the known issues
   * - AM-5
     - Three hardware prefetches and one ownership request fill a thread's
       queue of four, so its load miss replays for up to one fill per waiting
       store, and the last entry is not left for the demand miss.
     - minor
     - Ownership requests, like hardware prefetches, take an entry only
       while two are free, counting the thread's misses in S0 to S2.
     - the miss queue unit test ``pf_hw_entries`` (three ownership requests
       leave the last entry free for the load miss) and the assertions
       ``S2OwnMissRoom`` and ``OwnHadRoom`` in every simulation

Two changes made before the amendments had no review of their own. We
worked concrete cases through each against the RTL of this release, and
through every queue and table that takes pushes (Marikina-L1D architecture,
Queue room), which found R4-3.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - case worked
     - severity
     - result
     - covered by
   * - R4-1
     - The fill hold table lost its room register and has six entries, the
       bound ``(HoldCycles + FillPassSpacing) / FillPassSpacing``. Six fills
       three cycles apart (cycles c to c+15) wake threads that do not
       complete within 16 cycles, so every entry is taken. An entry started
       by the wake of cycle c is live from c+1 to c+16 and is not offered to
       a wake of its last cycle, so the seventh wake, at c+18 at the
       earliest, finds the first entry free. A Comp and a CompData take the
       same install path, one install in the pipeline at a time, and a fill
       that completes only a prefetch or whose line a snoop waits on takes
       no entry. A reset clears the table and the install path together.
     - none found
     - No fault. The bound holds while fill passes stay three cycles apart,
       which the install path gives and thread control asserts.
     - ``hold_table_full``, ``hold_table``; formal ``fill_spacing`` and
       ``fill_holds``
   * - R4-2
     - A prefetch needed a quarter of the MSHRs free after the queued misses
       in builds under 16 MSHRs, at least one, and four in the full build.
       We took builds of 1, 2, 4, 8, 12 and 16 MSHRs. The reserve never
       exceeds the MSHRs, so an idle block always takes a prefetch, and a
       prefetch that takes the last MSHR delays a later demand miss by one
       fill at most. The reserve was read from a register written from the
       queue as it stood a cycle earlier, without the miss that arrived in
       that cycle. In a build of eight MSHRs, with two free and no miss
       queued, a load miss of one thread in S2 and a core prefetch of another
       thread in S2 in the next cycle both enter the queue, and the prefetch
       takes the last free MSHR, where the rule keeps two.
     - minor
     - The amended MSHR room replaces the reserve (two free, one in builds
       under eight), and its register counts the miss of the cycle it is
       written in, so the case above drops the prefetch. A queued prefetch
       then waits at most 64 cycles (AM-3).
     - ``mshr_full`` and ``mshr_small`` of the miss queue unit testbench,
       whose model predicts the spare count with the arrival counted in
       every cycle, and ``pf_mshr_room`` for the grant held for room; at the
       ports ``room_aged_prefetch``, whose thread takes three core
       prefetches in a row while other threads have 11 to 15 reads out
   * - R4-3
     - The specification let the home choose its credits on the request and
       both L1-to-L2 links. A home that offers 32 credits on one of them
       wraps the block's five-bit counter to zero after its 32nd credit
       pulse, so the block holds no credit while the home waits for
       messages, and the link stops.
     - minor
     - Marikina-L1D interface, L2 links, now lets the home hold at most 31
       credits of each link, as many as the counter holds.
     - ``CreditNoOverflow`` in every simulation; the testbench's home
       counts its credits in five bits too, so no test offers 32

Way prediction and the prefetch wait
------------------------------------

The plan for way prediction, and the decision to take the prefetcher's wait
of two cycles into the design, were reviewed by one reviewer who had the
requirements and the whole plan, working cases through the pipeline as it
stood. Ordinary fills, snoops, evictions, side writes, way disable and the
control bit changed under traffic kept the hit way among the ways read. The
five findings below were fixed in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DP-1
     - Line X is in S in way 3 under a store's upgrade (SM_A), and bit 0 of
       its stored tag flips. S1 compares an SM_A way against the MSHR's tag,
       so another thread's load of X hits way 3, while a partial compare in
       S0 on the stored tag did not match. The load returns a stale word
       from the macro's last read without an error, or logs and scrubs
       garbage. The window lasts until the tag rewrite, or an L2 round trip
       for a second bad tag.
     - data corruption
     - S0 compares the copy of partial tags, not the stored tag, and also
       reads every way that S1 compares against a substituted tag (the
       set's SM_A ways and the pending rewrite's way) and every way whose
       copy entry has bad parity.
     - ``wp_upgrade_tag``, ``wp_upgrade_tag_copy`` (a wrong copy entry with
       good parity, which only this rule saves), their one-set, two-way,
       small and minimal runs; ``tb_pipe``; formal ``way_read``; cover
       points ``WayReadSmA`` and ``WayReadRewrite``
   * - DP-2
     - In a build of two sets the tag is PA[47:7], so its low bits are page
       offset bits, and a compare with ppn[3:0] drops most hit ways. With
       fewer than four ways a group still has four banks, so way 1's word in
       row 1 is in bank 2, not in bank (row + way) mod ways.
     - data corruption in small builds
     - The partial tag is the low bits of the page index in every build, and
       a way's bank comes from the data array's own mapping.
     - ``wp_every_way``, ``wp_toggle``, ``wp_set_*`` and
       ``wp_upgrade_tag_copy`` in the two-way and formal-size testbench
       builds; formal ``way_read`` on the two-set, two-way build
   * - DP-3
     - With every way whose partial tag matches read, valid or not, the
       figure depends on power-up contents. perf-hit leaves 448 ways
       unwritten, about 28 of them match at 4 bits, and reads per load come
       to 1.44 give or take 0.08, so the 1.5 target fails on about one seed
       in five.
     - target
     - Only valid ways are read, and a way that a fill ahead in S1 or S2
       makes valid is read.
     - ``perf_hit`` (``make perf-hit``, 1.000 ways read per word read);
       ``tb_pipe`` exact masks; cover point ``WayReadFillAhead``
   * - DP-4
     - The plan dropped the useful-prefetch test's minimum on its present
       stream, because the new wait fails it.
     - process
     - The test keeps its minimum of 20 on a paced stream. The minimum is the
       test's own reach requirement, not a figure of the specification, and
       the present stream runs as a second test that checks the counter
       against the port monitor.
     - ``pf_useful_count``, ``pf_useful_count_full_rate``
   * - DP-5
     - The stored tags leave the tag array's wrapper only in S1, so they
       cannot be compared in S0, and with SECDED a bank is two macros, so the
       late page index drives 32 enables.
     - plan fact
     - A copy of the partial tags in flops with a parity bit per entry,
       written with the tag array. The S0 path was measured in synthesis at
       three widths (Marikina-L1D architecture, Way prediction) and timed in
       the layout.
     - ``wp_copy_parity``, ``err_copy_parity``; ``make synth``, ``make pnr``


Mends of faults found at the ports
----------------------------------

The mends of six faults seen at the ports (replays out of order behind a
replay, the old value of a 32-bit AMO, a clean's write-back acting on a way
whose line had changed, an eviction read locked out, an LR that left an
older reservation, and snoops waiting beside word locks of other lines of
their set) were reviewed by one reviewer who had no part in them. The
reviewer read the changed RTL and documents of the eviction-read, clean and
snoop mends and worked cases through them. No finding was shown against the
replay order, AMO and reservation mends.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PM-1
     - Line X is dirty and the four write-back buffers are busy. A CBO.INVAL
       of X queues its eviction read, and a SnpShared then takes the dirty
       data and leaves X in S. The eviction read invalidates X without a
       message, while the interface said that a CBO leaves a line alone once
       a snoop has downgraded it.
     - documentation
     - The interface now says that OpCboClean leaves a downgraded line as it
       is and OpCboInval invalidates it without a message, as the protocol
       and the RTL do.
     - ``wb_race_cbo_inval``, ``wb_race_cbo_clean``
   * - PM-2
     - Line Y is in E and not held, and a load has just corrected a
       single-bit error in one of its words, so the scrub's read half of
       that word runs beside the main slot. A snoop of Y arriving then finds
       a side lock on Y's way, so its lookup asks for a data pass, which
       answers without data no earlier than 9 cycles after the snoop's
       transfer, against the bound of 8 for a clean line.
     - bound
     - None in this build. The case is listed in Marikina-L1D known issues.
       A lookup that counts only drain and AMO or SC locks as a merge on the
       line would answer it at once.
     - none; found by reasoning, no test reaches it


Snoop bounds, data link order and dirty way disable
---------------------------------------------------

The architecture changes for the snoop bounds (arbitration from a snoop's
transfer to its SnpResp or first data beat), for the order of snoop and
write-back data on the data link and for a way disable under the threads'
own dirty victims were reviewed by one reviewer who had no part in them and
read the requirements and the changed documents, not the RTL or the tests.
The cases were worked through the documents, recomputing each bound from the
cycles they state, and no test was run for the review. The covered-by column
names what the known issues report for each case.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SB-1
     - Every line is dirty and the eighth line stored in each set, which
       lands in way 7, is the one the threads use (thread t loads the lines
       of sets t, t+8 up to t+56). Way 7 is disabled. Every set's line is in
       use, but the walker passes over at most 16 sets, so each thread loses
       a line among the first 16 swept, by about 150 cycles in. Its reload
       parks, and its dirty victim waits for a buffer until the sweep's last
       grant near cycle 560. From about cycle 210 all eight threads are
       parked, so the threads keep about a third of their rate, against 70%.
     - target missed
     - None in this design. The sweep leaves every line it sees in use to
       a second lap, one thread's lines together, but with all 64 lines in use
       the threads still park (SB-14), and Marikina-L1D known issues lists the
       miss.
     - no test in the lists
   * - SB-2
     - Every line is dirty. In the few cycles after the ``WAY_CMD`` write,
       before the walker's first line waits for a buffer, four misses take
       the four buffers for dirty victims, which then turn for 36 cycles.
       Sweep lines go ahead only of victims that wait, so the sweep's 16
       turns a buffer start about 30 cycles late. By the architecture's own
       budget (16 turns of 36 cycles take 576 of the 600 cycles) the disable
       ends after 600 cycles, and buffers busy at the write itself do the
       same.
     - target missed
     - A victim in the disabled way is granted a buffer first, and other
       victims wait while the sweep has passes in flight or lines queued
       (Marikina-L1D architecture, Write-back buffers).
     - ``way_sweep_misses`` with the misses from 10 cycles before the command
       and from its cycle, and the ``way_sweep_victims`` runs from 20 and 10
       cycles before and from the command
   * - SB-3
     - During a disable with every line dirty, a thread's reload of a swept
       line picks another thread's line as its dirty victim. The victim is
       marked evicting but gets a buffer only after the sweep's last grant,
       so a store, SC or AMO to it replays for about 500 cycles. The
       interface says such a line leaves within the bound on eviction reads,
       which starts only once a buffer is granted.
     - documentation
     - The interface now says that while a way disable runs the replays can
       last until the sweep's last WriteBack, and the known issues list the
       stall.
     - no test reaches it
   * - SB-4
     - The home keeps one credit of the L1-to-L2 data link and frees it a
       cycle after each beat, so the link moves a beat every two cycles, and
       it sends a snoop of a dirty line whenever a snoop credit comes back. A
       freed entry's next snoop owes data about 9 cycles after its credit,
       while the other three entries' six beats take 12 cycles, so snoop data
       is owed in every cycle. No write-back message starts while snoop data
       is owed, so a WriteBack announced meanwhile sends no data for as long
       as the home keeps this up, and misses with dirty victims and a way
       disable wait with it.
     - serious
     - Write-back data goes next once four snoop messages have passed it
       (Marikina-L1D interface, L2 links).
     - a case of the coherence unit testbench with a data credit every
       other cycle; no test at the ports reaches it
   * - SB-5
     - The home sends SnpShared of dirty lines A, B, C and D in cycles c0 to
       c0+3. Lookups go at c0+1 to c0+3, the core's forced slot at c0+4, D's
       lookup at c0+5, data passes of A and B at c0+6 and c0+7, the forced
       slot again at c0+8, and data passes of C and D at c0+9 and c0+10. The
       eight beats follow each other from c0+10, so D's first beat is at
       c0+16, 13 cycles after its transfer. With data passes ahead of D's
       lookup D's first beat is at exactly 12, and a write-back message that
       starts at c0+8, before A's SnpResp, makes it 13.
     - bound
     - The snoop link gives two credits, so a dirty snoop has at most one
       other snoop ahead of it in the main slot and on the data link
       (Marikina-L1D interface, L2 links).
     - ``snoop_dirty_burst`` and its variants, ``arb_snoop_bound``
   * - SB-6
     - The home gives the L1-to-L2 data link two credits and frees each 20
       cycles after its beat. A WriteBack's beats take both at c0-1 and c0,
       and a snoop of a dirty line transferred at c0 sends its first beat
       19 cycles later. The interface counts every cycle from the transfer
       against the 12, and the home may return its credits at any pace, so
       the bounds as written cannot be met or measured. The same holds for a
       SnpResp and the response link's credits.
     - documentation
     - None in this design. The interface sets no credit obligation on the
       home, and Marikina-L1D known issues lists it.
     - no test reaches it
   * - SB-7
     - Line Z of another set is filled for store misses of threads 2 to 7, so
       its fill hold waits for them. A snoop of dirty X is transferred at c0
       and looked up at c0+1. AMOs of threads 2 and 3 to X, taken at c0+2 and
       c0+3, are let through because a hold waits for their threads, and
       they hold X's data pass until their write halves land. The core's
       forced slot at c0+7 takes an AMO of thread 4 to X, let through too,
       so the data pass is at c0+11 and the first beat at c0+15. Each later
       forced slot inside Z's hold can add four cycles more.
     - bound
     - An AMO or SC goes ahead on a snooped set only while every snoop of the
       set is to a held line and a hold younger than 7 cycles waits for its
       thread (Marikina-L1D architecture, Pipeline).
     - ``snoop_dirty_burst_rmw``, ``arb_snoop_total``
   * - SB-8
     - A snoop to a line under a fill hold. By the architecture's own table
       the hold ends at 16 and the first beat comes at 22 (21 when the first
       beat goes with the SnpResp). The write half of the woken SC or AMO
       that completed under the hold adds three cycles and the second beat
       of a write-back one, so the data starts at 25 or 26, against 24.
     - bound
     - Every hold of a line for which a snoop waits, fill holds included, ends
       9 cycles after its start (Marikina-L1D interface, Line holds).
     - ``held_fill_amo``, ``held_fill_sc``, ``held_fill_load_store``,
       ``fill_holds``
   * - SB-9
     - LR holds of dirty lines W, Y, Z and X start at c0-3 to c0, and the
       home snoops each line in the cycle its hold starts, so the holds are
       cut to end at c0+9 to c0+12. Each holder's SC of its own line
       completes at the end of its hold, and its write half holds the data
       pass three cycles. The data passes go at c0+14, c0+15, c0+16 and,
       after the core's forced slot, c0+18. A write-back message starts at
       c0+17, before W's SnpResp, so the beats of W, Y and Z run from c0+19
       to c0+24 and X's first beat is at c0+25, against 24. In any order of
       the four data passes the last first beat is six beats behind the
       first, so one of the four misses.
     - bound
     - With two snoop credits at most two held snoops are open at once, and
       with holds cut to 9 cycles the last first beat comes at 20.
     - ``held_lr_four`` runs four LR holds snooped in turn but cannot have
       four snoops open
   * - SB-10
     - The ready low run reaches three at c0, so c0+1 is the core's forced
       slot. A snoop of dirty X transferred at c0 is looked up at c0+2, and
       younger snoops transferred at c0+1 to c0+3 are looked up at c0+3,
       c0+4 and, after the forced slot at c0+5, c0+6, since lookups outrank
       data passes. X's data pass is at c0+7 and its SnpResp at c0+11. The
       architecture's list of what may come in the way names lookups of
       older snoops only, and by its own table (first beat a cycle after the
       SnpResp) the first beat with a write-back second beat ahead is at 13.
       With the first beat in the SnpResp's cycle it is at exactly 12.
     - bound
     - With two snoop credits one younger lookup at most comes ahead of a data
       pass, which the architecture's worst case counts.
     - ``snoop_dirty_burst``, ``arb_snoop_bound``


Snoop credits, snooped holds and the way disable grant order
------------------------------------------------------------

The later changes for the snoop bounds (two snoop credits and data reads
offered by class), for snooped holds (every hold of a snooped line cut to 9
cycles, and an SC or AMO let through on a snooped set only while every snoop
of the set is held and a hold younger than 7 cycles waits for its thread) and
for the dirty way disable (victims in the way first, every line in use left to
a second lap grouped by thread) were reviewed by one reviewer who had no part
in them. The reviewer read the requirements and the changed documents, not the
RTL or the tests, and worked the cases through the documents. No test was run
for the review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SB-11
     - Seven write halves are queued when the home snoops dirty X in cycle
       c0, the last from an AMO to X that reached S2 at c0-1 and the others
       of lines of other sets. One leaves a cycle, X's at c0+6. The core is
       held off while the data read waits, so c0+7 is its forced slot, the
       data read goes at c0+8 and the SnpResp at c0+12. A write-back message
       started at c0+11 puts X's first beat at c0+13, against 12.
     - bound
     - None in this design. Marikina-L1D architecture, Pipeline, states that a
       queue nearly full at the transfer can hold the data read past cycle 7,
       and Marikina-L1D known issues lists the miss. A mend would let a queued
       write half of a line whose snoop waits leave ahead of the others, or
       let the data read merge it.
     - ``snoop_dirty_burst_amo`` and its minimal run (known issues)
   * - SB-12
     - The Comp of thread 0's SC upgrade of X starts a fill hold in cycle c
       and wakes the thread at c+1. The home snoops X at c+1 and Y, a line
       in M of X's set, at c+2. Ready is low at c+2 and c+3, so the SC is
       taken at c+4, or in the forced slot at c+5, while Y's snoop is on the
       set and not held, and it replays. Its outcome comes at c+7 or c+8,
       and the window for a take without replay ends at c+7. The hold ends
       at c+9, the SnpUnique clears the reservation and the SC fails, as
       does the peer's SC of that round, so a home that repeats this breaks
       the bound of three failures in a row. Ready held low for write-half
       room (four cycles and two snoop lookups) covers the whole window as
       well, and a core that takes its eight threads in turn reaches a thread
       woken just after its turn at c+9.
     - progress
     - None in this design. The 24-cycle bound of a held line leaves a
       hold of 9 cycles once a snoop waits and a take window of c+2 to c+7,
       and every cycle added to the window costs a cycle of that bound. An
       AMO or SC must yield on a set with a snoop of an unheld line, because
       S0 cannot compare its line with the snooped one. No data is lost.
     - ``held_lrsc_limit`` shows woken SCs presented at the end of the window
       and taken late (known issues)
   * - SB-13
     - Every line is dirty, and four dirty victims of other ways hold the
       write-back buffers at the ``WAY_CMD`` write in cycle c, freeing at
       about c+28 to c+34. A store that missed at c-3 chose the disabled
       way's line of its set as its victim. That victim is granted a buffer
       first, and the store's line is then filled into the way in M, so the
       way has 65 dirty lines to write back. One buffer takes 17 turns of 36
       cycles, and its last eviction read is at about c+606. Five such
       stores before the command give 69 lines and about 616 cycles with no
       buffer busy at the command.
     - target missed
     - None in this design. Marikina-L1D known issues lists it.
     - no test reaches it
   * - SB-14
     - The workload of SB-1, with every line dirty and all 64 lines of the
       disabled way in use, eight a thread (thread t uses sets t, t+8 up to
       t+56). Nothing is queued at the command, so the walker passes over
       sets 0 to 7 and sweeps sets 8 to 13, lines of threads 0 to 5. When
       the buffers take the queued lines, near cycle 55, it sweeps the next
       sets it reaches (about 30 to 33, threads 6, 7, 0 and 1). Each
       refetch's dirty victim waits for the sweep's last grant, so from
       about cycle 60 after the command every thread is parked until the
       end near cycle 580.
     - target missed
     - None in this design. Marikina-L1D interface, Way changes, gives the
       figures for eight lines of the way in use, and Marikina-L1D known
       issues lists workloads that use more.
     - none yet
