Marikina-L1D interface
======================

Marikina-L1D is a 32 KiB, 8-way, 64-byte-line private data cache for an
eight-thread core. It sits between the core's thread-select stage and the L2
home agent. This document states what is seen at its ports and registers. It
is written to verify from: every rule a testbench needs is given here once.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1

   * - parameter
     - full
     - minimal
     - formal
     - meaning
   * - ``NumThreads``
     - 8
     - 8
     - 2
     - hardware threads
   * - ``NumSets``
     - 64
     - 64
     - 2
     - sets (set index is address bits [11:6] in the full build)
   * - ``NumWays``
     - 8
     - 8
     - 2
     - ways
   * - ``NumMshrs``
     - 16
     - 16
     - 2
     - shared miss status holding registers
   * - ``SbDepth``
     - 8
     - 8
     - 2
     - store buffer entries per thread
   * - ``MqDepth``
     - 4
     - 4
     - 2
     - miss queue entries per thread
   * - ``NumWbb``
     - 4
     - 4
     - 1
     - write-back buffers
   * - ``EnableSecded``
     - 1
     - 0
     - 0
     - SECDED (72,64) on data words and error logging
   * - ``EnablePartition``
     - 1
     - 0
     - 0
     - per-thread way-allocation masks
   * - ``EnableCounters``
     - 1
     - 0
     - 0
     - performance counters
   * - ``EnablePrefetch``
     - 1
     - 0
     - 1
     - per-thread stride prefetcher (see Hardware prefetch)
   * - ``PrefetchAge``
     - 64
     - 64
     - 64
     - cycles a kept prefetch may wait for an MSHR behind other requests
       (see Core requests). A formal task may set it lower.

Lines are 64 bytes and words 8 bytes. Physical addresses are 48 bits. All
record types named below are packed structs of the package ``mkl1_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - type
     - meaning
     - budget
   * - ``clk_i``
     - in
     - logic
     - the one clock; APB and the L2 links run on it
     - clock
   * - ``rst_ni``
     - in
     - logic
     - active-low reset, asserted asynchronously, released synchronously
       inside the block
     - untimed
   * - ``core_req_valid_i``
     - in
     - logic
     - a core request is presented
     - 0.25
   * - ``core_req_ready_o``
     - out
     - logic
     - the block takes a presented request in this cycle; from a register
     - 0.25
   * - ``core_req_i``
     - in
     - ``core_req_t``
     - thread, op, size, sign extension, AMO function, page offset (address
       bits [11:0]), store data and byte mask
     - 0.25
   * - ``core_req_ppn_i``
     - in
     - ``ppn_t``
     - physical page index (address bits [47:12]), which arrives late in
       the request cycle
     - 0.60
   * - ``core_rsp_valid_o``
     - out
     - logic
     - an outcome is presented; no backpressure
     - 0.25
   * - ``core_rsp_o``
     - out
     - ``core_rsp_t``
     - thread, outcome (complete, park, replay), data, error
     - 0.25
   * - ``core_wake_o``
     - out
     - ``logic [NumThreads-1:0]``
     - wake vector, one bit per thread, several may be set in a cycle
     - 0.25
   * - ``l1_active_o``
     - out
     - logic
     - this block is out of reset and its links may run
     - 0.25
   * - ``l2_active_i``
     - in
     - logic
     - the L2 side is out of reset and its links may run
     - 0.25
   * - ``l2_req_valid_o``, ``l2_req_o``, ``l2_req_credit_i``
     - out, out, in
     - ``l2_req_t``
     - request link, L1 to L2
     - 0.25
   * - ``l2_rsp_valid_i``, ``l2_rsp_i``, ``l2_rsp_credit_o``
     - in, in, out
     - ``l2_rsp_t``
     - response link, L2 to L1
     - 0.25
   * - ``l2_dat_valid_i``, ``l2_dat_i``, ``l2_dat_credit_o``
     - in, in, out
     - ``l2_dat_t``
     - data link, L2 to L1, one 256-bit beat a transfer
     - 0.25
   * - ``l2_snp_valid_i``, ``l2_snp_i``, ``l2_snp_credit_o``
     - in, in, out
     - ``l2_snp_t``
     - snoop link, L2 to L1
     - 0.25
   * - ``l1_rsp_valid_o``, ``l1_rsp_o``, ``l1_rsp_credit_i``
     - out, out, in
     - ``l1_rsp_t``
     - response link, L1 to L2
     - 0.25
   * - ``l1_dat_valid_o``, ``l1_dat_o``, ``l1_dat_credit_i``
     - out, out, in
     - ``l1_dat_t``
     - data link, L1 to L2, one 256-bit beat a transfer
     - 0.25
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i[11:0]``, ``pwdata_i[31:0]``, ``pstrb_i[3:0]``, ``pprot_i[2:0]``
     - in
     - logic
     - APB4 completer
     - 0.30
   * - ``pready_o``, ``prdata_o[31:0]``, ``pslverr_o``
     - out
     - logic
     - APB4 completer
     - 0.30
   * - ``irq_o``
     - out
     - logic
     - error interrupt, level
     - 0.30

The budget is the share of the clock period that the logic outside the block
takes on a port, as the synthesis and layout constraints set it. An input
arrives by that share of the period after the rising edge of ``clk_i``, and an
output is valid that share of the period before the next rising edge.

Core requests
-------------

A request moves when ``core_req_valid_i`` and ``core_req_ready_o`` are both
high at a rising edge. ``core_req_ready_o`` comes from a register, so the core
knows one cycle ahead whether its request can be taken. The block takes at most
one request a cycle, from any thread. A thread may have up to three requests
in flight. A request whose outcome is presented in a cycle no longer counts
against the three for a request taken in that cycle.

``core_req_ready_o`` is low in a cycle whose slot the block keeps for itself
(a fill, a snoop, a forced side slot or a hardware prefetch that has waited).
It also falls while the side unit's queue of write halves is nearly full. The
write half of an AMO or a successful SC joins that queue in its own pass, so
the block stops taking requests while the queued write halves and the passes
in the pipeline that may add one leave too few entries for the requests it
could still take before they reach the queue. With the queue of eight, ready
falls for this reason only when the queued write halves and those in flight
fill seven entries, and stays low only while they fill all eight. It then
stays low for at most four cycles in a row, plus one cycle for each snoop
that takes the pipeline meanwhile. An accepted request is never replayed or
parked for want of room in this queue.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``thread``
     - thread ID, below ``NumThreads``
   * - ``op``
     - ``OpLoad``, ``OpStore``, ``OpLr``, ``OpSc``, ``OpAmo``, ``OpFence``,
       ``OpPrefetchR``, ``OpPrefetchW``, ``OpCboClean``, ``OpCboInval``
   * - ``size``
     - access size for loads, LR, SC and AMOs (byte, half, word, double)
   * - ``sign_extend``
     - loads and LR: sign-extend the result, else zero-extend
   * - ``amo``
     - AMO function: swap, add, and, or, xor, min, max, minu, maxu
   * - ``offset``
     - address bits [11:0]; with ``core_req_ppn_i`` the 48-bit physical
       address
   * - ``data``
     - store, SC and AMO data, each byte in the byte lane of its address
       (the byte at address A is in lane A[2:0])
   * - ``mask``
     - store byte mask, lane-placed; any set of bytes of the word may be
       written, and a store with an empty mask completes without effect

Loads, LR, SC and AMOs whose address is not a multiple of their size are
misaligned. They complete with the error flag and have no other effect,
except that a misaligned SC ends its thread's reservation as any SC does.
Stores never are, because their bytes come from the mask. FENCE ignores the
address. Prefetches and CBO operations use the line address only.

Outcomes
~~~~~~~~

Every accepted request gets exactly one outcome, presented on
``core_rsp_valid_o`` and ``core_rsp_o`` three cycles after the cycle in which
it was accepted. No outcome appears for anything else. There is no
backpressure on outcomes.

.. list-table::
   :header-rows: 1

   * - outcome
     - meaning
   * - complete
     - the request is done. ``data`` holds the load or LR result at bit 0,
       sign- or zero-extended by ``size``; the old memory value for an AMO at
       bit 0 (32-bit AMOs sign-extend it); 0 for an SC that succeeded and 1 for
       one that failed; 0 for other ops. ``error`` marks a misaligned access or
       data with an uncorrectable error or poison.
   * - park
     - the request had no effect. The thread must present no request until
       its bit in ``core_wake_o`` has been seen, and then re-issues the same
       request first.
   * - replay
     - the request had no effect and is re-issued. The core re-issues it, and
       then its younger requests, in program order.

A request that parks, or that replays other than as a following replay,
stops its thread. Every request of the thread taken after the stopped request,
up to and including the cycle in which the stopped request's outcome is
presented, gets a following replay, and so does every request of a parked
thread taken after that cycle, up to and including the cycle of its wake. The
core re-issues them in order. A following replay stops nothing, so a request
taken in the cycle in which a following replay is presented does not replay
because of it. The parked request may be re-issued from the cycle after the
wake, and a replayed one from the cycle after its outcome. The re-issue of a
replayed request that is younger than a parked one waits for the wake. A core
that re-issues every replayed request at the earliest allowed cycle is
therefore never held back by the following replays of the requests that it
has already discarded.

Each park is followed by exactly one wake of its thread. The wake bit is never
set before the cycle in which the park outcome is presented, and may be set in
that cycle. A wake for a thread that is not parked never appears.

Reasons to park:

- a load, LR or AMO that misses parks until its line is filled (an SC parks
  only while it upgrades a shared line);
- a store whose thread's store buffer is full and cannot coalesce parks until
  an entry frees;
- FENCE, LR, SC, AMO and CBO operations park until the thread's store buffer is
  empty when it holds anything, and FENCE also until the thread's clean and
  invalidate operations have finished;
- a thread parked through ``THREAD_PARK`` parks at its next request and wakes
  when it is released there.

A load whose bytes all come from its own thread's store buffer completes
without the error flag, even when the word in the array is poisoned. A store
that merges into a poisoned word leaves it poisoned, and a full-word store or
AMO write makes it good again.

Reasons to replay: an older operation removed or downgraded the request's line
while the request was in the pipeline (snoop, eviction, way sweep,
maintenance); a short structural hazard, such as a word locked by a
read-modify-write in flight or every allowed way of a set reserved; a store,
SC or AMO to a line that is being evicted; an SC or AMO to a set from which
the cache is reading out a line for a write-back or for snoop data; a miss
whose thread's miss queue is full.

Memory ordering
~~~~~~~~~~~~~~~

The memory model is RVWMO. Each thread has its own store buffer. A store
completes when it enters the buffer, and the thread's own later loads see it at
once. Other threads and the peer cache see it only when it is written into the
line while this cache holds the line in M, and they all see it from the same
moment, so the cache is other-multi-copy atomic. Stores never forward from one
thread to another.

- Accesses of one thread to one address take effect in program order.
- A load may complete before an older store of its thread to another address
  becomes visible.
- FENCE completes when every older store of the thread is visible and its
  clean and invalidate operations have finished. A store also becomes
  visible without a FENCE, in buffer order, once its line is owned.
- LR, SC and AMOs wait for the thread's store buffer to drain, and nothing
  younger of the thread takes effect before them, so they act with both
  acquire and release ordering. A misaligned LR, SC or AMO completes at once
  and does not wait for the store buffer.
- An SC succeeds only if the thread holds a reservation on the line. An LR
  that completes without the error flag moves the thread's reservation to its
  own line, so an SC is paired with the latest such LR of its thread. The
  reservation is cleared by a SnpUnique to the line, by the line's eviction,
  sweep or maintenance, by any write to the line from another thread (store,
  AMO or successful SC), and by the thread's own SC, misaligned or not. The
  thread's own stores and AMOs leave it, and SnpShared does not clear it. An
  LR that completes with the error flag (misaligned, or a double-bit error)
  sets no reservation and leaves the thread's reservation as it was, whether
  that is on the LR's own line or on another. A later SC to the reserved line
  can therefore still succeed.
- A prefetch completes at once, never parks and may be dropped. The
  hardware prefetches of the stride prefetcher are not requests of any
  thread and are described under Hardware prefetch. A prefetch that is kept
  waits in its thread's miss queue for an MSHR behind the demand misses and
  ownership requests, but for at most ``PrefetchAge`` cycles. Until then it
  is given an MSHR only while at least one MSHR stays free after it and the
  other queued misses (none in builds of fewer than eight MSHRs), so it can
  wait with an MSHR free and nothing else queued. After ``PrefetchAge``
  cycles it is given an MSHR as an ownership request would be, so it never
  keeps its way, its queue entry or a thread park waiting for longer. A
  prefetch that a demand miss or a store's ownership request has joined is
  allocated as that request and has no such wait.
- ``OpCboClean`` writes the line back if it is dirty and keeps it clean.
  ``OpCboInval`` writes a dirty line back and then invalidates it, so dirty data
  is never discarded. Both complete once the block has taken them; FENCE waits
  for them to finish. Each acts only on the line it names. If an eviction or
  a snoop removes that line before the CBO reads it, the CBO sends nothing
  more for it and leaves its way alone. If a snoop has only downgraded the
  line, ``OpCboClean`` leaves it as it is, and ``OpCboInval`` invalidates it
  without a message.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - stores of two threads to one word
     - their order is the order in which they become visible, which is free
   * - a load of one thread and a store of another to one address
     - the load returns the old or the new value; once a thread has seen a
       value it never sees an older one
   * - a snoop and a store drain on one line
     - either order; a drain that loses the line waits for ownership again
   * - an eviction and a store of the line still in its store buffer
     - the line may be chosen as a victim once its holds have ended, even
       after a fill that gave the store ownership; the store then waits for
       ownership again, and it is visible at the latest when a later FENCE,
       LR, SC, AMO or CBO of its thread completes
   * - a snoop and a fill of one line
     - the home sends no snoop between CompData or Comp and CompAck; after
       CompAck the snoop waits for the line's holds (see Line holds)
   * - a snoop and an LR hold
     - the snoop waits for the hold, and no hold starts on the line while the
       snoop waits (see Line holds)
   * - misses of several threads to one line
     - they share one MSHR and one way; a store joining a read upgrades it
   * - a miss to a line in a write-back buffer
     - waits until the buffer's WbAck. A line in two buffers (a WriteClean
       that waits for its WbAck and the WriteBack of the line's later
       eviction) holds its miss only until the WriteBack's WbAck, so the
       miss, and an upgrade that its fill continues into, may be sent while
       the WriteClean waits
   * - a clean of a line whose WriteClean waits for its WbAck
     - a second WriteClean is sent after the first; the line stays dirty at
       least until the WbAck of the second, so a snoop between the two WbAcks
       is answered with dirty data
   * - a store, SC or AMO to a line being evicted
     - replays until the line has left the array. Once the line has a
       write-back buffer, it leaves within the bound on eviction reads
       (Marikina-L1D architecture, Pipeline), which no request or replay of
       the core can extend. While a way disable runs, a dirty victim outside
       the way gets a buffer only once the sweep has no line left to queue,
       so the replays can last until the sweep's last WriteBack
   * - a clean, invalidate or flush (``OpCboClean``, ``OpCboInval``,
       ``MAINT_CMD`` by address, by set and way or of the whole cache, or a
       way disable) and an eviction, a snoop or an upgrade of its line
     - the write-back carries the line it was decided for with that line's
       data, and only while the line is still dirty here. A line evicted or
       taken by a snoop first gets no second write-back, and a clean of a
       line a snoop has downgraded sends nothing and leaves it. The way takes
       no other line until the decided read has run, so a miss that finds no
       other victim replays, and an upgrade of the line whose copy is removed
       is sent as ReadUnique into its reserved way
   * - an SC or AMO to a set whose line is read out for a write-back or for
       snoop data, or to the set of a snoop from the snoop's transfer until
       its data pass
     - replays, so the read-out is not held off by the request's word lock.
       On a snooped set an SC or AMO goes ahead, so that it completes under
       the hold, only while the line of every snoop to that set is held and
       a hold that may let the request through waits for its thread (see
       Line holds). A snoop transferred in the request's cycle counts as
       held
   * - a way disable and a fill already headed for the way
     - the fill completes, and the sweep then removes the line
   * - a core prefetch behind a CBO of the same line from the same thread
     - the CBO acts on the line after it completes, so the prefetch may find
       the line still present, sends nothing and is not counted as dropped
       (counter 54); a prefetch taken after a FENCE that follows the CBO, or
       after the CBO's WriteBack was sent, finds the line evicting or absent
   * - a demand miss or a store's ownership request to a line that a
       hardware prefetch has in flight
     - it joins the prefetch's miss, which from then on is served as that
       request would be; the line gets no prefetched mark
   * - a snoop to a line that a hardware prefetch brought in, or whose
       prefetch is in flight
     - as for any other line in that state
   * - two LR/SC loops on one line in this cache and the peer
     - an LR miss asks for a shared copy, and an SC upgrades it; the first
       upgrade to reach the home succeeds (see Line holds for the bound on
       failures)

Line holds
~~~~~~~~~~

A hold keeps a line in this cache for a short time so that a woken thread or
an LR/SC pair can use it. While a line is held, a snoop to it waits (its
lookup may already run), and the line is neither chosen as a victim nor
removed by a sweep or by maintenance, which come back for it later. A line
may carry several holds at once, and each ends by its own rule.

- A fill hold starts when a fill or an upgrade (CompData or Comp) is
  installed that completes a demand miss (load, LR, AMO or SC) or grants a
  store's ownership request of at least one thread. It ends when every thread
  that it woke from a park on the line has completed a request to the line,
  and every other thread it names has completed a request to the line, freed
  a store buffer entry or has an empty store buffer, or 16 cycles after it
  started, whichever comes first. A woken SC ends its part by completing,
  whether it succeeds or fails. A replay or a new park ends nothing. A fill
  that completes only prefetches starts no hold.
- An LR hold starts in the cycle before its complete outcome is presented,
  unless the LR is misaligned. An LR that completes with the error flag for a
  double-bit error starts one. It ends when its thread's next SC completes,
  when its thread's next LR reaches its outcome, or 16 cycles after it
  started.
- No hold starts on a line while a snoop to that line waits in this cache.
  Every fill and every completed LR that is not misaligned gets its hold
  otherwise. None is dropped for lack of room.

A hold started in cycle c holds its line from cycle c+1 to at most c+16.
While a snoop to the line waits, every hold of the line, fill and LR holds
alike, ends 9 cycles after it started (its last held cycle is c+9), or at
once if it is older. A hold lets an SC or AMO of a thread that it waits for
through on a snooped set only when the request is taken in cycles c+2 to
c+7, so that it reaches its outcome under the hold. No hold lets a request
through in a cycle in which a hold of any line with a waiting snoop is older
than 6 cycles (a snoop counts from the second cycle after its transfer),
since the pass would lock that line's set as well. A request that no hold
lets through replays like any other SC or AMO on a snooped set. A snoop to a
held line therefore starts its data within 24 cycles, as stated under L2
links.

With a constrained LR/SC loop on one line in one thread of this cache and in
the peer, at most three SCs fail in a row across both caches, provided the
core presents every SC that was woken by its own upgrade, and presents it
again after each replay, so that the block takes it without a replay within
6 cycles after the cycle in which its ``core_wake_o`` bit is set. The wake
is set in cycle c+1 of the upgrade's fill hold, so the SC then completes
inside the hold even when the peer's request has the line snooped, as long as
no other snooped line's hold is in its last two cycles when the SC is taken.
An SC taken later may find the line snooped away and fail, and the bound on
failures no longer holds.

Hardware prefetch
-----------------

In builds with ``EnablePrefetch``, each thread whose bit is set in
``PREFETCH_CTRL`` has a stride prefetcher. It watches the thread's demand
accesses, finds a constant stride in lines within one 4 KiB page, and asks
the L2 for the lines ahead. A hardware prefetch is a request of the block
itself. It never produces a core response, a park, a wake or a replay, it
never changes what any access returns, and it may be dropped at any point
before its L2 request is sent. Its only effects seen at the ports are its L2
requests, the later timing of accesses to its lines, and the counters.

We train on events. A training event of thread t is a load, LR, AMO or store
of t (the store's own pass, not its drain) that either misses, so that it
sends an L2 request or joins one already in flight, or hits a line that a
hardware prefetch brought in and no access has used yet. SC, software
prefetch, clean, invalidate and FENCE never train, and neither do accesses
that replay or park for any other reason. Loads and LRs train as loads, and
stores and AMOs as stores. Each thread has two streams, each holding a page,
the last line offset in the page (0 to 63), a signed stride in lines, a
confidence from 0 to 3, a count of lines already requested ahead, and a kind.

- An event in the page of one of the thread's streams updates that stream.
  A line delta of zero changes nothing, not even the stream's kind. A delta
  equal to the stride raises the confidence by one (it stays at 3) and lowers
  the count ahead by one (it stays at 0). Any other delta becomes the new
  stride, and the confidence and the count ahead become 0. With either of
  these two, the event's line becomes the last line, and its kind the
  stream's kind.
- An event in another page takes an empty stream of the thread, or else the
  one used less recently, with that page, the event's line and kind, stride
  0, confidence 0 and count 0. Every event in a stream's page, a zero delta
  included, makes that stream the more recent one.
- A stream whose confidence is at least 2 asks for the line
  ``last + (count + 1) * stride`` of its page while its count ahead is below
  the distance of ``PREFETCH_CTRL`` and that line lies in the page. Each
  request taken raises the count by one. A stream never asks across its
  page, and a stream that moves into a new page trains there from the start.

So a thread that touches lines ``a``, ``a+s``, ``a+2s`` and ``a+3s`` of one
page makes its stream confident at the fourth access, which asks for
``a+4s`` up to ``a+(3+d)s`` for distance ``d``, one line for each further
access of the stride.

A load stream asks for a shared copy and a store stream for ownership, each
exactly as ``OpPrefetchR`` and ``OpPrefetchW`` would, with these differences:

- The lookup is dropped when the line is present in a state that the kind
  needs (any valid state for a load stream, E or M for a store stream), when
  the line already has a miss in flight, when the line or its set meets a
  hazard in the pipeline, when no way may take the line, when fewer than two
  MSHRs are free after the misses already queued (one in builds of fewer than
  eight MSHRs), and when its thread has fewer than two free miss queue
  entries, counting the thread's misses still in the pipeline. A store
  stream that finds its line in S sends CleanUnique.
- A stream's request is offered to the pipeline only while both rooms would
  still meet these limits after counting every hardware prefetch lookup
  already in the pipeline. A lookup that is still dropped for MSHR or queue room
  gives its line back to its stream, whose count ahead falls by one, so the
  same line is asked for again. A stream that has taken a new stride or page
  since the request was taken keeps its new state instead.
- A demand access that matches the stride of a stream whose count ahead is 0
  lands on the line of that stream's waiting request, if it has one. The
  access takes the place of the request, which is withdrawn unsent, and the
  stream asks next for the line one stride past the access.
- On the request link a load stream's prefetch is a ReadShared and a store
  stream's is a ReadUnique (or a CleanUnique). Its fill is installed as any
  other fill, starts no hold and wakes no thread.
- A prefetch sent to the L2 is never dropped later. A demand access or a
  store's ownership request that joins it makes it that request's miss in
  every way, including its place in MSHR allocation, and counts as a late
  prefetch.
- A lookup that takes a dirty victim, as any miss does, sends its request
  only after the victim has moved to a write-back buffer, and the move waits
  for a free buffer. A stream's requests can therefore reach the link out of
  order, and a demand access that joins such a prefetch before its request
  is sent makes it a late prefetch.
- A store asks for ownership of its line in its own pass and then, while
  its store buffer entry is neither owned nor has a request, in ownership
  lookups that the ports do not show. Each of these passes asks only while
  its thread has at least two free miss queue entries, and one that finds a
  miss of the line in flight joins it. A store whose thread has too little
  room completes all the same and waits in its store buffer, and a hardware
  prefetch of its line can be sent meanwhile. If none of its lookups finds
  room before the prefetch's fill, a fill in E or M gives the store
  ownership without a join.

A thread's streams and its waiting request are emptied while its bit in
``PREFETCH_CTRL`` is clear, while its bit in ``THREAD_PARK`` is set, and by
reset. Its prefetches already sent complete as usual. A change of the
distance applies at once to every stream. A thread's waiting request, asked
for under the old distance, is still sent when the distance falls, so each
thread can send one request beyond a lowered distance.

With eight threads each loading one word per line along an array of their
own, with strides of +1, +2, -1 and +3 lines across the threads, a 30-cycle
L2 and the distance at 4, the access rate must be at least 1.5 times the
rate with the prefetcher off. At least 80% of the fills of hardware
prefetches must then be used. A fill is used when a demand access takes
its line, either by joining its miss before the fill (late, counter 61) or
by hitting the line before it leaves the cache (useful, counter 60). The
share of useful fills alone is the timely share, and it has no bound. A store,
AMO or SC that finds a prefetched line in S misses and upgrades it. That pass
is a training event as a miss but does not use the fill, and the Comp of the
upgrade installs the line without the prefetched mark. A hit in between still
uses the fill. An ownership lookup that finds a prefetched line in S upgrades
it in the same way, but it is no training event.

Counters 60 and 61 follow these rules:

- Counter 61 counts a hardware prefetch once, when the first request joins
  its miss. A request joins in its own S2 if that comes after the
  prefetch's pass and before the prefetch's fill is installed, which
  happens after its CompData or Comp and before its CompAck. The request
  is a load, LR, AMO or SC that misses, or a store's own pass or ownership
  lookup. Later joins of the same miss are not counted.
- The fill of a hardware prefetch that no request joined marks its line.
  Counter 60 counts the first demand hit on a marked line, which clears the
  mark. It is a load or LR that hits the line, or an AMO or a store's own
  pass that finds the line in E or M. An SC that hits, a drain, an
  ownership lookup, a snoop, an eviction and a sweep leave the mark as it
  is, and so does an access that parks or replays, a park of a thread held
  through ``THREAD_PARK`` included.
- A hardware prefetch therefore counts in counter 61, in counter 60 or in
  neither, and never in both.

The ports show neither the thread room nor the ownership lookups. A store
waits for ownership from its own pass, two cycles after it is taken, when
that pass finds its line without an E or M copy, until a fill or upgrade
makes the line E or M. A store that may not have drained yet also waits
again from any cycle in which its line is removed or downgraded. If such a
store waits in any cycle from a hardware prefetch's request to its CompAck,
and no load, LR, AMO or SC is known to have joined the prefetch, the ports
do not show whether the store joined it. Both outcomes are then legal:

- a waiting store joined, counter 61 counts the prefetch, and no later hit
  on its line counts in counter 60;
- no request joined, counter 61 does not count the prefetch, its fill marks
  the line, and the first demand hit after the fill counts in counter 60
  unless the line left or was upgraded before it.

Way prediction
--------------

A load, LR, SC or AMO reads its word from every way of its set in the cycle
it is taken, and the tag compare that picks the hit way comes a cycle later.
With way prediction the block reads only the ways that can hold the line,
which saves data array power and changes nothing else at the ports. No access
takes longer, parks, replays or returns anything it would not return with the
prediction off, and no request waits for a slot that it would otherwise get.
The prediction is in every build.

``WAY_PREDICT`` bit 0 enables the prediction. It is set by reset. With it
clear, every word-reading access reads the word of every way, as in a cache
without the feature. Software may write the bit at any time, under traffic.
A write takes effect for accesses taken from the second cycle after the APB
access phase, and an access taken earlier may be read either way. Both give
the same results.

Two counters show the effect. Counter 62 counts the load, LR, SC and AMO
requests taken at the core port (``core_req_valid_i`` and
``core_req_ready_o`` both high), each once, including a request that later
parks or replays. Counter 63 adds, for each of those requests, the number of
ways whose word it read, from 0 to ``NumWays``. With the prediction off a
request adds exactly ``NumWays``. With it on, a request that hits adds at
least 1, and a request that finds no valid copy of its line in the cache may
add 0. A read of a way is never skipped when the way holds the line, so the
ratio of counter 63 to counter 62 is the average number of ways read per
word access. Stores, prefetches, CBOs and FENCEs count in neither.

The block keeps its own copy of a few tag bits of every line for the
prediction, with a parity bit. A bit error in that copy costs only extra
reads until the way is filled again. It is not reported, so it
sets no bit of ``ERR_STATUS``, is not logged and counts in no error counter.

L2 links
--------

All six links carry one message per transfer, marked by ``valid``. The sender
keeps a credit counter that starts at zero, sends only while it is above zero,
and takes one credit per transfer. The receiver returns one credit per cycle
with its ``credit`` pulse as its buffer frees. The data links move one
256-bit beat per transfer. A line takes two beats, beat 0 (words 0 to 3) then
beat 1, and the beats of one message are never interleaved with another
message's beats on the same link, though gaps may separate them.

.. list-table::
   :header-rows: 1

   * - link
     - receiver's credits
     - messages
   * - request, L1 to L2
     - the home's choice, at most 31
     - ReadShared (S or E granted), ReadUnique (M), CleanUnique (S to M),
       WriteBack (M, line given up), WriteClean (M, line kept)
   * - response, L2 to L1
     - 4
     - Comp (CleanUnique granted), WbAck (WriteBack or WriteClean done)
   * - data, L2 to L1
     - 4 beats
     - CompData with the granted state S, E or M and a poison bit per word
   * - snoop, L2 to L1
     - 2
     - SnpShared (leave at most S), SnpUnique (leave I)
   * - response, L1 to L2
     - the home's choice, at most 31
     - SnpResp (final state I or S, data follows, was dirty), CompAck
   * - data, L1 to L2
     - the home's choice, at most 31
     - write-back data (``L1DatWrite``) or snoop data (``L1DatSnoop``), two
       beats, with a poison bit per word

Requests and CompData carry a transaction ID. Bit 4 clear names an MSHR and
bit 4 set a write-back buffer. The home echoes it in Comp, CompData and WbAck,
and CompAck carries it back. An MSHR may send its CleanUnique with the ID of
its ReadShared before that CompAck, and a CompAck names the answered
transaction of its ID. WriteBack and WriteClean send their two data beats
after the request.

On the L1-to-L2 data link, write-back data follows the order of the WriteBack
and WriteClean requests that announced it, and snoop data the order of the
SnpResps that announced it. The home tells the two apart by the message code.
Snoop data passes write-back data whose first beat has not been sent, and
waits at most for the second beat of a write-back message already started.
The exception is a write-back that two snoop messages have passed. Snoop
messages that start while write-back data announced in an earlier cycle is
owed are counted, and the count clears when a write-back message starts. A
write-back message starts while snoop data is owed, counting a SnpResp sent in
the same cycle, only when the count is two, and then it starts next. The
first beat of snoop data may go in the cycle of its SnpResp.

Link activity
~~~~~~~~~~~~~

``l1_active_o`` is low while the block is in reset and rises once it can take
traffic. ``l2_active_i`` does the same for the L2 side. While either is low,
neither side sends a message or a credit, and both hold their credit counters
at zero. Once both are high, each receiver returns its full credit count, one
credit per cycle. When the block is reset while the L2 keeps running,
``l1_active_o`` falls with ``rst_ni``. The home then ends every open
transaction of this cache, drops messages in flight to and from it, and records
it as holding no line, so data that only this cache held is lost, as with any
reset. ``l2_active_i`` may fall only while the block is also being reset.

The home's obligations
~~~~~~~~~~~~~~~~~~~~~~

- It handles one transaction per line at a time, and sends at most one snoop
  per line to this cache at a time.
- It sends no snoop for a line to this cache between its CompData or Comp for
  that line and this cache's CompAck.
- Every link delivers in order.
- It sinks snoop responses, data and CompAck without waiting on any message of
  this cache.
- A WriteBack or WriteClean from a cache that no longer owns the line is
  acknowledged with WbAck and its data dropped.
- A CleanUnique from a cache that has lost its copy is answered with
  CompData M.
- Clean evictions are silent, so it may snoop a line that this cache no longer
  holds. Such a snoop gets SnpResp I without data.

This cache answers a snoop within 8 cycles of its arrival when the line is
clean or absent, starts the data of a dirty line within 12 cycles, and of a
held line within 24 cycles. It answers from its array whenever the array still
holds the line, and from a write-back buffer only for a line that has left the
array. The bounds hold whatever the core does to other lines of the snooped
set, word locks, AMOs and SCs included. A line in E whose word a store of this
cache is merging at the snoop counts as dirty: its answer comes within 12
cycles, with the line's data once the store has made the line M. Each bound
counts from the cycle of the snoop's transfer to the transfer of the SnpResp
or of the first data beat.

Reset
-----

The block has one clock domain and one reset. ``rst_ni`` is asserted
asynchronously and released inside the block through a synchronizer on the
second rising edge of ``clk_i`` after it rises. While the block is in reset,
``core_req_ready_o``, ``core_rsp_valid_o``, ``core_wake_o``, every link
``valid`` and ``credit`` output, ``l1_active_o``, ``pready_o`` and ``irq_o``
are low, and no transfer is taken.

After reset every line is invalid, the store buffers, miss queues, MSHRs and
write-back buffers are empty, no thread is parked, every register holds its
reset value and every counter is zero. A reset ends every park and every
outcome owed. The core treats each request without an outcome as not taken
and each parked thread as woken. ``core_req_ready_o`` may be high from
the first cycle after the internal reset ends, and a request taken then is
handled normally. A miss waits until the links are active and credited. The
setup phase of the first APB transfer may fall in the first cycle after the
internal reset ends, and an access phase in that cycle gets one wait state.

Registers
---------

The APB4 completer has 12 address bits and 32-bit registers. Address bits
[1:0] are ignored. It answers every access in its access phase with no wait
states, except in the first cycle after reset (see Reset). A write to a
read-only or an unmapped address is ignored, and an access to an unmapped
address sets ``PSLVERR``. ``PSTRB`` selects the bytes written: a byte whose
strobe is low keeps its value, and in a W1C register its ones clear nothing. A
write of ``WAY_CMD`` or ``MAINT_CMD`` starts its command whatever ``PSTRB``,
with the bytes whose strobe is low taken as zero. ``PPROT`` is ignored.
Registers of a feature that the build leaves out read as zero and ignore
writes. The C register header in ``sw/`` gives the same map for software.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4D4B4C31
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``BUILD``
     - RO
     - [0] SECDED, [1] partitioning, [2] counters, [3] prefetcher
   * - 0x00C
     - ``GEOMETRY``
     - RO
     - [7:0] threads, [15:8] ways, [23:16] MSHRs, [31:24] log2 of the sets
   * - 0x010
     - ``STATUS``
     - RO
     - [0] links active, [1] way change busy, [2] maintenance busy
   * - 0x020
     - ``WAY_ENABLE``
     - RO
     - [7:0] ways enabled for allocation
   * - 0x024
     - ``WAY_CMD``
     - WO
     - [2:0] way, [8] 1 to disable, 0 to enable; a write starts the change
   * - 0x028
     - ``WAY_STATUS``
     - RO, [1] W1C
     - [0] busy, [1] refused (last enabled way, or busy), [15:8] disabled
       ways
   * - 0x030
     - ``THREAD_PARK``
     - RW
     - [7:0] threads held parked (reset 0)
   * - 0x034
     - ``THREAD_QUIESCED``
     - RO
     - [7:0] held threads with nothing in their miss queue, store buffer or
       maintenance slot and no hardware prefetch waiting or in the
       pipeline, from the cycle after the hold
   * - 0x040
     - ``MAINT_CMD``
     - WO
     - [1:0] clean, invalidate or flush; [2] by address; [3] whole cache;
       [13:8] set; [18:16] way; a write starts the operation. Invalidate and
       flush both write a dirty line back before invalidating it, so no
       dirty data is discarded. Each write-back carries the line that the
       operation found, and none is sent for a line that has since left its
       way or is no longer dirty (see Requests that meet)
   * - 0x044, 0x048
     - ``MAINT_ADDR_LO``, ``MAINT_ADDR_HI``
     - RW
     - line address bits [31:6] at [31:6], and [47:32] at [15:0] (reset 0);
       a by-address operation uses the value at its ``MAINT_CMD`` write
   * - 0x04C
     - ``MAINT_STATUS``
     - RO
     - [0] busy
   * - 0x050
     - ``PREFETCH_CTRL``
     - RW
     - [7:0] threads whose stride prefetcher is on (reset 0); [10:8]
       distance in strides, less one (reset 3, so 4 strides ahead)
   * - 0x054
     - ``WAY_PREDICT``
     - RW
     - [0] way prediction on (reset 1), see Way prediction
   * - 0x080 + 4t
     - ``PART_MASK[t]``
     - RW
     - [7:0] ways thread t may allocate in (reset 0xFF)
   * - 0x100
     - ``ERR_STATUS``
     - W1C
     - [0] corrected, [1] uncorrectable, [2] tag parity, [3] poison received,
       [4] way retired
   * - 0x104
     - ``ERR_IRQ_ENABLE``
     - RW
     - [4:0] enables for the bits of ``ERR_STATUS`` (reset 0); ``irq_o`` is
       the OR of the enabled status bits
   * - 0x108
     - ``ERR_LOG_INFO``
     - RO
     - first error: [0] valid, [3:1] kind, [9:4] set, [12:10] way,
       [15:13] word, [23:16] syndrome. A write of ``ERR_STATUS`` that writes
       a one to any of its bits [4:0], with the strobe of byte 0 high, clears
       the valid bit and the next error is logged; the other fields keep their
       values until then
   * - 0x10C, 0x110
     - ``ERR_LOG_ADDR_LO``, ``ERR_LOG_ADDR_HI``
     - RO
     - its line address, as in ``MAINT_ADDR``
   * - 0x114
     - ``ERR_RETIRE_THRESHOLD``
     - RW
     - [15:0] errors in one way that retire it (reset 0, never)
   * - 0x120 + 4k
     - ``ERR_COUNT[k]``
     - RO
     - errors of kind k, for k from 0 to 7
   * - 0x140 + 4w
     - ``ERR_WAY_COUNT[w]``
     - RO
     - errors in way w
   * - 0x200
     - ``COUNTER_CTRL``
     - RW
     - [0] enable (reset 0), [1] clear (self-clearing)
   * - 0x400 + 4n
     - ``COUNTER[n]``
     - RO
     - performance counters, listed under Counters in the Marikina-L1D
       architecture

Way changes
~~~~~~~~~~~

A write of ``WAY_CMD`` with bit 8 set disables the way. It is refused, and
``WAY_STATUS`` bit 1 set, when the way is the last enabled one or is already
disabled, or while a way change or a maintenance operation is busy. Otherwise
the way leaves ``WAY_ENABLE`` in the cycle after the write, ``WAY_STATUS``
bit 0 is set, and no miss allocates in the way from then on. The way is then
swept while every thread keeps running:

- a dirty line is written back with WriteBack and leaves the way, and a clean
  line is dropped;
- until its line is swept, a hit is served from it and a snoop is answered
  from it;
- a fill already headed for the way completes, and the sweep then removes its
  line.

Bit 0 clears once no valid or reserved line is left in the way, and the way's
bit in [15:8] is set in the same cycle. Write-backs of the way may still wait
for their WbAck then. With a 30-cycle L2, a disable of a way whose every line
is dirty must end within 600 cycles, while the threads keep at least 70% of the
access rate they had before it, also when every other line is dirty and the
threads refetch lines that the sweep removes or miss with dirty victims of
their own. The order of the write-backs is:

- a dirty victim in the way, chosen by a miss before the command, goes first;
- the sweep's write-backs go ahead of the threads' other dirty victims, so
  while a disable runs, a miss whose victim is dirty can wait until the
  sweep's last WriteBack before its request leaves;
- every line that the threads were seen to use (hit since the command, or
  recent in its set's PLRU order) is removed after the other lines of the
  way, and the lines last hit by one thread are removed together.

The figures are met with eight lines of the way in use and with misses that
evict dirty victims from 20 cycles before the command on. Marikina-L1D known
issues lists workloads that use more lines of the way and keep less of the
rate.

A write with bit 8 clear enables the way. It is refused while a disable is
busy. Otherwise the way's bit in ``WAY_ENABLE`` is set and its bit in
``WAY_STATUS`` [15:8] cleared in the cycle after the write. A ``MAINT_CMD``
written while a way change or maintenance operation is busy is refused and
also sets ``WAY_STATUS`` bit 1.

Error kinds, as logged in ``ERR_LOG_INFO`` and counted in ``ERR_COUNT``:

.. list-table::
   :header-rows: 1

   * - kind
     - meaning
     - ``ERR_STATUS`` bit
   * - 1
     - single-bit data error, corrected
     - 0
   * - 2
     - uncorrectable data error
     - 1
   * - 3
     - tag parity error on a clean line
     - 2
   * - 4
     - tag parity error on a dirty line
     - 1
   * - 5
     - poisoned data received from the L2
     - 3

Errors in a way also count towards ``ERR_WAY_COUNT`` of that way, except
received poison. ``ERR_STATUS`` bit 4 is set when a way has been retired.

Every request taken from a thread counts as an access, whatever its op and
outcome, so a parked or replayed request counts again when it is re-issued.
A hit is a load, store, LR, SC or AMO that completes without sending a miss.
A miss is a request that sends a miss to the miss queue, a store's ownership
request included. A hardware prefetch is not a request of its thread, so its
misses count only as prefetch misses sent. A fill is every install of a line
or upgrade of its state.

Errors
------

In the full build every data word is stored with eight SECDED check bits and
every tag with an even parity bit. An error is found by the pass that reads
the word or the tag, and what it does depends on that pass. Nothing at the
ports shows an error that no pass has read.

Data words
~~~~~~~~~~

Every read of a stored word checks it: the read of a load, LR, AMO or SC, the
read half of a partial drain, a scrub, and each word of a snoop data read or
an eviction read. Eviction reads include the write-backs of way disables,
maintenance and CBO operations. A core access checks only the word of the way
it hits. The same word of the other ways, which is read alongside, is neither
checked nor reported.

.. list-table::
   :header-rows: 1

   * - read
     - single-bit error
     - double-bit error
   * - load, LR
     - completes with the corrected data and no error flag
     - completes with the error flag and undefined data; an LR sets no
       reservation and keeps the thread's earlier one (Memory ordering)
   * - AMO
     - returns the corrected old value and writes its result
     - completes with the error flag and writes nothing
   * - SC whose reservation stands
     - merges its bytes over the corrected word
     - completes with the error flag, writes nothing and clears the
       reservation
   * - read half of a partial drain
     - merges the store over the corrected word
     - writes the merged word with the poison pattern, so it stays
       uncorrectable
   * - snoop data read, eviction read
     - the corrected word goes out on the data link with its poison bit
       clear
     - the word goes out with its poison bit set; the other words of the
       line are not affected

A word with a double-bit error stays uncorrectable, and every later read
finds it again, until a full-word store or write replaces it.

After a read has corrected a single-bit error in a line that stays in the
array (every read above except an eviction read and the data read of a
SnpUnique), the word is scrubbed within 64 cycles of that read. The scrub is a
read-modify-write under the word's lock: it reads the word again, corrects it
and writes it back with good check bits. A scrub never changes the value of a
word. A store whose write reaches the word between the first read and the
scrub is kept, because the scrub reads the word after that write. A scrub
whose line has left its way by then writes nothing. At least one scrub can
wait at a time. A corrected read that finds no room for its scrub starts none,
and the next read of the word finds the error again.

A snoop data read or an eviction read that finds errors in several words of
its line corrects or poisons every word it sends, but reports only the lowest
of those words, and after a SnpShared data read only that word is scrubbed.
The other words keep their errors until a later read finds them.

Tags
~~~~

Every lookup by address (core access, store ownership lookup, snoop lookup,
sweep and maintenance lookup) checks the parity of every valid way of its
set. A way with a parity error never hits, whichever of its bits is wrong,
the parity bit included. The lookup that finds the error acts on the line in
its own S2:

.. list-table::
   :header-rows: 1

   * - line
     - action
     - kind
   * - clean (S or E)
     - invalidated without a message, as in a clean eviction. A later access
       misses and reads the line again, and a snoop to it gets SnpResp I.
     - 3
   * - dirty (M)
     - invalidated without a write-back, so its data is lost. A later snoop
       gets SnpResp I without data and the home keeps its older copy.
     - 4
   * - S under an MSHR waiting for the Comp of its CleanUnique (SM_A)
     - the tag is rewritten from the MSHR's line address with good parity.
       The line keeps its way and state, and the upgrade completes as if no
       error had occurred.
     - 3

An invalidated line clears the reservations on it, and store buffer entries
that owned it ask for ownership again, as for any removal. Each tag error is
reported once, by the lookup that invalidates or rewrites its line.

Reporting
~~~~~~~~~

Each read or lookup that finds an error reports it once, with the kind given
under Registers. A scrub's own read reports nothing. A fill with poisoned
words reports kind 5 once, a later read of such a word reports kind 2, and a
load completed from its captured word reports nothing. A reported error:

- sets its ``ERR_STATUS`` bit;
- adds one to ``ERR_COUNT`` of its kind and, for kinds 1 to 4, to
  ``ERR_WAY_COUNT`` of its way;
- is logged when the valid bit of ``ERR_LOG_INFO`` is clear, which sets it.

An APB read taken 8 cycles or more after the outcome or the link transfer of
the pass that found the error shows it. For a data error the log gives the
set, the way, the word (address bits [5:3]), a syndrome other than zero, and
the line address in ``ERR_LOG_ADDR_LO`` and ``ERR_LOG_ADDR_HI``. For a tag
error the word and syndrome are zero and the address is formed from the tag
as stored and the set, so one of its bits may be wrong. ``irq_o`` follows
``ERR_STATUS`` and ``ERR_IRQ_ENABLE`` one cycle after either changes.

Way retirement
~~~~~~~~~~~~~~

When a reported error makes ``ERR_WAY_COUNT`` of way w equal to a nonzero
``ERR_RETIRE_THRESHOLD``, way w is retired. The block starts a disable of the
way under the rules of a ``WAY_CMD`` disable. A retirement is refused, and
sets the refused bit of ``WAY_STATUS``, when a way change or a maintenance
operation is busy, when the way is already disabled, or when it would disable
the last enabled way. A refused retirement is not tried again. A retirement that starts behaves at
the ports as that disable does:

- the way leaves ``WAY_ENABLE`` and allocation at once, and ``WAY_STATUS``
  shows busy;
- its dirty lines are written back and its clean lines invalidated, while
  every thread keeps running and snoops are answered;
- busy falls once no valid or reserved line is left, with the way's bit set
  in ``WAY_STATUS`` [15:8];
- ``ERR_STATUS`` bit 4 is set no later than the cycle in which busy falls.

A retired way is never allocated again until a ``WAY_CMD`` enables it. A
retirement changes neither the log nor the counts, and the count of a way
that keeps counting past the threshold starts no second retirement.

Minimal build
~~~~~~~~~~~~~

The minimal build has no check bits, so a flipped data bit is read as data.
Poison received from the L2 is not stored. A load completed from its fill's
captured word has the error flag, and later reads return the word without it.
Tags keep their parity, and a parity error acts on the line as in the table
above, but nothing is reported: the error registers read as zero and ignore
writes, and ``irq_o`` stays low.
