Unit interfaces
===============

The block is split into units that meet at the ports below. Every record type
comes from ``mkl1_pkg``. A port named ``*_valid`` qualifies the record beside
it. A request with a ``*_ready`` answer moves in the cycle where both are high.
An event without ``ready`` must be taken in the cycle it is shown.

Every unit takes the counts ``NumThreads``, ``NumSets``, ``NumWays``,
``NumMshrs``, ``SbDepth``, ``MqDepth`` and ``NumWbb`` as parameters, and the
build options where they matter. Vectors indexed by thread, way, MSHR or
write-back buffer are sized by the package maximums, and entries past the
build's count are held at zero.

Timing words used below:

- *S1 query*: the pipeline drives an address from its S1 register. The unit
  answers combinationally from its own registers in the same cycle. The answer
  never depends on an event shown in the same cycle.
- *S2 event*: driven from the pipeline's S2 register in the S2 cycle. The
  receiving unit updates its registers at the end of that cycle, so a query
  in the next cycle sees the change.

The pipeline resolves the hazard between an event in S2 and a query in S1 of
the same cycle itself (the S2 bypass), for line state, store buffer contents,
miss queue and MSHR matches.

Pipeline (``mkl1_pipe``)
------------------------

The pipeline is the only writer of tags, data and line state. It holds the
line-state flops (``mkl1_line_state``), the tag and data arrays, the
read-modify-write word locks, the scrub queue and the per-thread fill capture
registers. Its main slot takes one operation a cycle by the priority snoop
lookup, snoop data, forced side operation, fill, eviction read, store buffer
ownership lookup, core request, hardware prefetch, sweep and maintenance. A
sweep or maintenance request that has waited four cycles takes the next core
slot, and a hardware prefetch that has waited two cycles takes the next
core slot that no sweep, maintenance request or eviction read takes. The
slot after three cycles with ``core_req_ready_o`` low is the core's even over
such a turn, unless the write-half queue has no room. The sweep then takes
its turn at most one cycle late and the prefetch at most three, and while
the queue has room ready is never low for more than three cycles in a row.
While an eviction read waits, no ownership lookup, prefetch or sweep of its
set is issued, and an AMO or SC taken on the set of a waiting eviction read
or snoop data pass replays, so the read-outs keep the bounds given in the
architecture (Marikina-L1D architecture, Pipeline).

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``core_req_valid_i``, ``core_req_i``, ``core_req_ppn_i``
     - in
     - ``core_req_t``, ``ppn_t``
     - core request at the top ports
   * - ``core_req_ready_o``
     - out
     - logic
     - from a register, decided one cycle ahead
   * - ``core_rsp_valid_o``, ``core_rsp_o``
     - out
     - ``core_rsp_t``
     - outcome at t+3 from a register
   * - ``outcome_valid_o``, ``outcome_o``
     - out
     - ``s2_outcome_t``
     - S2 event: the outcome of every core request, one cycle before it
       reaches the core. ``reissue`` marks a request that the pipeline
       recognised as the re-issue of the thread's parked request.
   * - ``outcome_misaligned_o``
     - out
     - logic
     - with ``outcome_valid_o``: the address is not a multiple of the size.
       A load, LR, SC or AMO so marked that completes has the error flag and
       read no line. Thread control uses it for LRs only.
   * - ``thread_parked_i``
     - in
     - ``thread_mask_t``
     - requests of these threads replay in S2, except a re-issue after wake
   * - ``hold_query_set_o``, ``hold_query_ways_i``
     - out, in
     - ``set_idx_t``, ``way_mask_t``
     - S1 query: held ways of the set
   * - ``sb_fwd_thread_o``, ``sb_fwd_line_o``, ``sb_fwd_word_o``, ``sb_fwd_i``
     - out, in
     - ``sb_fwd_t``
     - S1 query: newest bytes of the thread's own entries for the word, and
       whether a store could coalesce or hits a draining entry
   * - ``sb_full_i``, ``sb_empty_i``
     - in
     - ``thread_mask_t``
     - store buffer levels from registers
   * - ``sb_write_valid_o``, ``sb_write_o``
     - out
     - ``sb_write_t``
     - S2 event: a store enters its thread's store buffer
   * - ``sb_own_set_valid_o``, ``sb_own_set_o``
     - out
     - ``line_ref_t``
     - S2 event: the line is now E or M in this way, so every entry of every
       thread on the line becomes owned with this way
   * - ``sb_own_clear_valid_o``, ``sb_own_clear_o``
     - out
     - ``line_ref_t``
     - S2 event: the pass decided to remove or downgrade the line in this set
       and way, so every entry on it loses its owned mark
   * - ``sb_drain_valid_i``, ``sb_drain_i``, ``sb_drain_ready_o``
     - in, out
     - ``sb_drain_t``
     - oldest owned entry offered for draining (one offer a cycle, chosen by
       the store buffer); ``forced`` asks for a main slot
   * - ``sb_drain_done_valid_o``, ``sb_drain_done_thread_o``, ``sb_drain_done_entry_o``
     - out
     - ``thread_id_t``, ``sb_idx_t``
     - the entry's write has been performed and the entry frees
   * - ``sb_drain_abort_valid_o``, ``sb_drain_abort_thread_o``, ``sb_drain_abort_entry_o``
     - out
     - ``thread_id_t``, ``sb_idx_t``
     - an accepted drain was cancelled (its line lost ownership first); the
       entry stays and is offered again once owned
   * - ``sb_own_valid_i``, ``sb_own_i``, ``sb_own_ready_o``
     - in, out
     - ``sb_own_t``
     - ownership lookup for an unowned entry with no request outstanding
   * - ``sb_own_result_valid_o``, ``sb_own_result_o``
     - out
     - ``sb_own_t``, plus ``sb_own_result_requested_o``
     - S2 event: the lookup ended. Owned entries are marked through
       ``sb_own_set``. ``requested`` says a miss was sent for the line; when
       low and not owned, the store buffer offers the entry again later.
   * - ``miss_match_line_o``, ``miss_match_i``
     - out, in
     - ``line_addr_t``, ``miss_match_t``
     - S1 query against every miss queue entry and MSHR
   * - ``mq_room_i``, ``mq_demand_free_i``
     - in
     - ``thread_mask_t``
     - the thread's miss queue can take a non-demand miss, its demand slot is
       free (registers; the pipeline accounts for its own S2 miss)
   * - ``miss_valid_o``, ``miss_o``
     - out
     - ``miss_t``
     - S2 event: a miss, always accepted
   * - ``wbb_match_line_o``, ``wbb_match_i``
     - out, in
     - ``wbb_match_t``
     - S1 query against the write-back buffers
   * - ``fill_valid_i``, ``fill_i``, ``fill_data_i``, ``fill_poison_i``, ``fill_ready_o``
     - in, out
     - ``fill_req_t``, ``line_data_t``, ``line_poison_t``
     - install a line (or only upgrade its state when ``with_data`` is low);
       the data stay stable until ``fill_done``
   * - ``fill_done_valid_o``, ``fill_done_o``
     - out
     - ``fill_done_t``
     - S2 event: tag, data and state are written
   * - ``evict_valid_i``, ``evict_i``, ``evict_ready_o``
     - in, out
     - ``evict_pass_t``
     - read a whole line into a write-back buffer; with ``keep`` the line
       stays M and gets its clean-pending mark, else it becomes I (and stays
       reserved when it was the victim of a miss or a queued upgrade holds
       it). A read with ``maint`` (decided by a clean, a sweep or
       maintenance) acts only while its way holds ``line`` and, with
       ``keep``, only while that line is M; otherwise it changes nothing and
       reports the line not dirty
   * - ``evict_done_valid_o``, ``evict_done_o``
     - out
     - ``evict_done_t``
     - S2 event: the line's data, corrected, with poison per word
   * - ``snp_lookup_valid_i``, ``snp_lookup_i``, ``snp_lookup_ready_o``
     - in, out
     - ``snp_req_t``
     - snoop lookup pass
   * - ``snp_data_valid_i``, ``snp_data_i``, ``snp_data_ready_o``
     - in, out
     - ``snp_req_t``
     - snoop data pass: re-checks the state in its own S2, reads the line,
       applies the state change
   * - ``snp_result_valid_o``, ``snp_result_o``, ``snp_line_data_o``, ``snp_line_poison_o``
     - out
     - ``snp_result_t``, ``line_data_t``, ``line_poison_t``
     - S2 event: what the pass did; data valid when ``dirty`` is set on a
       data pass
   * - ``line_removed_valid_o``, ``line_removed_o``
     - out
     - ``line_ref_t``
     - S2 event: a valid line left the array or lost E/M (snoop, eviction,
       sweep, maintenance, parity error). Reservations on it clear. Set and
       way are exact. A parity drop gives the line of the dropping pass.
   * - ``rsv_set_valid_o``, ``rsv_set_thread_o``, ``rsv_set_line_o``
     - out
     - ``thread_id_t``, ``line_addr_t``
     - S2 event: an LR completed without the error flag. The thread's
       reservation moves to the line, whatever line it was on.
   * - ``rsv_set_lost_o``
     - out
     - logic
     - with ``rsv_set_valid_o``: a drain of another thread to the line started
       after the LR read its word, so the thread is left no reservation
   * - ``rsv_write_valid_o``, ``rsv_write_thread_o``, ``rsv_write_line_o``
     - out
     - ``thread_id_t``, ``line_addr_t``
     - S2 event: a write to the line by this thread (drain, AMO, SC). The
       other threads' reservations on the line clear.
   * - ``rsv_write_drain_o``
     - out
     - logic
     - with ``rsv_write_valid_o``: the write is a store buffer drain, not the
       S2 pass's own AMO or SC write
   * - ``rsv_query_thread_o``, ``rsv_query_line_o``, ``rsv_query_valid_i``
     - out, in
     - ``thread_id_t``, ``line_addr_t``, logic
     - S1 query for an SC
   * - ``amo_op_o``, ``amo_size_o``, ``amo_old_o``, ``amo_operand_o``, ``amo_result_i``
     - out, in
     - ``amo_e``, ``size_e``, ``word_t``
     - combinational AMO function, operands at bit 0
   * - ``repl_set_o``, ``repl_thread_o``, ``repl_valid_ways_o``, ``repl_exclude_o``, ``repl_victim_i``, ``repl_none_i``
     - out, in
     - ``way_mask_t``, ``way_idx_t``, logic
     - S1 query: victim for a miss of the thread; ``repl_none_i`` when every
       allowed way is excluded
   * - ``owed_reads_i``
     - in
     - ``owed_read_t [OwedReads]``
     - eviction reads decided and not yet run, queued or in a write-back
       buffer; their ways, and the hit way of a sweep pass in S2 of the same
       set, are kept out of victim choice
   * - ``repl_touch_valid_o``, ``repl_touch_set_o``, ``repl_touch_way_o``
     - out
     - 
     - S2 event: PLRU update on a hit or a fill
   * - ``sweep_valid_i``, ``sweep_i``, ``sweep_ready_o``
     - in, out
     - ``maint_req_t``
     - sweep or maintenance lookup pass
   * - ``maint_result_valid_o``, ``maint_result_o``
     - out
     - ``maint_result_t``
     - S2 event: the pass result; a clean line was invalidated (or cleaned
       needs nothing), a dirty line was marked evicting (``need_evict``), a
       line under an MSHR in SM_A was left alone (``skipped``)
   * - ``state_read_set_i``, ``state_read_o``
     - in, out
     - ``set_idx_t``, ``line_state_t [MaxWays]``
     - second read port of the line-state flops, for the sweep walk
   * - ``way_disabled_i``
     - in
     - ``way_mask_t``
     - ways that no new fill may target
   * - ``cbo_valid_o``, ``cbo_thread_o``, ``cbo_i``, ``cbo_busy_i``
     - out, in
     - ``maint_req_t``, ``thread_mask_t``
     - S2 event: a clean or invalidate by address handed to the maintenance
       engine; a thread whose engine slot is busy parks with ``ParkMaint``
   * - ``err_valid_o``, ``err_o``
     - out
     - ``err_report_t``
     - S2 event: one error report a cycle
   * - ``pf_valid_i``, ``pf_i``, ``pf_ready_o``
     - in, out
     - ``pf_req_t``
     - a hardware prefetch candidate, taken as a ``MainPrefetch`` pass
   * - ``pf_train_valid_o``, ``pf_train_o``
     - out
     - ``pf_train_t``
     - S2 event: a training event (Marikina-L1D interface, Hardware
       prefetch)
   * - ``pf_events_o``
     - out
     - ``pf_events_t``
     - S2 event: ``pass``, with exactly one of ``sent`` and ``drop``, for a
       MainPrefetch pass; ``useful`` for a demand hit that clears a
       prefetched bit; ``late`` for a join of a ``hw_only`` miss
   * - ``pf_busy_o``
     - out
     - ``thread_mask_t``
     - threads with a MainPrefetch pass in S0, S1 or S2
   * - ``mq_free_i``, ``mshr_spare_i``
     - in
     - ``mq_count_t [MaxThreads]``, ``mshr_count_t``
     - the rooms of the miss queues (registers; the pipeline accounts for
       its own S2 miss)
   * - ``pf_giveback_valid_o``, ``pf_giveback_o``
     - out
     - ``pf_req_t``
     - a MainPrefetch pass that S2 dropped for MSHR or queue room, to the
       prefetcher in that S2 cycle
   * - ``prefetch_drop_o``
     - out
     - logic
     - S2 event: a core prefetch dropped (counter 54)
   * - ``way_predict_i``
     - in
     - logic
     - ``WAY_PREDICT`` bit 0 from the registers, registered again inside
   * - ``word_read_o``, ``ways_read_o``
     - out
     - logic, ``way_count_t``
     - a word-reading core pass in S1, and the number of ways whose bank it
       enabled in S0 (counters 62 and 63)

Way prediction (``mkl1_way_predict``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline places the copy of the partial tags beside the line-state flops
and takes the S0 read mask of a word read from it (Marikina-L1D
architecture, Way prediction). The line-state flops give it the valid ways of
the set of the core request through a third read port (``predict_set_i``,
``predict_valid_o``), and the data array takes the mask as
``main_word_ways_i``. In a word read it requests the bank of a way only
where the way's bit is set.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``enable_i``
     - in
     - logic
     - ``WAY_PREDICT`` bit 0, registered here before use
   * - ``lookup_valid_i``, ``lookup_set_i``, ``lookup_tag_i``
     - in
     - logic, ``set_idx_t``, ``partial_tag_t``
     - a word-reading core pass in S0 (for the assertions only), the set of
       the request at the core port and the low bits of ``core_req_ppn_i``
   * - ``valid_ways_i``
     - in
     - ``way_mask_t``
     - ways of the S0 set that are not I in the line-state flops
   * - ``mshr_info_i``, ``tag_fix_i``
     - in
     - ``mshr_info_t [MaxMshrs]``, ``tag_fix_t``
     - SM_A MSHRs and the pending tag rewrite, whose ways are always read
   * - ``s1_op_i``, ``s2_op_i``
     - in
     - ``pipe_op_t``
     - passes in S1 and S2; the way of a fill pass in the S0 set is always
       read
   * - ``wr_valid_i``, ``wr_set_i``, ``wr_way_i``, ``wr_line_i``
     - in
     - logic, ``set_idx_t``, ``way_idx_t``, ``line_addr_t``
     - the tag array's write, from the same fill or tag rewrite
   * - ``read_ways_o``
     - out
     - ``way_mask_t``
     - ways whose bank a word read of the request at the port enables; the
       data array applies it only in a cycle of a word read
   * - ``check_valid_i``, ``check_set_i``, ``check_ways_i``, ``check_tags_i``
     - in
     - logic, ``set_idx_t``, ``way_mask_t``, ``partial_tag_t [MaxWays]``
     - a pass in S1 that read the tags, its valid ways with good tag parity
       and the partial bits of their stored tags, for the assertion that the
       copy agrees with the tag array

Thread control (``mkl1_thread_ctrl``)
-------------------------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``outcome_valid_i``, ``outcome_i``, ``misaligned_i``
     - in
     - ``s2_outcome_t``, logic
     - from the pipeline. A misaligned LR starts no LR hold.
   * - ``wake_o``
     - out
     - ``thread_mask_t``
     - to ``core_wake_o``, never before the cycle of the park outcome
   * - ``thread_parked_o``
     - out
     - ``thread_mask_t``
     - to the pipeline
   * - ``drain_urgent_o``
     - out
     - ``thread_mask_t``
     - the thread is parked on its store buffer (full or drain)
   * - ``mshr_wake_valid_i``, ``mshr_wake_i``
     - in
     - ``wake_t``
     - an MSHR completed; starts a fill hold on the line, three cycles after
       the arbiter issued the fill pass. Two completions are at least
       ``FillPassSpacing`` cycles apart
   * - ``sb_freed_i``, ``sb_empty_i``
     - in
     - ``thread_mask_t``
     - an entry freed this cycle; the store buffer is empty
   * - ``maint_idle_i``
     - in
     - ``thread_mask_t``
     - the thread has no by-address maintenance in flight
   * - ``config_park_i``, ``quiesced_o``
     - in, out
     - ``thread_mask_t``
     - park and release from the registers; parked with nothing in flight
   * - ``pf_idle_i``
     - in
     - ``thread_mask_t``
     - the thread has no prefetch candidate and no MainPrefetch pass in the
       pipeline (all ones without the prefetcher)
   * - ``miss_idle_i``
     - in
     - ``thread_mask_t``
     - the thread has no miss queue entry
   * - ``hold_query_set_i``, ``hold_query_ways_o``
     - in, out
     - 
     - S1 query from the pipeline
   * - ``hold_o``
     - out
     - ``hold_entry_t [HoldEntries]``
     - the fill hold entries, then one LR hold entry per thread, for the
       snoop table
   * - ``snp_wait_valid_i``, ``snp_wait_line_i``
     - in
     - ``[SnoopEntries]``
     - lines with a waiting snoop: no new hold starts on them, and their
       holds end at ``SnoopedHoldCycles``
   * - ``hold_threads_o``
     - out
     - ``thread_mask_t``
     - registered: the threads that a hold younger than
       ``SnoopedHoldTakeCycles`` waits for, none while a hold of a line with
       a waiting snoop is older, for the AMO and SC pass on snooped sets in
       S0

Store buffer (``mkl1_store_buffer``)
------------------------------------

Its ports mirror the pipeline's ``sb_*`` ports, and it also drives
``sb_freed_o``, ``sb_empty_o`` and ``sb_full_o`` and takes ``drain_urgent_i``
from thread control. An offered drain is ``forced`` when it has waited
``SideForceCycles`` cycles or its thread is urgent.

Atomics (``mkl1_atomics``) and replacement (``mkl1_replace``)
------------------------------------------------------------

These mirror the pipeline's ``rsv_*``, ``amo_*``, ``repl_*`` and
``line_removed`` ports. ``mkl1_replace`` also takes ``part_mask_i``
(``way_mask_t [MaxThreads]``) and ``way_disabled_i``.

Miss queues and MSHRs (``mkl1_miss_queue``, ``mkl1_mshr``)
---------------------------------------------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``miss_valid_i``, ``miss_i``, ``miss_match_line_i``, ``miss_match_o``, ``mq_room_o``, ``mq_demand_free_o``
     - 
     - 
     - mirror the pipeline
   * - ``mshr_info_o``
     - out
     - ``mshr_info_t [MaxMshrs]``
     - for the fill path and the snoop table
   * - ``req_valid_o``, ``req_o``, ``req_ready_i``
     - out, in
     - ``l2_send_t``
     - L2 request to the link layer
   * - ``evict_req_valid_o``, ``evict_req_o``, ``evict_req_ready_i``
     - out, in
     - ``evict_req_t``
     - a dirty victim needs a write-back buffer
   * - ``evict_req_done_valid_i``, ``evict_req_done_tag_i``
     - in
     - 
     - the victim is in a write-back buffer
   * - ``dat_received_valid_i``, ``dat_received_mshr_i``
     - in
     - 
     - both beats of the MSHR's CompData are in a fill buffer
   * - ``wbb_free_i``
     - in
     - ``logic [MaxWbb-1:0]``
     - the buffer got its WbAck and is free
   * - ``fill_done_valid_i``, ``fill_done_i``, ``line_removed_valid_i``, ``line_removed_i``
     - in
     - 
     - from the pipeline
   * - ``owed_reads_i``
     - in
     - ``owed_read_t [OwedReads]``
     - as the pipeline's; an MSHR whose way has a read owed does not send
   * - ``mshr_wake_valid_o``, ``mshr_wake_o``
     - out
     - ``wake_t``
     - one cycle after ``fill_done``
   * - ``miss_idle_o``
     - out
     - ``thread_mask_t``
     - 
   * - ``mq_free_o``
     - out
     - ``mq_count_t [MaxThreads]``
     - the thread's free entries (register, see below)
   * - ``mshr_spare_o``
     - out
     - ``mshr_count_t``
     - MSHRs free after the misses already queued (register)

The miss queue grants an MSHR with the state its entry had at the start of
the cycle. A store that joins the line, or a removal of the line's copy, in
the grant cycle is applied by the MSHR to its new entry, as to the entries it
already holds. This keeps the S2 events off the grant path.

A removal clears the upgrade bit of a waiting entry whose set and way it
names, and the MSHR file ends an upgrade in the same way. The line is not
compared, because a tag parity drop names the line of the dropping pass. The
entry is then granted as a miss into the same way, which asks for ReadUnique
because its kind wants ownership. ``upgrade_ways_o`` stops naming the way, and
from then on only the reserved bit that a SnpUnique or a tag parity drop
leaves in the line state keeps it out of victim choice.

A miss with ``hw`` set makes a ``hw_only`` entry, and its MSHR inherits the
mark. Any other miss that joins the entry or MSHR clears it, and
``miss_match_o.hw_only`` shows it to S1. An entry's class in MSHR allocation
is that of the most urgent request that has joined it (demand, then
ownership, then prefetch). ``mshr_info_o.hw_only`` goes to the fill path,
which copies it into ``fill_req.prefetched`` when it offers the fill and
holds it while the offer waits.

``mq_free_o`` and ``mshr_spare_o`` are written at the end of a cycle from
the entries as they stood in that cycle and the miss that arrived in it,
which counts as one entry taken (and, unless it joins another, as one queued
miss). So in S2 they count every earlier miss, and the pipeline has only its
own S2 miss to account for. A release or a join shows a cycle later, which
can only hold a prefetch back. ``mshr_spare_o`` is the free MSHRs less the
queued misses, and reads 0 when the queued misses outnumber the free MSHRs.
A miss with ``hw`` set, and a store's ownership request, arrive only while
their thread has ``MqMinFreeEntries`` free, and a prefetch of either kind
arrives only while ``mshr_spare_o`` is at least ``prefetch_min_free``. A
queued prefetch counts in the spare itself, so it is granted an MSHR while
the spare, not limited at 0, is at least ``prefetch_min_free - 1``, or as an
ownership request once it has waited ``PrefetchAge`` cycles, a parameter of
the queue and the top (``PrefetchAgeCycles``, 64, by default). The queue
never drops a miss it has taken. ``prefetch_ok_o`` is ``mshr_spare_o`` compared
with ``prefetch_min_free``, for the core prefetch in S2.

Coherence and fill path (``mkl1_coherence``, ``mkl1_fill_evict``)
-----------------------------------------------------------------

They own the six L2 links and ``l1_active_o``. Toward the pipeline they
mirror the ``snp_*``, ``fill_*``, ``evict_*`` and ``wbb_match`` ports, and
take ``fill_done``, ``evict_done`` and ``snp_result``. Toward the MSHRs they
mirror ``req_*``, ``evict_req_*``, ``dat_received``, ``wbb_free`` and take
``mshr_info``. A second eviction request port (``sweep_evict_req_*``) serves
the reconfiguration controller. They drive ``snp_wait_*`` and ``owed_o``
(``owed_read_t [MaxWbb]``, a buffer granted and its eviction read not yet
run), and take ``hold_i``.

Decisions on the fill and snoop ports:

- One install is in the pipeline at a time. ``fill_data`` follows the buffer
  in flight until its ``fill_done``, and a new install is offered from the
  cycle after.
- ``dat_received`` pulses the cycle after the second beat of a CompData. A
  Comp is not announced, and its install carries ``with_data`` low and grant M.
- ``evict_req_done`` and ``sweep_evict_req_done`` pulse the cycle after
  ``evict_done``, also when the line was no longer dirty. The buffer then
  frees at once and sends nothing.
- ``wbb_free`` pulses the cycle after a buffer frees, which is after its
  WbAck, its data beats and any snoop answer it gives.
- ``wbb_match`` hits from the buffer's grant on, with ``WbbWcA`` for a
  WriteClean and ``WbbWbA`` otherwise.
- ``clean_ack_valid``, ``clean_ack`` (``line_ref_t``, to the pipeline): the
  WbAck of a WriteClean whose way still holds the line and whose buffer no
  later clean read of that set and way has superseded. The pipeline makes the
  line E if it is M with the clean-pending mark, and leaves it alone
  otherwise, also when a clean read sets the mark in the same cycle.
- Of the WriteCleans of one set and way, the one loaded last is sent after
  all the others.
- A snoop lookup gives ``SnpActWaitHold`` for a held line,
  ``SnpActWaitInstall`` for a line whose data is received but not installed,
  ``SnpActNeedData`` for a line in M, and for a line in E while a side word
  lock of the line is held, because a partial drain's write half will make
  the line M (owned marks cleared, state kept), ``SnpActAnswered`` with the
  final state applied for E or S, ``SnpActFromWbb`` for an absent line in a
  WriteBack buffer, and ``SnpActAnswered`` with I otherwise. The data pass is
  issued only once no side word lock of its line and no AMO or SC pass of
  its set in S1 or S2 is left. It re-checks the same cases and answers a
  line in M with ``dirty`` set and the line's data.
- A snoop waiting for an install raises ``snp_wait`` only from the cycle after
  the line's ``fill_done``.

Prefetcher (``mkl1_prefetch``)
------------------------------

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
   * - ``enable_i``
     - in
     - ``thread_mask_t``
     - ``PREFETCH_CTRL`` enables less ``THREAD_PARK``, from registers
   * - ``distance_i``
     - in
     - ``distance_t``
     - 1 to 8, from a register
   * - ``train_valid_i``, ``train_i``
     - in
     - ``pf_train_t``
     - the pipeline's S2 training event
   * - ``cand_valid_o``, ``cand_o``, ``cand_ready_i``
     - out, in
     - ``pf_req_t``
     - the offered candidate, from registers; taken when both are high
   * - ``idle_o``
     - out
     - ``thread_mask_t``
     - the thread's candidate register is empty
   * - ``mq_free_i``, ``mshr_spare_i``
     - in
     - ``mq_count_t [MaxThreads]``, ``mshr_count_t``
     - the rooms as the miss queues register them
   * - ``giveback_valid_i``, ``giveback_i``
     - in
     - ``pf_req_t``
     - a MainPrefetch pass that S2 dropped for MSHR or queue room, in its S2
       cycle

Each entry holds ``valid``, ``page`` (``ppn_t``), ``last``
(``page_line_t``), ``stride`` (``stride_t``), ``confidence``, ``count``
(0 to 8), ``store`` and a running ``pointer``, 8 bits signed. The pointer
always equals ``last + (count + 1) * stride``, so the rules below give only
``last`` and ``count``. Each thread has one ``older`` bit naming the entry to
replace.

We number cycles from the take. A candidate taken in cycle c (``cand_valid_o``
and ``cand_ready_i`` both high) makes its pass in S0 in c, S1 in c+1 and S2
in c+2, since the pipeline never stalls. The unit keeps its own record of the
takes of the last three cycles (thread and entry). These are its passes in
S0 to S2.

Training and candidates
~~~~~~~~~~~~~~~~~~~~~~~

- An event shown in cycle t is registered at the end of t and applied at the
  end of t+1 to the entries as they stood in t+1, following Marikina-L1D
  interface, Hardware prefetch. It is ignored when the thread's
  ``enable_i`` is low in t+1. An empty entry is taken before the ``older``
  one, entry 0 before entry 1.
- An event on an entry is one of three kinds. A zero delta leaves the entry
  as it is. A stride match (the delta equals the stride) raises the
  confidence and moves ``last`` to the event's line. Any other delta, and an
  event that takes an entry for a new page, renews the entry (new stride or
  page, confidence 0, count 0).
- A thread's candidate register is filled at the end of a cycle c from one
  entry as it stood in c. The entry must be valid with confidence at least 2,
  count below ``distance_i`` and pointer from 0 to 63, its thread enabled,
  its candidate register empty, no event of the thread applied in c (whether
  or not it then changes anything), and no pass of the thread in S2 in c (a
  take of the thread in c-2), since a give-back may be applied in c. Of the
  eligible pairs of thread and entry, the first at or after the fill pointer
  (thread-major, entry 0 before 1) is taken, and the pointer moves to the
  pair after it. One register is filled a cycle. The candidate names its
  entry, the line ``{page, pointer[5:0]}`` and ``write`` for a store entry.
- While ``enable_i`` of a thread is low, its entries and candidate register
  are emptied at the end of every cycle. A candidate taken in the cycle the
  enable falls still makes its pass.
- After reset every entry, candidate register, hold flag and take record is
  empty, and both pointers are at thread 0, entry 0.

Offer against the rooms
~~~~~~~~~~~~~~~~~~~~~~~

The offer reads registers only. At the end of every cycle c-1 the unit
registers, for each thread t, whether its candidate is held in cycle c:

- held for thread room when ``mq_free_i[t] < MqMinFreeEntries + P(t)``, where
  P(t) counts the takes of thread t in cycles c-3, c-2 and c-1;
- held for MSHR room when ``mshr_spare_i < prefetch_min_free(NumMshrs) + P``,
  where P counts the takes of every thread in those three cycles.

Both compare the rooms as shown in c-1. The takes of c-3 to c-1 are exactly
the passes whose misses that view does not yet hold, so a candidate offered
in c still finds the room in its S2, unless a demand miss or ownership
request of the thread, or of any thread for the MSHRs, arrives meanwhile. A
thread's takes are at least two cycles apart, so P(t) is at most 2 and P at
most 3.

- ``cand_valid_o`` is high in c while any candidate register is full and not
  held. ``cand_o`` is the candidate of the first such register at or after
  the offer pointer, which moves to the thread after it when it is taken. A
  held candidate stays in its register.
- A take at the end of c empties the register and raises its entry's count
  by one, unless an event applied in c renews the entry or a give-back
  applied in c lowers the entry's count (see below). Every take makes its
  pass, is recorded and counts in P(t) and P.
- The offer is not held like other requests. ``cand_valid_o`` can fall
  without a take when the offered register is emptied, or when its thread or
  the MSHR room becomes held, and ``cand_o`` can change while it waits when a
  register nearer the offer pointer fills or is released. The pipeline takes
  what is shown in the cycle of the take.

Give-back
~~~~~~~~~

``giveback_valid_i`` is high in the S2 cycle of a pass that S2 dropped for
MSHR or queue room, so a give-back shown in cycle c+2 belongs to the take of
cycle c. ``giveback_i`` repeats that pass's thread and line. The unit applies
it at the end of c+2 to the entry its take record names.

- The take is stale, and its give-back is ignored, when the thread's
  ``enable_i`` was low in any cycle from c to c+2, when an event applied in
  any cycle from c to c+2 renewed the entry, or when the take itself was
  cancelled by a give-back (below).
- Otherwise, if the entry's count in c+2 is at least one, the give-back
  lowers it by one, so the pointer moves back one stride and the same line is
  asked for again. With the count at zero, demand accesses have already
  reached the line, and the give-back changes nothing.
- An applied give-back that lowers the count also takes back the thread's
  waiting candidate if it came from the same entry. A register that is not
  taken in c+2 is emptied. A take of that register in c+2 still makes its
  pass, but leaves the entry's count alone and is recorded as stale, so its
  own give-back is ignored. Either way the next candidate of the entry is the
  line given back, and no line of the stream is skipped. A thread's takes
  are at least two cycles apart, so no other take of the entry lies between
  the two.

Count and candidate in one cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let n be an entry's count in cycle a, T one when a take of the entry in a
raises the count (as above), and G one when a give-back applied in a lowers
it. T and G are never both one. At the end of a:

- with no event on the entry, or a zero delta, the count becomes n + T - G;
- with a stride match it becomes the larger of n + T - G - 1 and 0, and
  ``last`` moves to the event's line;
- with a renewing event the entry takes its new value and both the take
  and the give-back are dropped.

A thread's full candidate register that is not taken in a is emptied at the
end of a when an event applied in a renews its entry, when a give-back
applied in a lowers its entry's count, or when an event applied in a is a
stride match on its entry with n at zero. In the last case the demand access
has landed on the candidate's own line (the pointer with the count at zero),
so the candidate is spent and the entry asks next for the line one stride
past the access.

Reconfiguration (``mkl1_reconfig``)
-----------------------------------

It drives the pipeline's ``sweep_*`` and ``state_read_set`` ports, the fill
path's ``sweep_evict_req_*`` port (tags with bit 4 set belong to the walker,
others name the thread of a core clean or invalidate), ``alloc_disabled_o``
(to ``way_disabled_i`` of the pipeline and the replacement unit), and
``cbo_busy_o`` and ``maint_idle_o``. It takes the pipeline's ``cbo_*`` event.

- The pipeline gives exactly one ``maint_result`` for every accepted sweep
  pass, in the order the passes were accepted.
- A pass on a line that is already marked evicting, or under an MSHR in SM_A,
  reports ``skipped`` and changes nothing.
- ``MaintClean`` on a dirty line reports ``need_evict`` and leaves the line M
  without the evicting mark, since the write-back buffer keeps it (WriteClean).
  ``MaintInval`` and ``MaintFlush`` on a dirty line mark it evicting and report
  ``need_evict``. On a clean line they invalidate it.
- ``owed_o`` (``owed_read_t [MaintEvictDepth]``) gives the set and way of
  every entry of the write-back queue. The top joins it with the fill path's
  ``owed_o`` into ``owed_reads`` for the pipeline and the MSHRs.
- The walker skips a way whose state is invalid, and walks the way again while
  it finds a reserved or evicting line there.

Error and status (``mkl1_err_status``) and registers (``mkl1_apb_regs``)
----------------------------------------------------------------------

The error unit takes the pipeline's ``err_*`` event and ``perf_events_t`` from
the top, which gathers each field from the unit that sees the event. It asks
the reconfiguration controller for a way disable through ``retire_*``.

- Error reports and counter events are registered on entry and act one cycle
  later. The counter enable and clear are applied in the cycle of the event.
- The completer decodes the address and reads the selected register in the
  setup phase, and registers both. A read returns the register as it stood in
  the cycle before the access phase.
- ``retire_valid_o`` holds its way until ``retire_ready_i``. A way is due only
  in the cycle its count reaches the threshold, and due ways are asked for in
  way order.
- The registers drive ``pf_enable_o`` (``thread_mask_t``) and
  ``pf_distance_o`` (``distance_t``, 1 to 8) from ``PREFETCH_CTRL``. The top
  masks the enable with ``THREAD_PARK`` for the prefetcher. The counters take
  the pipeline's ``pf_events_o`` through ``perf_events_t``.
- The registers drive ``way_predict_o`` from ``WAY_PREDICT`` bit 0 (reset 1)
  in every build. The top takes ``word_read_o`` and ``ways_read_o`` of the
  pipeline into ``perf_events_t`` as ``word_read`` and ``ways_read``.
  Counter 63 adds ``ways_read`` rather than one.

Later decisions
---------------

These were settled while the units were joined at the top.

- ``config_stop_o`` of thread control (a register copy of ``config_park_i``)
  goes to the pipeline's ``config_stop_i``. A request of such a thread parks
  in S2 with ``ParkConfig``.
- The pipeline takes ``wake_i`` from thread control. A request of a thread
  that waits for its wake, up to and including the wake cycle, or that is
  taken in the cycle in which a replay of the thread by a pass that was not
  doomed is shown, replays. The re-issue is the thread's first request after
  the wake.
- ``rsv_sc_valid_o`` and ``rsv_sc_thread_o`` of the pipeline pulse for every
  SC that completes in S2. The atomics unit ends that thread's reservation.
  ``line_removed`` fires only when a line leaves the array, so SnpShared
  leaves reservations alone.
- ``prefetch_ok_i`` of the pipeline comes from the miss queues. While it is
  low a prefetch that misses reserves no way and sends no miss.
- ``upgrade_set_o`` and ``upgrade_ways_i`` of the pipeline meet the miss
  queues' ``upgrade_set_i`` and ``upgrade_ways_o``. The ways of upgrades
  still queued are kept out of victim choice.
- ``sb_drain_done`` and ``sb_drain_abort`` come from a register, one cycle
  after the drain's write. A drain whose line is dropped from its way between
  acceptance and write ends with an abort, and its entry waits for ownership
  again.
- An MSHR sends its request only while no eviction read is owed on its way,
  even when a snoop has taken the victim meanwhile. Its own victim's read is
  tracked in the MSHR, and every other read comes from ``owed_reads``, which
  the MSHR file matches against its entries into a register. A read decided
  in S2 reaches ``owed_reads`` a cycle later, which no entry can meet, since
  sweeps and maintenance skip reserved ways and queued upgrades.
- ``mshr_wake`` pulses on every fill, with ``threads`` (demand misses) and
  ``own_threads`` (store ownership granted) possibly empty.
- ``hold_expired_o`` of thread control pulses when a hold reaches its time
  limit, for the counters.
