Marikina-L1D protocol
=====================

The cache keeps MESI state per line in flops beside the tag array, and every
change of that state is made by one pass of the access pipeline in its S2.
Misses, upgrades and write-backs add transient states held in the MSHRs and
write-back buffers. The L2 home agent orders all requests to a line. This
note gives the states, the events that change them, the home's rules, and
what the two protocol models in ``model/`` check. The tables are taken from
the models (``model/msg.m`` for messages, ``model/pipe.m`` for passes).

States
------

.. list-table::
   :header-rows: 1

   * - state
     - held in
     - meaning
   * - I, S, E, M
     - line state flops
     - MESI state of the line in its way
   * - reserved
     - line state flops
     - the way waits for a fill; it is no victim and no hit
   * - evicting
     - line state flops
     - dirty victim waiting for its eviction read; loads may hit it
   * - clean-pending
     - line state flops
     - set by a WriteClean, cleared by every store drain, SC or AMO write
   * - prefetched
     - line state flops
     - set by the fill of a hardware prefetch that no request joined
   * - IS_D, IM_D
     - MSHR
     - ReadShared or ReadUnique sent, waiting for CompData
   * - SM_A
     - MSHR
     - CleanUnique sent, the line is still S in its way
   * - WB_A, WC_A
     - write-back buffer
     - WriteBack or WriteClean sent, waiting for WbAck

A store buffer entry is owned when it has recorded the way of its line in E
or M. Each thread has one reservation (line and valid bit) and at most one LR
hold. A line may carry a fill hold and LR holds at once.

Line events
-----------

Core passes, for a line in the array (S2 of the access):

.. list-table::
   :header-rows: 1

   * - state
     - event
     - next state, action
   * - S, E, M
     - load, LR
     - same; data returned; LR sets the reservation and starts the thread's
       LR hold unless a snoop to the line waits
   * - E, M
     - store pass
     - M; entry owned (E to M silently)
   * - S
     - store pass
     - S; ownership miss queued, MSHR sends CleanUnique (SM_A)
   * - E, M
     - SC with reservation
     - M; word locked, write in the next slot, every reservation on the
       line cleared
   * - S
     - SC with reservation
     - S; CleanUnique (SM_A), thread parks and re-issues the SC after Comp
   * - any
     - SC without reservation
     - same; SC fails
   * - evicting
     - store, SC, AMO
     - replay until the eviction read has moved the line out
   * - snoop data pass owed
     - SC, AMO
     - may complete; its write half holds the word lock, and the data pass
       waits until no word lock of its line, and no SC or AMO pass of its
       set in S1 or S2, is left. One taken on the set while the data pass
       waits for its slot replays
   * - any
     - access to a word locked by an SC or AMO
     - replay
   * - I
     - load, LR, store, AMO
     - miss: joins a matching MSHR or miss queue entry, waits for a
       write-back buffer holding the line, or reserves a victim way
   * - E, M (owned entry)
     - drain side write
     - M, clean-pending cleared; other threads' reservations cleared in the
       drain's S2; entry freed in the drain's S2

Fills and acknowledgements:

.. list-table::
   :header-rows: 1

   * - state
     - event
     - next state, action
   * - reserved, IS_D
     - CompData S or E
     - S or E (M when a store waits on the MSHR); CompAck; waiters woken and
       their words captured; fill hold unless a snoop waits; an MSHR that a
       store joined after ReadShared left follows with CleanUnique (SM_A)
   * - reserved, IM_D
     - CompData M
     - M; CompAck; waiters woken, waiting entries owned; fill hold
   * - S, SM_A
     - Comp
     - M; CompAck; waiters woken, entries owned; fill hold
   * - M, WC_A of the newest clean copy, clean-pending
     - WbAck
     - E; buffer freed
   * - any other, WB_A or WC_A
     - WbAck
     - unchanged; buffer freed

Snoops (lookup pass in S2, and for a dirty line a data pass):

.. list-table::
   :header-rows: 1

   * - state
     - SnpShared
     - SnpUnique
   * - M
     - data pass, SnpResp S with data, dirty; line S
     - data pass, SnpResp I with data, dirty; line I
   * - E, S
     - SnpResp S; line S
     - SnpResp I; line I; reservations cleared
   * - S under SM_A
     - SnpResp S
     - SnpResp I; way stays reserved; MSHR continues as IM_D
   * - S with an upgrade queued
     - SnpResp S
     - SnpResp I; way reserved for the queued entry, which is sent as
       ReadUnique
   * - I, line in WB_A with data
     - SnpResp I with the buffer's data, dirty
     - the same
   * - I otherwise (also IS_D, IM_D)
     - SnpResp I
     - SnpResp I
   * - E under a word lock of the line
     - as M, the data pass waiting for the lock
     - as M, the data pass waiting for the lock
   * - held
     - waits
     - waits

The lookup clears the owned marks of every store buffer entry on the line,
and the data pass clears them again. The data pass re-checks the line in its
S2 and answers from the write-back buffer when the line has left the array.

Evictions, sweeps and maintenance:

.. list-table::
   :header-rows: 1

   * - state
     - event
     - next state, action
   * - S, E
     - chosen as victim, swept, invalidated
     - I silently; owned marks and reservations cleared
   * - M
     - chosen as victim, swept, invalidated
     - evicting, owned marks cleared; the eviction read moves the line to
       a buffer (WB_A), sends WriteBack and clears the reservations
   * - evicting, no longer M
     - eviction read
     - a snoop took or downgraded the line meanwhile; dropped without data
   * - M
     - clean (by address, by set and way, whole cache)
     - clean read to a buffer (WC_A), WriteClean, clean-pending set; line
       stays M
   * - not M, or another line or none in the way
     - clean read
     - unchanged; buffer freed without a message
   * - another line or none in the way
     - eviction read of a sweep or maintenance
     - unchanged; buffer freed without a message
   * - S under SM_A
     - sweep, maintenance
     - skipped and retried once the MSHR completes
   * - S with an upgrade queued
     - swept, invalidated, tag parity error
     - I; way reserved for the queued entry, which is sent as ReadUnique
   * - S under SM_A
     - tag parity error
     - tag rewritten from the MSHR's address, line kept

A clean of a line whose WriteClean is still open copies the line again into
another buffer and sends a second WriteClean. Only the WbAck of the newest
copy can make the line E, because a store written between two copies is only
in the newer one. Older WriteCleans of the line are sent before the newest,
so the home writes the newest copy last. A snoop between two WbAcks finds the
line in M and answers with its data. These rules sit in the write-back
buffers, so they hold for every source of a clean read (clean by address, by
set and way, and the whole-cache clean). The way-disable sweep writes lines
back with WriteBack, and its removal of a line ends the clean of any
WriteClean of it still open.

Hardware prefetches (``MainPrefetch`` pass in S2, and its fill):

.. list-table::
   :header-rows: 1

   * - state
     - condition
     - next state, action
   * - any
     - a way changed since S1, or the word is locked
     - dropped, where a core access would replay
   * - S, E, M, evicting
     - the line is in the array in a state the kind needs (any for
       PREFETCH.R, E or M for PREFETCH.W), or evicting
     - dropped as a hit
   * - S
     - PREFETCH.W, no MSHR or queued miss on the line, room as below
     - upgrade queued in the prefetch class, the MSHR sends CleanUnique
       (SM_A) with no thread waiting, and the Comp installs M
   * - I
     - an MSHR or a miss queue entry has the line
     - dropped
   * - I
     - the write-back buffer has the line, room as below
     - victim reserved; the entry waits for the buffer's WbAck before it is
       offered for an MSHR, as a core prefetch does
   * - I
     - the thread already has a hardware prefetch queued, or fewer MSHRs
       are free than the queued primaries need plus the prefetch reserve
     - dropped, no way reserved
   * - I
     - no way may be chosen as victim
     - dropped
   * - I
     - otherwise
     - victim reserved as for a miss; queue entry of the prefetch class; the
       MSHR sends ReadShared (PREFETCH.R) or ReadUnique (PREFETCH.W) with no
       thread waiting
   * - reserved, MSHR of a hardware prefetch
     - CompData, no request merged into the MSHR or queued on the line
     - as any fill, and the prefetched mark set; no hold
   * - reserved, MSHR of a hardware prefetch
     - CompData, a request merged or queued on the line
     - as any fill, prefetched mark clear (a late prefetch)

Every other fill into the way clears the prefetched mark, and so do a load,
LR or store pass that finds the line and the line leaving its way.

Home rules
----------

The home handles one transaction per line at a time and sends at most one
snoop per line to this cache at a time. It sends no snoop for a line between
its CompData or Comp and this cache's CompAck. Every link delivers in order,
and the home sinks snoop responses, data and CompAck without waiting for any
message of this cache.

- ReadShared is granted E when no other cache holds the line, else S. An owner
  is first snooped with SnpShared.
- ReadUnique and CleanUnique snoop every other holder with SnpUnique. A
  CleanUnique from a cache that the home still lists as a sharer gets Comp,
  and one from a cache that has lost its copy gets CompData M.
- A WriteBack or WriteClean from the current owner updates memory, and a
  WriteBack ends the ownership. One from a cache that no longer owns the line
  gets WbAck and its data is dropped.
- A snoop response with dirty data updates memory.
- When this cache is reset while the L2 runs, the home ends this cache's open
  transaction once the snoops it sent have been answered, drops what is in
  flight to and from this cache, and lists it as holding nothing.

Decisions
---------

These rules are part of the specification. The models check them and found
the counterexamples listed under Findings.

- Stores, SCs and AMOs that find their line evicting replay until the
  eviction read has moved the line to a write-back buffer. Loads may hit it.
- An eviction read is decided for one line in one way, by a victim choice,
  by a clean (by address, by set and way, of the whole cache, or
  CBO.CLEAN), or by an invalidate, a flush, CBO.INVAL or a way-disable
  sweep. It is owed on its way from that decision until it has run, and it
  runs before any fill of its way, also when a snoop has taken or
  downgraded the line meanwhile.
- While an eviction read is owed on a way, no victim choice takes the way,
  and no MSHR whose entry names the way sends its request. A miss that finds
  no other victim replays.
- An eviction read that a clean, a sweep or maintenance decided acts only on
  the line it was decided for. When that line has left the way, the read
  leaves the way unchanged and sends nothing. A clean's read of its line no
  longer in M also leaves the line unchanged and sends no WriteClean. An
  invalidate's, flush's or sweep's read of its line in S or E removes the
  line without a message.
- Whatever removes a line under a queued upgrade (an entry in a miss queue
  or an MSHR in SM_A) keeps its way reserved, and the upgrade fills the way
  as ReadUnique. That holds for a snoop, a sweep, maintenance, an eviction
  read and a tag parity drop alike.
- A miss queue entry that waits behind another thread's miss or a write-back
  buffer is not offered for MSHR allocation, so it never takes the slot from
  an entry that can allocate.
- The array answers snoops whenever it holds the line. A write-back buffer
  answers only for a line that has left the array (WB_A).
- Sweeps and maintenance skip a line in SM_A. A snoop that removes a line in
  SM_A keeps its way reserved for the MSHR, which continues as IM_D.
- An AMO or SC taken on the set of a snoop data pass that is offered, or of
  a waiting eviction read, replays and locks nothing. So does one taken on
  the set of any other snoop from its transfer to its data pass, unless a
  hold has the line of every snoop of the set and thread control names the
  request's thread as held (a hold younger than ``SnoopedHoldTakeCycles``
  waits for it, and no hold of a snooped line is that old), because the
  holder's own SC or a woken AMO must still complete under the hold. A
  snoop in its transfer cycle counts as held. No drain or scrub read starts
  on the set of a snoop from its transfer to its data pass. The pipeline
  model has one set, so these rules apply there to every snoop, and its SC
  stands for the AMOs too.
- An LR miss sends ReadShared. SnpShared keeps reservations. SnpUnique,
  eviction, sweep, another thread's write and the thread's own SC clear them.
- Holds follow Marikina-L1D interface, section Line holds. Each hold lasts
  at most 16 cycles, none starts while a snoop to the line waits, and a fill
  or LR never goes without its hold. A fill hold lasts until the threads it
  woke, a woken SC included, have completed a request to the line.
- At a fill, the word of each waiting load is captured per thread, merged
  with the thread's own store buffer bytes. The re-issued load completes from
  it, merged again with its own bytes, if the line has gone.
- While ``l1_active_o`` or ``l2_active_i`` is low neither side sends, and both
  hold their credit counters at zero.
- A hardware prefetch pass is never a request of its thread. It has no
  outcome, it neither parks, replays, wakes nor captures, whatever its thread
  is doing, and a fill that completes only a prefetch starts no hold.
- A hardware prefetch is dropped on a hit in a state its kind needs. A
  PREFETCH.W that finds its line in S sends CleanUnique, as a core
  PREFETCH.W does. A hardware prefetch of a line in a write-back buffer
  reserves its victim and waits in its queue for the buffer's WbAck, as any
  miss to such a line does.
- A hardware prefetch decides its drop for want of MSHRs in its own S2,
  before it reserves a way, and once queued it always gets its MSHR. The
  rule keeps two MSHRs free after the queued misses, and one in builds of
  fewer than eight MSHRs, so the pipeline model keeps one of its two.
- MSHRs go to demand misses first, then ownership requests, then prefetches.
  A queued prefetch of the prefetch class is given its MSHR only while every
  queued primary, itself included, can still take one and one more stays
  free (none more in builds of fewer than eight MSHRs). A queued prefetch
  that a demand or ownership request has joined is allocated in that
  request's class, and one queued for 64 cycles in the ownership class, both
  without the room rule. The pipeline model lets the age come at any time
  in its run with misses of other sets.
- An SC that finds its line in S joins a miss already queued on the line,
  as a store does, instead of queueing an upgrade of its own.
- A queued upgrade keeps the way of its line in S until it has its MSHR. A
  miss does not take that way as its victim, and replays if it finds no
  other. A snoop or maintenance that removes the line first leaves the way
  reserved, and the entry is sent as ReadUnique into it, as an MSHR in SM_A
  continues as IM_D. The queue never drops a miss it has taken, so a
  hardware PREFETCH.W queued on a line in S is sent even when it loses the
  line.
- The fill of an MSHR that a hardware prefetch created sets the prefetched
  mark only when no request has joined it. Requests still waiting in a miss
  queue on the line count as well as those merged into the MSHR.

Findings
--------

Each finding is described by a case in ``dv/tests/cases`` and runs as the
top-level test of the same name. The ports cannot put two events into one
cycle, so each test sweeps the offset between the case's colliding events,
one round per offset on fresh lines, decides from the link messages whether
the collision happened in that round, and fails unless it happened in at
least one. The test column gives the rounds in which it happened, the same
in both simulators (``make test-top``, seed 1). The first group confirms a
decision above by showing the counterexample for the rule it replaced. The
second group changed a rule. The last case belongs to the hardware
prefetcher.

.. list-table::
   :header-rows: 1

   * - case
     - model
     - what failed
     - rule kept
     - test
   * - ``model_wback_clean_pending``
     - msg
     - WbAck made a line E after a newer store, so dirty data was lost
     - WbAck makes E only with clean-pending set
     - ``model_wback_clean_pending``, 13 of 20 rounds
   * - ``model_stale_writeclean``
     - msg
     - home wrote a late WriteClean over newer snoop data
     - home drops write-back data from a non-owner
     - ``model_stale_writeclean``, 3 of 45 rounds
   * - ``model_snoop_from_array``
     - msg
     - buffer answered a snoop with data older than the array's
     - array answers while it holds the line
     - ``model_snoop_from_array``, 11 of 45 rounds
   * - ``model_sweep_skips_upgrade``
     - msg
     - maintenance removed the S line under SM_A, Comp found no line
     - skip SM_A
     - ``model_sweep_skips_upgrade``, 15 of 20 rounds
   * - ``model_upgrade_loses_copy``
     - msg
     - SnpUnique under SM_A without IM_D, CompData M was unexpected
     - continue as IM_D in the reserved way
     - ``model_upgrade_loses_copy``, 1 of 16 rounds
   * - ``model_lrsc_readunique_livelock``
     - msg
     - LR misses with ReadUnique: SC failures without bound
     - LR sends ReadShared
     - ``model_lrsc_readunique_livelock``, 5 of 8 rounds
   * - ``model_sc_reissue_hold``
     - msg
     - fill hold ended before the parked SC re-issued: both SCs fail forever
     - the fill hold must cover the woken SC's re-issue
     - ``model_sc_reissue_hold``, 17 of 28 rounds
   * - ``model_fill_bypass_data``
     - pipe
     - an access one cycle behind a fill hit through the state bypass on
       data read before the fill
     - the fill writes the data array in its S0 slot (the bypass has since
       gone, and such an access replays)
     - ``model_fill_bypass_data``, 2 of 24 rounds
   * - ``model_sc_drain_window``
     - pipe
     - a drain wrote a word that an SC in S1 had read, and the SC succeeded
     - no side write to a word that an SC or AMO in S1 or S2 has read
     - ``model_sc_drain_window``, 12 of 20 rounds
   * - ``model_capture_own_store``
     - pipe
     - a captured load missed its own store, which drained after the fill
     - capture merges the thread's store buffer bytes at the fill
     - ``model_capture_own_store``, 3 of 32 rounds
   * - ``model_snoop_data_after_evict``
     - pipe
     - snoop data pass found its line moved to a write-back buffer
     - the data pass re-checks and answers from the buffer
     - ``model_snoop_data_after_evict``, 6 of 24 rounds
   * - ``model_owned_entry_after_wback``
     - pipe
     - WbAck made a line E under an owned entry
     - owned entries may point at E, and the drain sets M
     - ``model_owned_entry_after_wback``, 4 of 48 rounds
   * - ``model_store_between_snoop_passes``
     - pipe
     - a store owned the line between snoop lookup and data pass and kept its
       mark on an S line
     - the data pass clears owned marks too
     - ``model_store_between_snoop_passes``, 7 of 24 rounds
   * - ``model_buffer_claim``
     - pipe
     - a clean read and an eviction read both filled the one buffer
     - a read-out claims its buffer when it is issued
     - ``model_buffer_claim``, 10 of 16 rounds
   * - ``model_sc_behind_snoop``
     - pipe
     - an SC succeeded behind a snoop lookup that owed a data pass, and its
       write found the line in S
     - an SC or AMO on the set of a snoop replays until the snoop's data
       pass, as in the model, unless a hold waits for its thread. The data
       pass waits for the word locks of its line and the SC and AMO passes
       of its set, so the write half of such an SC lands first
     - ``model_sc_behind_snoop``, 5 of 60 rounds, all with the SC inside its
       LR's hold, which the snoop waits for. The snoop data holds the write
       of an SC that completed before the answer
   * - ``model_victim_downgraded``
     - pipe
     - a victim downgraded by a snoop reached its eviction read in S
     - the eviction read drops a line that is no longer M
     - ``model_victim_downgraded``, 16 of 16 rounds
   * - ``model_evict_before_fill``
     - pipe
     - a snoop took a dirty victim whose eviction read waited for a buffer,
       the MSHR then sent its request, and the late eviction read removed the
       new line (or, one cycle behind its fill pass, wiped the fill's data)
     - an MSHR sends only while no eviction read is owed on its way
     - ``model_evict_before_fill``, 16 of 16 rounds, with cleans of other
       lines holding every buffer
   * - ``model_prefetch_late_join``
     - pipe
     - a store joined a hardware prefetch's MSHR in S2 one cycle ahead of the
       fill pass, still waited in its miss queue for the allocation slot,
       and the fill set the prefetched mark
     - the fill counts the requests queued on its line as joined
     - ``model_prefetch_late_join``, 64 of 192 rounds joined late and none
       also counted useful

A fill with E granted while a store waits on the MSHR installs M, so the
entry is owned at once. We found this while writing the pipeline model.

The LR/SC loop check assumes that each cache runs one thread in the loop LR,
SC, repeat, with no other access to the line, and that a thread woken by the
Comp of its SC upgrade re-issues the SC before the fill hold ends. With these
assumptions at most three SCs fail in a row across both caches. The LR hold
itself may end at any time in the model.

The fill hold after an SC upgrade does not last until the SC re-issues,
because the re-issue depends on the core, and an unbounded hold would break
the 24-cycle bound for a snoop to a held line. Every hold ends after 16
cycles at most, and the assumption of the loop check is a condition on the
core, stated with the hold rules in the interface: a woken SC taken within 12
cycles of its wake completes inside its fill hold. A fill starts a hold of
its own also on a line that already has one, so the Comp of an SC upgrade
under the thread's own LR hold gives the woken SC a whole fill hold.

The pipeline model follows the RTL's hold rules. A line has a fill hold whose
waiters a later fill adds to, each thread has one LR hold, which its next LR
replaces and its completed SC ends, and both kinds may be on one line. Since
the model has no timers, every hold may still end at any time, which also
stands for a hold cut short because a snoop waits for its line, and for the
end of the window in which a held thread's SC passes a snoop. The model's SC
passes a snoop of a held line whenever a hold waits for its thread, so the
ages that limit the RTL's list of held threads are left out. A snoop's lookup that finds its line held is issued again once
the hold has ended, which stands for the data pass that the snoop table
offers after a hold.

Models
------

.. list-table::
   :header-rows: 1

   * - model
     - covers
     - checks
     - states
     - run time
     - result
   * - message (``msg.m``)
     - this cache and the peer with every message above, the home, one line,
       two values, links of depth 2, one thread per cache issuing loads,
       stores, LR and SC, evictions and cleans, one reset of a cache
     - single writer or multiple readers, every copy and every read holds the
       last write, home directory agrees with the caches, no dirty data lost
       at quiescence, SC atomicity, SC failures in a row, every operation
       completes (liveness)
     - 172,538
     - 4 s
     - no error
   * - pipeline (``pipe.m``), three runs
     - S0 to S2 each cycle, S1 reading the line state before the S2 write of
       its cycle, a core access behind a changed way replaying and a snoop
       taking the new state in its S2, ownership, maintenance and eviction
       lookups held behind a pass in S1, one set, one way, two
       lines, two threads, two MSHRs, one write-back buffer, one store buffer
       entry per thread, one miss queue entry per kind per thread, SC write
       half with word lock, holds, snoop table of one, fill buffer of one,
       maintenance (invalidate, clean, tag parity), hardware prefetch passes
       (PREFETCH.R or PREFETCH.W of either thread for either line) with their
       queue entries, MSHR classes, room rules and prefetched mark, a
       PREFETCH.W that upgrades a line in S with CleanUnique and is sent as
       ReadUnique when it loses the line while queued, a prefetch that
       waits for the write-back buffer's WbAck, misses of other sets that
       hold MSHRs or queue a demand miss, the 64-cycle age of a queued
       prefetch, a home with an abstract peer, at most four new events in a
       run (below)
     - as the message model, plus one way per line, owned entries point at
       their line in E or M, reservations only on present lines, captured
       loads, the prefetched mark only on a present line and never left by
       a fill that a request joined, every reserved way has a queued miss or
       an MSHR, a joined or aged prefetch never waits while an MSHR is free,
       a queued hardware prefetch is never dropped, a state that cannot
       drain (stuttering), and that the first run reaches a queued store or
       SC upgrade that loses its line, the runs with a prefetch the upgrade,
       the second run a queued upgrade of a prefetch that loses its line,
       and the third run the wait for the buffer, the drop for want of MSHRs
       and the allocation of a joined and of an aged prefetch that the room
       rule would hold back, that every run reaches an SC that yields to a
       snoop, and the first two an SC that completes under its LR hold
       while a snoop waits for the hold and an SC that a hold waits for
       passing a snoop before its data pass (``cover``)
     - 2,760,537, 2,129,402 and 1,647,013
     - 78 s, 69 s and 48 s
     - no error

The figures were measured by ``make model MODEL_THREADS=2`` on the 8-core
machine with the five-minute limit, while other jobs shared it. As the last
run ended, uptime gave a one-minute load average of 14 and a five-minute
average of 9. Under a load of 24 to 28 the same runs took 165 s, 156 s and
115 s. With three checker threads at a load of 40 to
60, the first pipeline run took 448 s for 2,687,723 states, beyond the
limit. The checker keeps its states unpacked, which took a run of 149,445
states on one thread from 14 to 16 s down to 12 s. The run time is set by
the machine far more than by the state count, so a run on a busier machine
can stop at the limit.

The second and third runs were cut to stay within the five-minute limit of
a run. With packed states and two checker threads, under a load of 20 to 29,
the first run took 225 s, and the second, with up to two maintenance
requests, passed the limit
with packed and with unpacked states (2.9 million of its 3.3 million states
in 271 s). With one maintenance request it still passed the limit (2.0
million states in 287 s at a load of about 22, beside a run of a deliberate
fault), so the second run has none. A prefetch with a maintenance request
and one other event is still in the third run, whose budgets also take runs
without a burst. Without a maintenance request no prefetch finds its line in
the write-back buffer within four events. The home answers the WriteBack of
a victim before the miss that evicted it, and the prefetch finds no way
until that miss has filled, so only the third run reaches the case. A first
form of the third run, with more kinds of burst and packed states, took
466 s for 3,157,187 states at a load of about 29, and its bursts were cut to
those below.

A new event is a core request that is not a replay, a peer read or
ownership request, a maintenance request, a prefetch candidate that the
arbiter takes, or a burst of misses of other sets. Replays, drains, fills,
hold expiry, the peer's silent eviction, the age of a queued prefetch, the
completion of another set's miss and the WbAck that its queued miss waits
for are free. ``make model`` checks the pipeline model three times:

- with four core, peer or maintenance events and no prefetch;
- with one prefetch and at most three core or peer events, and no
  maintenance request;
- with one prefetch, one burst of misses of other sets and at most two of
  the others.

In a single run of the first two, 5,789,110 states took 270 s under a load
of 8 to 14, too close to the limit. With five events (three core requests,
one peer request and one maintenance request) the rules of the first run
were checked by hand outside ``make model``, with no error, in 8,421,343
states and 215 s, which leaves too little margin for the make target. Runs
with five or more events are therefore not part of ``make model``.

With one way, the misses of the set alone never run the MSHRs short. A
prefetch finds a victim, or its line in S to upgrade, only while no MSHR
holds the way for the other line, so no other primary miss of the set is
queued beside it. A burst of misses of other sets stands for the traffic of
the other sets. It takes one or both MSHRs at once, or takes at most one and
queues one demand miss of another set, which may first wait for a
write-back buffer of its own set. The queued miss counts among the queued
primaries in both room rules and is allocated after the demand misses of
the set, where the round robin of the RTL could also put it first. A
hardware prefetch is offered for an MSHR from the cycle after its S2, as
every queue entry is in the RTL, so that a burst can come between the two.
The other misses of the model are offered in the cycle of their S2, as
before. The age of a queued prefetch may come at any time in the third run.
The other runs leave it out, because there the room rule never holds a
queued prefetch back and no ownership request competes with it, so the age
could change no allocation.

To see that the runs still reach the pipeline findings, we checked copies of
the model with one rule taken back each (deliberate test bugs, never in
``model/``). Every copy below stopped with an error, except the one with a
PREFETCH.W beside a queued miss. The states are those explored when it
stopped, which vary a little from run to run with two checker threads. The
first ten copies were made from the model before the upgrade of a line in S,
the wait for the buffer and the SC that joins a queued miss were added, and
have not been run again since. The tenth, for ``model_prefetch_late_join``,
was run with the budgets that the prefetch run had then and one checker
thread. The next five were made from the model with misses of other sets and
run with the budgets of the third run and two checker threads. The copy for
a queued upgrade that loses its line was made from the present model before
its cover of a store or SC upgrade was added, and run with the budgets of
the second run and two checker threads. The last two copies were made from
the present model and run with the budgets of the first run and two checker
threads.

.. list-table::
   :header-rows: 1

   * - rule taken back
     - error
     - states
   * - MSHR sends once its victim has left the way (``model_evict_before_fill``)
     - eviction read of a line that is not evicting
     - 665,457
   * - waiting miss queue entry offered for allocation
     - a state that cannot drain
     - 1,477,733
   * - read-out claims no buffer at issue (``model_buffer_claim``)
     - eviction read without a free write-back buffer
     - 95,128
   * - capture without own store bytes (``model_capture_own_store``)
     - captured load returned a stale value
     - 486,289
   * - SC not replayed behind an owed data pass (``model_sc_behind_snoop``)
     - side write into a way that does not own its line
     - 750,504
   * - drain into a word an SC has read (``model_sc_drain_window``)
     - SC succeeded over another write
     - 241,536
   * - data pass without re-check (``model_snoop_data_after_evict``)
     - snoop data pass on a clean line
     - 436,804
   * - data pass keeps owned marks (``model_store_between_snoop_passes``)
     - an owned entry points at its line in E or M
     - 189,614
   * - eviction read requires M (``model_victim_downgraded``)
     - eviction read of a line that is not evicting
     - 605,662
   * - the prefetched mark counts only requests merged into the MSHR
       (``model_prefetch_late_join``)
     - prefetched mark on a line that a request joined
     - 2,265,599
   * - an aged prefetch stays in the prefetch class and waits for room
     - a joined or aged prefetch waited with an MSHR free
     - 125,671
   * - a joined prefetch stays in the prefetch class and waits for room
     - a joined or aged prefetch waited with an MSHR free
     - 28,703
   * - a queued prefetch is dropped at MSHR allocation for want of room,
       its way left reserved
     - a reserved way has no queued miss or MSHR
     - 47,676
   * - the drop for want of MSHRs is decided after the victim is reserved
     - a reserved way has no queued miss or MSHR
     - 4,779
   * - a PREFETCH.W upgrades its line in S beside a miss already queued on
       the line
     - none, no error found
     - 1,646,377, 14 more than the model
   * - a queued upgrade that loses its line stays out of victim choice, but
       its way is not reserved
     - fill into a way that is not reserved
     - 1,470,394
   * - a snoop data pass waits for no word lock of its line
     - side write into a way that does not own its line
     - 637,846
   * - an SC and a drain go ahead on the set of a snoop before its data
       pass (its cover of an SC that yields taken out)
     - none, no error found
     - 2,690,819, 11,288 more than the model

The copy without the yield to snoops finds no error, as expected. The rule
only delays an SC or a drain that would be legal in that cycle too, and it
is there for the snoop time bounds, which the model does not check.

``model_fill_bypass_data`` and ``model_owned_entry_after_wback`` were not
rechecked this way. Copies of the model from before the misses of other
sets, with a queued prefetch dropped at allocation or with the PREFETCH.W
beside a queued miss, had found no error, because no queued prefetch then
met a shortage of MSHRs. The PREFETCH.W beside a queued miss still finds no
error. It needs a line in S (a peer read and a load), a store whose upgrade
waits for an MSHR (the store and a burst) and the prefetch, which are five
events. By our reasoning the model could not tell the rule apart even with
five events, because an entry of a line that already has an MSHR is never
offered and the upgrade's own pass clears it, where the RTL's miss queue
would offer it for an MSHR of its own. The model therefore leaves that rule unchecked. The second row
was a modelling slip rather than a protocol fault. One thread's joined
demand miss took the allocation slot every cycle, while the ownership miss
that it waited for never got an MSHR. The miss queue offers only entries
that can allocate, and so does the model.

Neither model lets a line have two WriteCleans in flight. The message model
starts a clean only when no buffer holds the line, and the pipeline model has
one write-back buffer. The rules for a second clean copy are therefore
checked only in simulation, by the test ``writeclean_twice`` and the
assertion ``CleanCopyCurrentOnce``.

The pipeline model leaves out, to stay within five minutes: runs with more
than four new events, a second snoop (the snoop table has two entries, and
the arbiter tasks of the formal proofs run both), partial drains and their
read-modify-write, AMOs (the
SC write half stands for them), core prefetches, FENCE, the PLRU (the victim
is the only way), partition masks, way disable (a sweep is the same lookup as
maintenance), more than one request of a thread in the pipeline, the
16-cycle timers (holds end at any time), the core's ready and its forced
slot (the core takes only a slot that no other pass asks for, so the bounds
on snoop time are left to the formal tasks on the arbiter), and the
round-robin MSHR allocation
order (threads are offered in a fixed order, demand misses first, then
ownership, then prefetches, with the other sets' miss after the demand
misses of the set). Of the hardware prefetcher it leaves out training and
the candidate register (a candidate is any thread, line and kind, taken in
a cycle without a core request), and with them the offer that counts the
prefetch passes in S0 to S2 and the give-back of a pass dropped for room. It
also leaves out the two-cycle wait of a candidate, the rule of two free
queue entries (each thread has one prefetch entry), configuration park with
its quiesced report, runs with two prefetches, runs with a prefetch, a
maintenance request and two other events, ownership requests of other sets,
and the count of the age (a queued prefetch may age at once). The MSHR room
is the RTL's rule at the model's size, one MSHR free after the queued
misses.

Tags change with the line state in S2, and S1 reads both before that write.
A core access replays on any change to a way between its S1 and S2, which is
wider than the rule of the RTL. Side operations never share a slot with a
core access because lines have one word. The 2-way case of DR-6 (one line in
two ways) needs three lines to keep evictions and is not in the run that
``make model`` makes. The link credits and the activity signals are not
modelled, and the reset is modelled in the message model only.
