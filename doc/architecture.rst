Marikina-L1D architecture
=========================

The cache is built around one three-stage access pipeline that is the only
writer of tags, data and line state. Every operation that reads or changes a
line passes through it, so the pipeline is the point where coherence is
serialized. The units around it queue work for it and act on the events it
shows in its last stage.

.. code-block:: text

                 core request / outcome / wake
                          |
    +-----------+   +-----------+   +--------------+
    |  thread   |<->|  access   |<->| store buffer |
    |  control  |   | pipeline  |   |  (8 x 8)     |
    |  holds    |   | S0 S1 S2  |   +--------------+
    +-----------+   |  tags     |   +--------------+
    +-----------+   |  data     |<->| atomics, LR  |
    | replace   |<->|  state    |   | reservations |
    | PLRU/mask |   +-----------+   +--------------+
    +-----------+     ^   ^   ^
          +-----------+   |   +-------------+
          |               |                 |
    +-----------+   +-----------+   +--------------+
    | miss queue|-->| fill and  |<->|  coherence   |<-> L2 links (6)
    | MSHR (16) |   | eviction  |   | snoop table  |
    +-----------+   +-----------+   +--------------+
    +-----------+   +-----------+   +--------------+
    | reconfig  |   | error and |   |   APB4       |<-> APB
    | sweeps    |   | counters  |   |  registers   |
    +-----------+   +-----------+   +--------------+

We use one clock and one reset. The reset is synchronized at the top by the
reset synchronizer wrapper, and every unit resets its control state.

Geometry
--------

Lines are 64 bytes, words 8 bytes. The set index is address bits [11:6],
inside the 4 KiB page offset, so the virtually indexed lookup needs no alias
handling. The tag is address bits [47:12]. A build with fewer sets takes fewer
index bits and a wider tag. The set count of every build must be a power of
two, because every unit takes the set of a line as its low bits under the
mask ``NumSets - 1``, from one function of the package.

Tags sit in one array per way of 64 entries of 36 bits and a parity bit. Data
sits in two word groups, split by address bit 3. Each group has one bank per
way, 256 entries of 72 bits (64 data bits and 8 SECDED check bits). Word ``i``
of a group for way ``v`` lives in bank ``(i + v) mod banks``. A group has as
many banks as ways, and four in a build of fewer ways, so a line pass still
finds one word a bank. A core access reads its word from the banks of its
group that hold the ways the way prediction names (see Way prediction). A
line read or
write for one way touches four banks of each group, so a fill or an eviction
moves the whole line in one pass. Every RAM sits behind the one-port wrapper
``mkl1_sram_sp``.

Line state (MESI, and the reserved, evicting and clean-pending marks) and the
PLRU bits are flops, read in S1 and written at the end of S2. S1 reads the
flops as they are, without the write that the pass in S2 makes in the same
cycle and without a side write of that cycle. That write is registered, and
the pass behind it applies it in its own S2 (see Hazards).

Pipeline
--------

- S0: the arbiter picks one main operation and at most one side operation on a
  bank that the main operation leaves free. Tags of all ways are read. A word
  read enables the banks of the ways that the way prediction selects, which
  are all ways of the build while ``WAY_PREDICT`` is clear (see Way
  prediction).
- S1: tag compare against the page index (the page index arrives late in the
  request cycle, and S0 uses only its low bits, in the way prediction), way
  select, store buffer forwarding lookup, miss queue, MSHR and write-back
  buffer match, hold query, ECC syndrome and tag parity. The syndrome is
  formed for the word of every way beside the tag compare, and the hit ways
  pick word and syndrome.
- S2: ECC correction, byte merge, alignment, hit or miss, state and PLRU
  update, victim reservation and the outcome, which leaves from a register in
  the next cycle.

A load accepted at t returns its data from a register at t+3.

``mkl1_pipe`` holds the arrays, the line-state flops, the stage registers and
the tag rewrite register, and places one module for each stage:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``mkl1_pipe_s0``
     - the arbiter (``mkl1_pipe_arb``), the word locks of S1 and S2, the drain
       offer, the main pass select and the replay of requests taken behind a
       park or replay of their thread
   * - ``mkl1_pipe_s1``
     - tag compare, way select, syndrome, replacement masks, the forwarding
       merge of the store in S2, and the S1 result and tag error records
   * - ``mkl1_pipe_s2_hazard``
     - the registered record of the pass ahead and its application to the S1
       results of the pass in S2 (see Hazards)
   * - ``mkl1_pipe_s2``
     - line read correction, the decisions of every pass other than a core
       request, the tag parity drop and rewrite, victim reservation, events,
       the outcome and the fill capture (``mkl1_pipe_capture``)
   * - ``mkl1_pipe_s2_core``
     - word correction, AMO operands and the decision of a core request
   * - ``mkl1_pipe_rmw``
     - the side operations (see Side operations)
   * - ``mkl1_way_predict``
     - the copy of the partial tags and the S0 read mask of a word read (see
       Way prediction)

Main operations are core accesses, fills (a whole line, its tag and state),
eviction reads (a whole line into a write-back buffer), snoop lookups, snoop
data reads, store buffer ownership lookups, and sweep and maintenance lookups.
Side operations use one bank: a drain write, the read half of a
read-modify-write (partial drain, scrub), and the write half of every
read-modify-write, AMO and SC.

Main slot priority, highest first:

#. snoop lookup
#. snoop data read
#. forced side operation
#. fill
#. eviction read
#. store buffer ownership lookup
#. core request
#. hardware prefetch (``MainPrefetch``)
#. sweep and maintenance

No source starves. Snoops and fills are bounded by their link credits.
An eviction read takes the main slot within five counted cycles. A cycle in
which the slot goes to a requester that outranks it (snoop lookup, snoop
data read, forced side operation, fill, a sweep's aged turn) starts the
count again, and neither that cycle, nor the cycle after it, nor a cycle in
which a side word lock of the read's own line is held counts. An offered
snoop data read takes the main slot within three counted cycles, and a cycle
in which a lock of its line holds it does not count. The cycles it loses go
to the other snoop's lookup or data read and to the core's forced slot. A
snoop lookup waits at most one cycle, for the core's forced slot or, after a
fill install, for a core request that ready had already admitted. Neither
the core nor a lower-ranked pass can extend these bounds:

- The core is held off while either read waits, so it takes only its forced
  slot and the slot of the cycle in which the read is offered.
- The core is also held off in the cycle after a snoop's transfer, while
  another lookup waits behind the one offered, and in the cycle after a
  snoop lookup leaves S2, which is the first cycle in which its data pass
  can be offered. A queue of lookups and the data pass behind a lookup
  therefore never wait for a core request that ready admitted.
- An AMO or SC taken on the set of a waiting eviction read or snoop data
  read replays and locks nothing. The same holds on the set of a snoop from
  the cycle of its transfer until its data pass. An AMO or SC goes ahead on
  a snooped set only while the line of every snoop of that set is held, a
  hold younger than 7 cycles waits for the request's thread, and no hold of
  a snooped line is older (see Holds), because the holder's own SC or woken
  AMO must still complete under the hold. The snoop table shows which
  waiting snoops have a held line (``snp_wait_held``), and thread control
  gives the threads that may go ahead (``hold_threads``). A snoop in the
  cycle of its transfer counts as held, because its line comes from the
  port too late to be compared with the holds. A holder's AMO or SC taken
  then acts as one taken a cycle before the transfer, whose write half is
  written before the data pass is offered unless the write-half queue holds
  it back (see below). A woken SC that the core presents right after its
  upgrade meets the snoop that the home sends right after the CompAck in
  exactly that cycle, and must not replay there. No AMO or SC goes ahead on
  the set of a snoop that may still need a data read.
  Drains and scrub reads do not start on these sets either from the cycle
  after the transfer, since the transfer comes from the port too late for
  the side grant.
- While any snoop waits, held lines included, a write half is forced into
  the main slot once it has missed one side slot.
- While an eviction read waits, no ownership lookup, prefetch or sweep is
  issued on its set, so none holds it back from S1. A prefetch so passed
  over keeps aging.
- Side word locks of other ways of their set do not stop either read. An
  AMO or SC pass in S1 or S2 locks its whole set, because its hit way is
  not known in time for S0.
- No side word lock of the line of a waiting read starts, since drains and
  scrubs keep off its set and an AMO or SC yields. Only the write halves
  already on their way at the transfer can follow, so the locked cycles of
  the line come in one run.

Snoop data reads are offered in two classes. The read that a lookup asked
for goes before the read of a snoop whose line hold has ended, and each class
goes oldest first. An offered read of the second class is withdrawn as soon as
one of the first class is asked for. A held line has 24 cycles to a dirty
line's 12, so the held line's data is the one that waits. A snoop whose line
was held in any cycle since its transfer is a snoop of a held line, so its
read is of the second class even when its lookup finds the line free and
dirty, because an AMO or SC of the holder may still be in S1 or S2.

The snoop link gives the home two credits, and the snoop table has two
entries (``SnoopEntries``). The data link carries a line in two beats. Of n
dirty snoops sent in consecutive cycles, the last therefore starts its data
at least n - 1 cycles later than the first, each counted from its own
transfer. With four entries the last of four such snoops would need the first
to start within 9 cycles, one more than an undisturbed dirty snoop takes, and
a single forced core slot would use that cycle up. With two entries only one
other snoop can stand ahead of a snoop, in the main slot or on the data link.

The snoop bounds at the ports are made up as follows, in cycles after the
snoop's transfer in cycle 0, with nothing in the way:

.. list-table::
   :header-rows: 1

   * - step
     - clean or absent
     - dirty
     - held
   * - snoop table entry, lookup offered
     - 1
     - 1
     - 1
   * - lookup in S0, S1, S2
     - 1 to 3
     - 1 to 3
     - 1 to 3
   * - end of the hold
     -
     -
     - 9
   * - data pass in S0, S1, S2
     -
     - 4 to 6
     - 10 to 12
   * - SnpResp
     - 5
     - 8
     - 14
   * - first data beat
     -
     - 8
     - 14

The first data beat leaves in the SnpResp's cycle when no snoop data is owed
ahead of it and no write-back message is under way (see Data link order).

The worst case of a dirty line puts the other snoop, two forced core slots, a
write-back and a CompAck against it. Each row gives the cycle of the step
with nothing in the way, what may come in the way with the cycles it adds at
most, and the latest cycle of the step:

.. list-table::
   :header-rows: 1

   * - step
     - nothing in the way
     - what may come in the way
     - latest
   * - snoop table entry, lookup offered
     - 1
     -
     - 1
   * - lookup in S0
     - 1
     - the other snoop's lookup (1), the forced slot (1)
     - 3
   * - data read offered
     - 4
     - as for the lookup
     - 6
   * - data read in S0
     - 4
     - the other snoop's lookup or data read (1), the forced slot (1), and
       over this row and the lookup's at most two forced slots and one pass
       of the other snoop
     - 7
   * - SnpResp
     - 8
     - a CompAck on the response link (1)
     - 11
   * - first data beat
     - 8
     - the other snoop's two beats (2) when its data read went first, the
       second beat of a write-back under way (1), a CompAck (1), never more
       than one of the last two
     - 12

The counts rest on these rules:

- The forced slot comes at most once in any four cycles, so at most twice
  from cycle 1 to cycle 7. A lookup in cycle 3 needs the other snoop's
  lookup in cycle 1 and the forced slot in cycle 2, and then the next forced
  slot is in cycle 6 at the earliest.
- The other snoop takes the main slot at most once in that time. A younger
  snoop's lookup outranks the data read, but its own data read comes after
  this one. An older snoop's lookup came first, so only its data read can
  come between. An older snoop back from a fill install is looked up in
  cycle 1 at the latest and finds its line held, so its data read is of the
  second class and waits for this one.
- With the data read in cycle 7 the other snoop is younger or waits for a
  hold, no snoop data is ahead on the link, and the first beat is at 11 on
  its own. When the other snoop's data read goes first, its lookup came
  first too. Its data read is then in cycle 5 at the latest and this one in
  cycle 6. Its beats leave by cycles 9 and 10, or 10 and 11 behind a
  write-back's second beat or a CompAck, and this snoop's first beat
  follows by cycle 12.
- A write-back message starts only while no snoop data is owed, so its
  second beat holds back only the first snoop message after it, by one
  cycle. A CompAck and a SnpResp take turns on the response link, and the
  install passes that queue CompAcks are at least three cycles apart, so a
  SnpResp waits at most one cycle for a CompAck. The first beat waits for
  the later of its SnpResp and the free link, so the two delays do not add.

A clean or absent line is looked up in cycle 3 at the latest and answered
from its S2, so its SnpResp leaves by cycle 7, or 8 behind a CompAck or the
other snoop's SnpResp. The table leaves out side word locks of the snooped
line. Drains and scrubs do not start on the snooped set after the transfer
and an AMO or SC yields there, so only write halves already on their way at
the transfer can lock the line. A write half waits behind those ahead of it in
the queue of eight, so a queue that is nearly full at the transfer can hold
the data read past cycle 7, and the dirty bound is then missed.

A held line's column takes the longest hold that a waiting snoop allows. Every
hold of the line, fill and LR holds alike, ends 9 cycles after its start once
a snoop to its line waits (``SnoopedHoldCycles``), and no hold starts while
the snoop waits, so the hold's last cycle is cycle 9 of the snoop at the
latest. An SC or AMO of a thread that the hold waits for is let through on
the snooped set only up to 7 cycles after the hold's start
(``SnoopedHoldTakeCycles``), and no SC or AMO is let through on any snooped
set while a snooped hold is older (see Holds). Every pass let through
therefore reaches S2 by cycle 9, and its write half is the only pass of the
line left behind the hold. The worst
case of a held line, in the form of the dirty line's table:

.. list-table::
   :header-rows: 1

   * - step
     - nothing in the way
     - what may come in the way
     - latest
   * - snoop table entry, lookup offered
     - 1
     -
     - 1
   * - lookup in S0
     - 1
     - the other snoop's lookup (1), the forced slot (1)
     - 3
   * - hold's last cycle
     - 9
     -
     - 9
   * - data read in S0
     - 10
     - the write half of an SC or AMO that reached S2 under the hold (3),
       after one missed side slot (1), two forced slots (2), the other
       snoop's lookup and data read (2)
     - 18
   * - SnpResp
     - 14
     - a CompAck on the response link (1)
     - 23
   * - first data beat
     - 14
     - the other snoop's two beats when its data read went in the cycle
       before (1), the second beat of a write-back under way or a CompAck
       (1)
     - 24

The counts rest on these rules, beside those of the dirty line:

- Write halves are forced into the main slot while any snoop waits, once
  they have missed one side slot. Forced side operations rank below snoop
  lookups and data reads, so the other snoop's passes and the core's forced
  slots can each hold the write half back by a cycle.
- Cycles 10 to 17 are eight cycles, so they hold at most two forced slots.
- The other entry takes the main slot at most twice in that time, for a
  lookup and a first-class data read. A snoop that takes the entry after it
  is transferred only once that one's data has left.
- Several SCs and AMOs under holds of the line each leave a write half. They
  reach S2 one a cycle at most, and the forced write halves leave one a
  cycle, so only the last one's three cycles follow the hold's last cycle.
- Every row is an upper bound added in full. The cases that reach them
  together are rarer than the table, and the three rows behind the hold
  overlap in most of them.

A line under both a fill hold and an LR hold is covered, since both end by
the same cycle. An SC woken by its upgrade and taken up to 6 cycles after its
wake, which is cycle 7 of its fill hold, completes under the hold, and that
is the window that the LR/SC progress rule gives the core (Marikina-L1D
interface, Line holds). ``make snoop-latency`` measures the three bounds
under eight-thread traffic.

The formal task ``arb_evict_bound`` proves the eviction read's bound on the
arbiter alone, unbounded, with S1 and S2 following its own grants and the
side locks and other requesters free within the rules above.
``reach_arb_evict_wait`` reaches the longest wait, five counted cycles for an
eviction read. The assertions ``PipeEvictWaitBounded``,
``PipeSnpDataWaitBounded``, ``PipeSnpLookupBounded`` and
``ArbSnpLookupWaitsOnce`` check the bounds in every simulation,
``SnoopDataClassOrder`` checks the order of data reads, and
``ArbSnoopHoldsCore`` and ``ArbSnoopedSetYields`` check the hold-off and the
yield. ``arb_core_share`` also proves that ready is low in the cycle after a
snoop's transfer, a queued lookup or a lookup in S2, except in the core's
forced slot.

Against the requests that outrank it, forced side operations included, the
core request gets at least one slot in four, except while the write-half
queue has no room for another AMO or SC (see Write-half room). A sweep or
maintenance request that has waited four cycles takes the next core slot,
and a hardware prefetch that has waited two cycles takes the next core slot
that no sweep or maintenance request takes, so a prefetch costs the core at
most one slot in three. An eviction read waiting in the cycle of a
prefetch's turn goes first, because a way disable waits on its write-back
buffers and a prefetch turn can come every third cycle. The prefetch's turn
ends its wait even when a snoop, a forced side operation or an eviction read
takes that slot, because a second turn at once would break the bound.
``core_req_ready_o`` is decided a cycle ahead, so a slot taken from the core
is announced by ready falling in the cycle before.

After three low cycles the next slot is the core's, and this forced slot
also goes ahead of an aged sweep or prefetch. The requester that gives way
keeps its wait and takes its turn as soon as the forced slot has passed, so
an aged turn only moves within the cycles that are not the core's. The
deferred turns have these bounds:

- a sweep or maintenance request whose wait has run out gets its turn at
  most one cycle late, because the forced slot never comes twice in a row;
- a prefetch whose wait has run out gets its turn at most three cycles
  late, because it also gives way to a sweep's turn, and the longest case
  is a sweep's turn, the forced slot and the sweep's next turn after a snoop
  took the first one;
- prefetch turns stay at least three cycles apart.

With outranking requests and aged turns in every cycle, ready therefore
stays low for at most three cycles while the write-half queue has room, and
the core gets at least ``n / 4`` of any ``n`` such cycles, rounded down.
Without room the core cannot take the forced slot, so an aged turn keeps
that slot and the core waits as described under Write-half room. Cycles
without room are outside the bound. The count of low cycles goes on through
them, so when room comes back after three or more low cycles, ready rises in
the next cycle.

The formal task ``arb_core_share`` of ``make formal`` proves the low run of
three, the share of one in four and the two turn bounds on the arbiter
alone, unbounded, with sweeps and prefetches asking at will, and checks that
a deferred turn is not dropped while its requester still asks.
``arb_core_quarter`` proves the share without sweeps and prefetches, and
``reach_arb_low_run`` reaches three low cycles, a sweep turn one cycle late
and a prefetch turn three cycles late. The arbiter's assertions
``ArbCoreLowBounded``, ``ArbCoreShare``, ``ArbCoreForcedTurn``,
``ArbSweepTurnLate``, ``ArbPrefetchTurnLate``, ``ArbSweepTurnKept``,
``ArbPrefetchTurnKept`` and ``ArbPrefetchTurnsApart`` check the same rules in
every simulation.

Side operations
~~~~~~~~~~~~~~~

The write half of every read-modify-write takes a free side slot. After it
has missed two side slots, or one while an eviction read waits or any snoop
waits, it is forced into a main slot, so a word lock lasts about five cycles.
An eviction read or snoop data pass waits for the side locks of its own line
and for the AMO and SC passes of its set in S1 and S2. While either waits,
the core is held off and no new drain or scrub read starts on its set. A
snoop lookup that finds its line in E while a side word lock of the line is
held asks for a data pass, as for a line in M, because the write half of a
partial drain will make the line M, and the data pass waits for that lock.
Any other side operation that
has waited 16 cycles, or whose thread's store buffer is full or has a FENCE or
atomic waiting on it, is forced into a main slot. The arbiter issues no side
operation on a set and way that a main operation in S1 or S2 reads out,
removes or downgrades.

The side unit keeps two queues, both built from ``mkl1_fifo``:

- The write-half queue holds eight write halves. It takes up to two pushes a
  cycle, the merged read half ahead of a main write half, and shows every
  slot to the arbiter as a word lock. A queued drain whose line leaves its
  way is marked cancelled in place, and its slot still takes the banks but
  writes nothing.
- The scrub queue holds one corrected word. A word found while it is full
  is not queued.

Write-half room
~~~~~~~~~~~~~~~

The write half of an AMO or a successful SC is pushed by its main pass in
S2, and S2 cannot wait. So the queue keeps room for every pass that may push,
and no accepted request is ever replayed or parked for want of room. A replay
for room has no bound, because a replayed SC or a woken AMO can lose its line
and its hold on every retry.

In every cycle the side unit counts the entries that are taken, that is, the
entries the queue will hold if no further request is taken and nothing is
popped:

- the queued write halves
- the read halves in side S1 and S2, each of which may push one
- every AMO and SC pass in S1 and S2, whether or not it completes, because S2
  decides that too late for the ready register

A core pass in S0 exists only in a cycle whose ready was high, so the
registered ready stands for it. With ``D`` the queue depth (eight) and ``T``
the taken entries:

- ``core_req_ready_o`` is high in the next cycle only while
  ``T + ready <= D - 1``
- a read half of a partial drain or a scrub starts only while
  ``T + ready <= D - 2``

Ready is decided three cycles before the push of the pass that it admits,
because ready is registered and the pass pushes from S2. By then every pass now in S0
to S2 and every read half now in flight or starting has pushed. The passes in
S1 and S2 are counted exactly from their stage registers, the pass in S0
through ready, and the read half starting now only through its own, stricter
rule, so the one entry left over is kept for the admitted pass. A read half
starts only with room beyond that reserve. The thresholds are:

.. list-table::
   :header-rows: 1

   * - ready in this cycle
     - ready stays or goes high while
     - a read half may start while
   * - high
     - ``T <= D - 2`` (six)
     - ``T <= D - 3`` (five), one entry for each of the pass in S0, the read
       half and the next pass
   * - low
     - ``T <= D - 1`` (seven)
     - ``T <= D - 2`` (six)

The rules keep ``T + ready <= D`` in every cycle. ``T`` grows in a cycle by at
most the core pass in S0 (at most ready) and the read half that starts.
When the next ready is high, ``T + ready <= D - 1`` held, so ``T`` reaches at
most ``D - 1`` with one entry for the new pass. When it is low, either a read
half started (so ``T + ready <= D - 2`` held) or ``T`` grows by at most the
old ready. Every push is counted in ``T`` before it lands, so the queue count
plus the pushes of a cycle never exceed ``D``, even in a cycle without a pop,
and the queue is never pushed while full. The side unit asserts both the
invariant and the push rule in every simulation, and the formal task
``side_room`` proves them on the small build with the queue cut to two
entries, for 14 cycles from one start state (Marikina-L1D verification,
Formal).

The sum is of a registered count and five registered bits, compared with two
constants, and it feeds only the ready register and the read-half grant, so
it adds no long path.

While ready is low for room, ``T`` cannot grow, since no core pass enters and
no read half starts. ``T`` falls below ``D`` with one pop, or with one AMO or
SC pass that does not push, and ready is high again in the next cycle but
one. With ready low the main slot holds no core access, so the head write half takes
the next side slot that no fill, eviction read or snoop data pass blocks, and
after missing two side slots it is forced into the main slot behind only
snoop lookups and snoop data passes. So ready stays low for room at most four
cycles in a row, plus one cycle for each snoop lookup or snoop data pass that
takes the main slot meanwhile. The arbiter asserts this bound. Room low
overrides the rule that forces ready high after three low cycles.

Hazards
~~~~~~~

- A core access whose line is removed or downgraded by an older pass while it
  is in S1 or S2 replays.
- A store, SC or AMO that finds its line marked evicting replays until the
  eviction read has moved the line out. A load may still hit it.
- An access to a word locked by a read-modify-write replays.
- A miss to a line that already has a miss joins it and reserves no way, so
  a line never has two ways. The S1 match reads the miss queue entries and
  the MSHRs, which hold every miss that left S2 at least one cycle before.
  A miss one cycle ahead enters the miss queue only at the end of the S1
  cycle of the pass behind, so that pass matches it in its own S2, from the
  registered line and miss of the pass ahead. This holds whatever way the
  miss ahead reserved, including under disjoint partition masks.
- When a request that was not doomed parks or replays, every request of its
  thread in S0 or S1 is doomed and replays, and so is one taken in the cycle
  in which the outcome is shown. A doomed pass dooms nothing, because the
  core saw the outcome that doomed it before it could re-issue, so a core
  that re-issues in the cycle after each outcome is never replayed by the
  passes that it has already discarded.
- A core access replays when the pass one cycle ahead of it, on its set,
  wrote the state of its hit way, filled its missing line, or wrote or chose
  for an upgrade the way it would reserve. A miss that joins the miss ahead
  does not replay on the way that miss reserved. A woken load that finds its
  captured word does not replay either, because it reads nothing from the
  arrays.
- A side write in the S1 cycle of a pass is applied in its S2 to the state of
  its hit way and of its victim, as the state flops apply it (an E line
  becomes M and loses its clean-pending mark). No pass replays on a side
  write, because a stream of drains or write halves to one way would
  otherwise hold off a load or a miss behind it without bound. A load read
  its word in S0, before the side write, which is a legal order, and an
  access to a word under a read-modify-write replays on the word lock.
- A snoop lookup or snoop data pass takes, in its S2, the state that the pass
  one cycle ahead wrote to its way, or the way and state of a fill of its
  line. A fill of the line also ends the MSHR match, unless a waiting store
  goes on to upgrade the line.
- An eviction read, an ownership lookup or a sweep is not issued while the
  pass in S1 is on its set. It waits one cycle and still holds the core off
  like any waiting requester that outranks it.
- A drain does not start on a word that a store of its thread in S1 or S2
  will write into the store buffer.

Timing
~~~~~~

The clock is closed in the RTL, family by family, with ``make synth`` on the
full build at the ASAP7 slow corner. Its worst slack is taken with ideal
clocks and wires estimated by fan-out alone, before any repair. The table
gives each family of long paths and how the RTL shortens it.

.. list-table::
   :header-rows: 1

   * - path family
     - design
   * - store buffer head, age matrix and per-byte youngest pick, drain choice,
       arbiter grant, line-state bypass of the side write, tag hit, way select
       and syndrome into the S1 result register
     - no same-cycle S2 or side write into the S1 state read, record of the
       pass ahead applied in S2, no age order in forwarding, drain thread
       picked a cycle ahead, syndrome per way
   * - drain offer read from the store buffer entries, arbiter, side address
       of the data banks
     - head entry copied into an offer register a cycle ahead
   * - snoop data pass set, arbiter locks and main slot, side bank select of
       the data bank address and write data
     - banks carry the side address and data wherever the main access leaves
       them free, so only request and write enable wait for the side choice
   * - S2 pass fields into the S1 result register (hit state, victim
       line)
     - no S1 input chosen in its own cycle, because synthesis leaves the
       cells between unnamed. The drain grant in the reservation check and
       the upgrade way of a shared fill are folded in from registered
       records in S2
   * - store buffer entry bits through the ownership lookup offer, arbiter
       and S0 into the fill capture, the tag read register and the line
       state
     - the lookup candidate bit of each entry (valid, and not owned,
       requested, pending or draining) kept as a register of its own, formed
       from the next state

The miss queue grant, the MSHR's new entry, the error and counter events
and the APB read are registered in the same way, and thread control's late
S2 outcome picks between conditions formed a cycle ahead. The pipeline is
split into one module per stage. ``make synth`` gives -617.3 ps on the full
build and -165.6 ps on the minimal build, from the S1 record into the line
state and from the store buffer's lookup into the line state,
and the paths left are listed in Marikina-L1D known issues. After repair and
routing the layout meets the clock, with a worst setup slack of +89.6 ps at
the slow corner (``make pnr``).

Store buffers
-------------

Each thread has eight entries of one aligned word with a byte mask. A store
coalesces into the thread's entry for the same word unless that entry is
draining, and entries drain in allocation order. Only the head drains, so a
word has at most one entry besides the head, and that one is younger. A load
merges the bytes of that younger entry over those of the head, then the
bytes of a store of its thread in S2, over the array data. No age order sits
in the lookup.

The drain offer is picked a cycle ahead, round robin over the threads whose
head is owned and not draining (forced heads first), and the head entry is
copied into an offer register. A copy made in a cycle with a store of its
thread or an ownership grant is not offered, and a copy whose entry has left
the head or stopped being drainable is dropped when it is offered.

A store's own pass looks the line up. On a hit in E or M the entry records the
way and is owned, and E becomes M silently. Otherwise the entry asks its
thread's miss queue for ownership, and a fill or upgrade that makes the line E
or M marks every entry on it owned. An owned entry with a full byte mask
drains with one side write. A partial entry drains as a side read, merge and
side write with the word locked between. The pass that decides to remove or
downgrade a line clears the owned marks of every entry on it in its S2. An
entry that loses its mark asks for ownership again through an ownership
lookup.

An ownership lookup outranks the core, so a failed one keeps its thread's
lookups off the main slot for seven cycles. One that failed because its
thread's miss queue had no room is not repeated until the queue has room
again. A thread whose misses wait for write-back buffers, as during a way
disable, then takes no main slots from the other threads.

The store buffer is not built from ``mkl1_fifo``. Its entries are allocated
and freed in order, but every entry is searched by line and word for
forwarding, coalescing and ownership changes, and a store or an ownership
event changes an entry in place wherever it sits. The order is kept by a
head pointer and a count per thread. It carries the same checks as the FIFO
(no allocation when full, no free when empty, count in range), and the count
must equal the number of valid entries.

Misses, MSHRs and fills
-----------------------

Each thread has a miss queue of four entries: at most one demand miss (load,
LR, AMO, SC upgrade), store ownership requests and prefetches. An entry lives
until its MSHR completes. The 16 MSHRs are allocated one a cycle, round robin
over threads, demand before ownership before prefetch.

Two rooms limit what may enter and what may be granted, so that the last
entry of a thread and the last MSHRs are left to demand misses:

- Thread room. A hardware prefetch and a store's ownership request (a store
  miss in S2 or a store buffer's ownership lookup) enter the miss queue only
  while their thread has at least two entries free (``MqMinFreeEntries``).
  With four entries a thread holds at most three of them, and the fourth is
  always left for its demand miss. A core prefetch needs only a free entry
  besides the demand entry.
- MSHR room. The spare count is the free MSHRs less the queued misses that
  wait for one. A prefetch of either kind enters only while the spare count
  is at least two (``prefetch_min_free``, one in builds of fewer than eight
  MSHRs), and a queued prefetch is granted only while its grant leaves at
  least that many free after the other queued misses, that is while the
  spare count, which includes the prefetch itself, is at least one less.
  A prefetch short of room at its grant waits, and one short of room in S2
  is dropped there.

Both rooms are registers (``mq_free`` per thread and ``mshr_spare``),
written at the end of a cycle from the entries as they stood and the miss
that arrived in it. A pass in S2 therefore sees every earlier miss, and a
grant, which takes one MSHR and one queued miss, leaves the spare count
unchanged. A release shows a cycle late and only holds a request back. The
prefetcher reads the same two registers. A room of four spare MSHRs for a
prefetch (a quarter of a smaller file), or two queued hardware prefetches a
thread, would leave too few prefetches in flight for the stride target.

A queued prefetch, core or hardware, ages into the ownership class. Each
entry counts the cycles it has waited for an MSHR, up to the top parameter
``PrefetchAge`` (``PrefetchAgeCycles``, 64, in every shipped build). A
prefetch whose miss arrived in cycle c and that still waits in cycle
c + ``PrefetchAge`` + 1 or later is allocated as an ownership request, in the same round
robin, and no MSHR room rule applies to it any more. Only a formal task
sets the age lower, so that its proof reaches an aged prefetch within its
depth.
Without this, other threads' demand misses and ownership requests could keep
a prefetch queued for good, and its reserved way and entry would keep a way
disable, a thread park or a cleared prefetch enable from finishing.

A core prefetch short of room is dropped in its own S2, before it reserves a
way, and the miss queue reads the same room register, so it never has to drop
one itself. S2 reports the drop to the counters. A drop is a core PREFETCH.R
or PREFETCH.W that completes without a miss although its line is absent,
evicting, or held in S for a PREFETCH.W, and no miss of its line is in
flight. A pass with every MSHR busy is always dropped.

A missing access reserves its victim way in its own S2: an invalid way first,
the lowest-numbered one the thread may use, else tree-PLRU over the ways the
thread may use (partition mask, minus disabled, reserved, evicting and held
ways, the ways of SM_A MSHRs, the S way of an upgrade that still waits in its
miss queue for an MSHR, and every way with an eviction read owed). A thread
whose mask leaves no enabled way allocates over all enabled ways. When every
allowed way is excluded the access replays. The queued upgrade's way is kept
because the upgrade names it and will become SM_A on that way, so a victim
taken there would drop the copy the upgrade is for. A clean victim is dropped silently. A dirty
victim is marked evicting, and an eviction read moves it to a write-back
buffer. An MSHR sends its request only once its way is reserved, any dirty
victim is in a write-back buffer and no other eviction read is owed on the
way, so fill data never waits for space.

An eviction read that a clean, a sweep or maintenance decided is owed on its
way from its S2 decision until its own S2. The reconfiguration controller's
write-back queue and the write-back buffers report the set and way of every
such read, and victim choice in S1 leaves those ways out. A read decided by
the sweep pass in S2 reaches the queue a cycle later, so S1 also leaves out
the hit way of a sweep pass in S2 of its set. The read carries the line it
was decided for and acts only on that line: a clean whose line has gone or
lost M leaves the way as it is and sends nothing, and an invalidate whose line
has gone does the same. Without this, a clean queued behind busy buffers could
read a line that a miss had since filled into the way, and send it as a
WriteClean of the old address.

A queued upgrade can lose its line in S before it is granted an MSHR. The S1
match reports such an entry as SM_A, as it does for the pass right behind the
upgrade's own S2, and the removals act on it as follows:

- A SnpUnique writes the way I and keeps its reserved bit set. Its line
  removal clears the entry's upgrade bit, so the entry is granted as a
  ReadUnique into the reserved way, as an MSHR in SM_A continues as IM_D. A
  removal in the grant cycle itself is applied by the MSHR file to its new
  entry. The fill clears the reserved bit.
- An eviction read that removes the line keeps the way reserved, as a
  SnpUnique does. A clean's read never removes a line, and an invalidate's
  read meets no queued upgrade, because stores replay on an evicting line.
- A sweep, including the way-disable sweep, and maintenance by set and way or
  by address skip the line, as they do under an MSHR in SM_A. The upgrade goes
  on as a CleanUnique, and the walk or the CBO tries the line again, skipping
  it until the MSHR has completed. No way is emptied. A sweep by set and way
  of a line whose tag fails parity reads another line, so S2 also skips any
  way that a queued upgrade of the set holds.
- A tag parity drop by a core access or a snoop lookup writes the way I and
  keeps it reserved when a queued upgrade of the set holds it, whether the
  dropping pass was for the upgrade's own line or for another line. The entry
  is then granted as a ReadUnique into the reserved way, as after a SnpUnique.

S1 passes the ways of the set's queued upgrades (``upgrade_ways_o`` of the
miss queues) to S2 with its result, so no compare against the queued lines
is added. The miss queues and the MSHR file match a removal by its set and
way rather than by its line, because a parity drop cannot name the line it
drops. A line occupies exactly one way, so both rules agree for every other
removal. An assertion in S1 checks that every way named by a queued upgrade
is still valid or reserved. The way-disable walker waits on a reserved way,
so a disable of the way also waits for the fill.

Both beats of a CompData are collected in one of two fill line buffers. One
fill pass writes data, tag and state, captures the addressed word for every
thread parked on the line, and wakes the waiters. CompAck follows, and the
line is then held as Marikina-L1D interface, section Line holds, specifies. A
woken load completes from its captured word, merged with its own store buffer
bytes, when the line has gone since. The capture of a thread is kept until
its next request completes or parks, so a replay in between does not lose it.

Holds
~~~~~

Thread control keeps two hold tables. Fill holds take one of six entries,
and each entry records the line, its set and way, the threads it waits for,
the woken ones among them, and an age. LR holds take one entry per thread,
since a thread has one reservation, so an LR never looks for room. Each entry
ends by its own release or when its age reaches 16, and an entry of either
table already at 9 once a snoop to its line waits. Entries are not merged by
line, so a fill on a line that is already held, such as the Comp of an SC
upgrade under the thread's LR hold, starts a fill hold of its own. The hold
query of S1 and the snoop table both see the union of the two tables.

Thread control also tells S0 which threads may take an SC or AMO on a snooped
set (see Pipeline). These are the threads that a hold younger than 7 cycles
waits for, so that the pass reaches S2 by the hold's last cycle even when a
snoop cuts the hold. The age is that of the cycle in which the request is
taken. Holds of lines that no snoop waits for count too, because a snoop
transferred in the cycle of the request, or in the cycle before, is not yet
known to thread control, and the woken SC that the core presents right
after its upgrade meets the snoop that the home sends right after the
CompAck. S0 matches the request's set and thread, not its line, so a thread
named by one hold could lock the set of another snooped line in that line's
last hold cycles. The list is therefore empty while any hold of a line with
a waiting snoop is 7 cycles old or older. The list leaves a register (``hold_threads``), formed a
cycle ahead from each hold's age, release and snooped line, so a snoop that
starts to wait names its hold's threads from the next cycle.

The fill table has an entry for every fill hold that can be live, so a fill
never waits for room and no hold is dropped. Two rules of the design bound
the live holds:

- Fill passes are at least three cycles apart (``FillPassSpacing``). The
  fill path keeps one install in the pipeline and offers the next one only
  after the cycle of the last one's S2, and the pipeline never stalls, so
  the MSHR completions that start fill holds are three cycles apart too.
  This holds for fills with data and for Comps alike.
- A fill hold is live for at most 16 cycles (``HoldCycles``), from the cycle
  after its completion, whatever the threads and snoops do. The releases of
  its threads only end it sooner.

A completion in cycle c therefore finds live only the holds of completions
in cycles c-16 to c-1, which are at most five, and takes the sixth entry.
At most ``(HoldCycles + FillPassSpacing) / FillPassSpacing`` holds, six, are
live at once, and the table has that many entries (``FillHoldEntries``). Six
completions three cycles apart whose woken threads do not complete a request
to their lines within 16 cycles fill it, and the seventh, three cycles
later, takes the entry that the first left in the cycle before.

When a store joins an MSHR that reads a shared copy, the MSHR upgrades: it
sends ReadUnique if its request has not left, or else follows the shared fill
with CleanUnique. When a snoop removes a line under an MSHR in SM_A, the way
stays reserved and the MSHR continues as IM_D into the same way. Sweeps and
maintenance leave such a line alone until its MSHR completes.

Coherence
---------

The protocol, its transient states and the tables of every event are given in
Marikina-L1D protocol, which the protocol models check.

Snoops go into a two-entry table and are handled independently, so a snoop
waiting on a held line never blocks a snoop to another line. A snoop lookup to
a clean or absent line answers from its S2. A dirty hit takes a data pass that
reads the line. The array answers whenever it holds the line. A write-back
buffer answers only for a line that has left the array. A WriteClean keeps the
line in M with its clean-pending mark, which every write clears, and the WbAck
makes the line E only if it is still M with the mark set and no later clean
copy of the line has been taken. A buffer is marked superseded when a later
clean read of its set and way loads, and its WriteClean is sent before the
later one.

Data link order
~~~~~~~~~~~~~~~

Two queues hold the data messages owed on the L1-to-L2 data link. One holds
write-back buffers in the order their WriteBack or WriteClean was sent, and
the other holds snoop entries in the order their SnpResp with data was sent. A
message is chosen only after the one before it has sent both beats, and snoop
data is chosen whenever any is owed, with the one exception below. When no
other snoop data is owed, the first beat of a snoop's data is sent in the
cycle of its SnpResp, straight from the entry. While the link takes a beat a
cycle, a snoop's first beat therefore waits on the data link only for the
snoop data announced before it and for the second beat of a write-back message
already under way, which takes one cycle.

Write-back data waits only while snoop data is owed, and for at most as many
snoop messages as the snoop table has entries, two. A counter (``passed_q``)
counts the snoop messages that start while write-back data is queued and
clears when a write-back message starts. At two, the write-back goes next
whatever snoop data is owed, so a home that returns data credits slowly while
it keeps snooping dirty lines cannot starve the write-back buffers.

With the data link taking a beat a cycle the counter never holds a snoop back.
Each snoop entry owes one message at most and returns its snoop credit only
after its data has left, and the snoop that takes the freed entry needs its
credit, its lookup and its data pass, about eleven cycles, before it owes
data. Two messages back to back take four beats, so the owed snoop data runs
out and the write-back starts before a third snoop message is owed.

Write-back buffers
~~~~~~~~~~~~~~~~~~

A dirty victim, and a dirty line that a sweep, maintenance or CBO operation
writes back, is granted one of the four write-back buffers. A line of a way
disable's sweep is granted a free buffer ahead of a waiting victim, and the
other sources take turns. An eviction read then moves the line into it. The buffer sends its WriteBack or WriteClean in
the cycle the eviction read delivers the data, or later once it has a request
credit and its turn, since write-backs and MSHR requests take turns on the
request link. The two data beats follow from the buffer.

A WbAck acts on its buffer in the cycle it arrives and never waits behind a
Comp. A WriteBack buffer whose data has left and that no snoop is reading ends
in that cycle, and the next line can be granted the buffer at once. Any other
buffer ends in the first cycle in which it is acknowledged, its data has left
and no snoop reads it. WriteClean buffers end one a cycle, each with its
acknowledgement to the line state.

With a 30-cycle L2 a buffer turns round in 36 cycles: two from the grant to
the eviction read, two more to the request, and 32 from the request to the
WbAck. The 64 dirty lines of a way take 16 turns of each buffer, and the
disable ends with the eviction read of its last line, so a buffer's last turn
counts only up to its read (``make way-disable``). A buffer that is busy at
the command starts its 16 turns up to one turn late, which still ends the
disable near 580 cycles, but a victim granted a buffer while the sweep runs
would add a whole turn to it and end past 600. The grant order is therefore:

#. a victim whose line is in the way being disabled, because it was chosen
   before the command and the disable cannot end until that line has left;
#. a line of the sweep;
#. any other victim or source, in turns.

Other victims also wait while the walker has not finished its walk or has
passes in flight or lines queued, even when no line of the sweep waits at
that moment. A victim that took a buffer in such a gap, at the start of the
walk or between its lines, would hold the buffer for a whole turn. Other
victims thus wait for the sweep's last grant. A disable of a clean way holds
them for its walk too, which no figure measures.

We keep the turn as it is. The request can only follow the eviction read
that finds the line still dirty, and granting a buffer before its WbAck
would need a fifth line register.

Atomics
-------

LR, SC and AMOs wait until the thread's store buffer is empty. An LR is a load
that asks for a shared copy on a miss and moves the thread's reservation to
the line when it completes without the error flag. The AMO or SC pass one
cycle ahead of the LR is ordered before it, so it leaves the LR's reservation,
while a drain of another thread to the line that starts in the LR's S1 or S2
cycle came after the LR's read and leaves the thread no reservation. An SC
right behind an LR of its thread takes the reservation that the LR left
rather than the one its S1 query read. After an LR completes, its line is held in the thread's LR hold until
the thread's next SC or LR, or for 16 cycles. A misaligned LR reads no line
and starts no hold. An SC with its reservation
standing on a line in S upgrades it with CleanUnique, and the thread parks
meanwhile. An AMO or SC reads the word
in its own pass, computes in S2, and writes with a side write in the next slot
with the word locked between. The AMO function covers swap, add, and, or, xor,
min, max, minu and maxu on 32- and 64-bit words.

Queue room
----------

A queue overflows when a push arrives after a room check that did not count
it. We checked every queue and table that takes pushes for this fault,
working three cases through each: every producer pushing in one cycle,
pushes already in the pipeline when the check is made, and a reset in
mid-operation. No push can find its queue full.

Three kinds of argument hold the queues below:

- The check is made in the cycle of the push, against the entries as they
  stand, and there is one push a cycle. Nothing is in flight between check
  and push.
- A credit or grant is given only for an entry that no earlier credit or
  grant has claimed, so everything between the grant and the push is
  counted (link credits, the write-back buffer grant, the reconfiguration
  controller's pass and write-back queues).
- The queue has an entry for every producer that can hold one at once, so
  it needs no check (data order queues, fill hold table, LR holds).

The block has one reset, which empties every queue, table and credit counter
at once, and ``l2_active_i`` may fall only while the block is in reset too
(Marikina-L1D interface, Link activity). So no queue keeps entries across a
reset that a credit or grant of the new run does not know of. Where a push
could meet a full queue, an assertion in every simulation checks it, named
in the last column.

.. list-table::
   :header-rows: 1

   * - queue or table
     - depth
     - producers
     - room checked
     - pushes in flight counted
     - why it cannot overflow (assertion)
   * - miss queue (``mkl1_miss_queue``)
     - 4 a thread
     - the S2 miss of a core request, of a store buffer ownership lookup and
       of a ``MainPrefetch`` pass, one push a cycle in all from the one S2
     - in S2, the cycle of the push: the demand entry free for a demand
       miss, and for a core prefetch fewer than three other entries
       (``mq_room``). A hardware prefetch and a store's ownership request
       need two free entries in ``mq_free``
     - none needed, since the misses of earlier passes are in the entries
       by the S2 of the next pass, and ``mq_free``, registered, counts the
       miss of the cycle before as taken
     - at most one demand entry and three others (``DemandSlotFree``,
       ``RoomForOther``)
   * - MSHRs (``mkl1_mshr``)
     - 16
     - the miss queue's allocation, one a cycle
     - in the cycle of the allocation (``alloc_ready``, a free MSHR)
     - none needed, since joins add waiters to an MSHR and take none
     - handshake. The prefetch room (``mshr_spare``) is a policy, not a
       capacity check, and a prefetch held by it waits for an MSHR
   * - snoop table (``mkl1_snoop_table``)
     - 2
     - the snoop link
     - at the credit: a credit goes back only while the idle entries exceed
       the credits the home holds (``mkl1_link_rx``)
     - credits returned and not used, which covers the credit pulse on its
       way and the snoop on the link
     - the home holds at most as many credits as there are idle entries
       (``GrantedWithinFree``, ``TakeOnlyWithCredit``, ``SnoopHasEntry``)
   * - fill line buffers (``mkl1_fill_evict``)
     - 2 lines, 4 beats of credit
     - the data link, one beat a cycle
     - at the credit, counted in beats: a buffer collecting holds its beats,
       a ready or installing buffer two
     - beats credited and not received, as for the snoop table
     - the beats of two messages are never interleaved, so at most one
       buffer is partly filled. A first beat arrives with at most three
       beats stored, so either no buffer is partial and one is free, or it
       is the second beat of the partial one (``BeatHasBuffer``)
   * - Comp queue (``mkl1_fill_evict``)
     - 4
     - the response link (Comp only, a WbAck acts in its cycle)
     - at the credit, as for the snoop table
     - credits returned and not used
     - a WbAck uses a credit and no entry, which only leaves room
       (``RspQueueNoOverflow``)
   * - CompAck queue (``mkl1_fill_evict``)
     - 4
     - the S2 of a fill or upgrade pass
     - when the install is offered: the queue not full and no install in
       the pipeline
     - the one install in the pipeline
     - one push per install, and the next install waits for the push
       (``AckQueueNoOverflow``)
   * - write-back buffers (``mkl1_fill_evict``)
     - 4
     - an MSHR's dirty victim and the reconfiguration controller's
       write-back queue, one grant a cycle by turns
     - at the grant: a free buffer, or a WriteBack buffer ending in that
       cycle
     - the eviction or clean read that fills a buffer was granted it before
       it was issued
     - handshake, so a read-out never runs without its buffer
       (``GrantEndsWriteBack``, ``EvictDoneExpected``)
   * - data order queues (``mkl1_coherence``)
     - 4 write-back buffers and 2 snoop entries
     - a WriteBack or WriteClean sent, and a snoop response with data sent,
       one a cycle into each queue
     - none, sized for every producer
     - every write-back buffer and snoop entry
     - a buffer and a snoop entry each push once and stay busy until their
       data has left, so at most one per buffer and one per snoop entry is
       queued
       (``DatOrderNoOverflow``)
   * - fill hold table (``mkl1_thread_ctrl``)
     - 6
     - the wake after a fill or upgrade pass
     - none, sized for every hold that can be live
     - every hold of the last 16 cycles
     - fill passes are at least three cycles apart and a hold lives at most
       16 cycles, so at most six are live (see Holds, ``FillHoldFound``,
       ``FillCompletionsSpaced``)
   * - LR holds (``mkl1_thread_ctrl``)
     - 1 a thread
     - a completed LR
     - none, one entry for each thread
     - not needed
     - the thread's next LR replaces its hold
   * - store buffer (``mkl1_store_buffer``)
     - 8 a thread
     - the S2 of a store, one a cycle
     - in S2, the cycle of the push: full, unless S1 found an entry of the
       word to coalesce into
     - none needed, since ``sb_full`` is registered from the count after the
       write of the cycle before
     - a drain never starts on a word that a store of its thread has in S1
       or S2, so an entry that S1 found still takes the store in S2
       (``WriteHasRoom``, ``NoWriteToLeavingWord``)
   * - core clean or invalidate slot (``mkl1_reconfig``)
     - 1 a thread
     - the S2 of a CBO
     - in S2: the thread's slot and its write-back idle, else the CBO parks
     - none needed, since the slot is set by the edge after the push
     - the slot is checked in the cycle of the push (``cbo_slot_free``)
   * - sweep pass queue (``mkl1_reconfig``)
     - 4
     - the pass register, when the arbiter takes its pass
     - when the pass register loads: passes queued plus the register below
       four
     - the pass in the register
     - a pass enters the queue only from the register (``pass_push_has_room``)
   * - sweep write-back queue (``mkl1_reconfig``)
     - 4
     - the S2 result of a sweep, maintenance or CBO pass that needs a
       write-back
     - when the pass register loads: write-backs queued, passes queued and
       the register below four
     - every pass in the pipeline and in the register, each of which may push
       one write-back
     - a pass moves from the pass count to the write-back count at its
       result (``evict_queue_no_overflow``)
   * - scrub queue (``mkl1_pipe_rmw``)
     - 1
     - the S2 of a load that corrected a single-bit error
     - in the cycle of the push: the queue empty
     - none needed
     - a word found while the queue is full is not queued, and the next read
       of the word finds the error again (``fifo_no_push_full``)
   * - write-half queue (``mkl1_pipe_rmw``)
     - 8
     - the merged read half of a partial drain or scrub from side S2, and the
       write half of an AMO or SC from its main pass in S2, up to two a cycle
     - ``core_req_ready_o`` and the start of a read half, a cycle ahead
       (see Write-half room)
     - the queued write halves, the read halves in side S1 and S2, every AMO
       and SC pass in S1 and S2, and the core pass in S0 through ready
     - the taken entries plus ready stay within the depth in every cycle
       (``fifo_no_push_full``)

The three senders toward the L2 count the home's credits in five bits. A
32nd credit would wrap the count, so Marikina-L1D interface, L2 links, lets
the home hold at most 31 credits of a link, and ``CreditNoOverflow`` checks
it in every simulation.

The rule of two free entries for a hardware prefetch or an ownership
request, and the MSHRs kept free after the queued misses for a prefetch,
keep entries and MSHRs for demand misses. They go beyond the capacity
checks, and a prefetch that passes them late only waits for its MSHR.

Reconfiguration
---------------

A way disable takes the way out of the allocation mask at once, so no new fill
targets it. A sweep then walks the sets from the flop state and issues a lookup
pass for every entry of the way that holds a line. A clean line is invalidated
by its pass. A dirty line is queued for a write-back buffer and leaves the way
with its eviction read. The walker keeps up to four passes and queued
write-backs ahead of the buffers, so the next dirty line takes a buffer in the
cycle the buffer frees. Passes leave the controller from a register, which
keeps the thread pick and the walker out of the arbiter's paths. Until a line
is swept, hits and snoops are served from it. A fill already reserved for the
way completes, and the sweep comes back for it. The disable is done when no
valid or reserved line is left in the way, so its last write-backs may still
wait for their WbAck then. The last enabled way cannot be disabled.

A line that the threads use is swept last. The walker passes over a set whose
line in the way has been hit since the disable began, or that the PLRU tree
of its set protects at every level but at most one, and keeps one mark a set
for it. The most recent way alone would miss a line in use whose set holds
another one, because a hit on either moves the root, and the hits alone would
miss the lines of the first sets, which the walker reaches before the threads
come back to them. Every hit on the way also records its thread for the set.
After the last set the walker comes back for the marked sets in a second lap,
which takes the sets of one thread after those of another. A thread that refetches a swept line into
another way waits for a buffer for its dirty victim until the sweep has taken
its last buffer (see Write-back buffers), so it stalls from its first swept
line to the end of the disable. Taking its lines together and at the end
keeps the threads that have stalled few at any time. The limits are:

- Every set seen in use is passed over, up to all of them. While fewer than
  two lines are queued for buffers the walker rather than the buffers sets
  the pace, so at most 8 sets are passed over then, and only for a hit or
  the most recent way of the set.
- A set passed over costs the walker two cycles, and the second lap one more
  for each set it visits. A disable of a fully dirty way is paced by the
  buffers after its first lines.
- The lap takes first the sets passed over that no thread hit, then those of
  each thread in turn. A set is grouped under the thread that hit its line
  last, so lines that several threads share are taken with one of them.
- Only the first walk passes sets over. A walk again for a reserved,
  evicting or skipped line visits only the sets where it found one, and
  takes every line as it comes.

A way retirement from the error unit starts the same disable. Like a register
command, it is refused while the controller is busy, for a way that is already
disabled, and for the last enabled way.

Way enable, partition mask changes, thread park and release (stop the thread
at its next request, drain its miss queue and store buffer, report it
quiesced), and clean, invalidate and flush by set and way, by address, and of
the whole cache use the same sweep and lookup passes. Clean and invalidate by
address from the core are handed to the same engine, one per thread.

Stride prefetcher
-----------------

``mkl1_prefetch`` sits beside thread control. It keeps two stream entries
and one candidate register per thread, trains on the S2 outcomes of the
thread's demand accesses, and sends each candidate through the pipeline as a
main pass of its own kind, ``MainPrefetch``. The rules of training and of the
lines asked for are given in Marikina-L1D interface, Hardware prefetch, and
the unit's cycle timing in the unit interfaces. The build option
``EnablePrefetch`` removes the unit, the per-line prefetched bits and every
prefetch field of the other units.

Training and candidates
~~~~~~~~~~~~~~~~~~~~~~~

- S2 sends one training event a cycle. The unit registers it and applies it
  to the thread's entries in the next cycle, so the event's page compare and
  the entry update sit in a cycle of their own.
- An entry keeps a running pointer, the page line of its next candidate
  (``last + (count + 1) * stride``). A stride match leaves the pointer alone
  when the count falls and moves it by one stride when the count is already
  zero, a take moves it by one stride, and a new stride sets it to
  ``last + stride``. No multiplier is needed.
- One empty candidate register is filled a cycle, by a round robin pointer
  over the pairs of thread and entry. The candidate registers are offered to
  the arbiter one at a time, by a second round robin pointer over threads.
- A demand access that lands on the line of a waiting candidate while its
  entry's count is zero spends the candidate. The register is emptied and
  the entry asks for the line one stride further, so no pass is wasted on a
  line the demand has just sent for.

Room and give-back
~~~~~~~~~~~~~~~~~~

A candidate is offered only when its pass will still find room in S2. The
unit keeps a record of its own takes of the last three cycles, which are
its MainPrefetch passes in S0 to S2, and registers one hold flag per thread
and one for the MSHRs each cycle:

- A thread is held while its free miss queue entries (``mq_free``) less its
  passes in flight are below ``MqMinFreeEntries``.
- Every thread is held while the spare MSHRs (``mshr_spare``) less all
  passes in flight are below ``prefetch_min_free(NumMshrs)``.

The two rooms come from registers of the miss queues, and the takes counted
are exactly the passes whose misses those registers do not yet hold. So a
pass dropped for room in S2 is rare, and happens only when a demand miss or
an ownership request arrived meanwhile. A held candidate stays in its
register and is not offered, so the arbiter never ages it into a core slot.

A pass that S2 still drops for room gives its line back in its S2 cycle. The
unit finds the entry from its take record and lowers the count by one, so
the pointer moves back a stride and the line is asked for again. The give-back
is ignored when the entry was renewed or its thread disabled since the take,
and when the count is already zero, because the thread's demand accesses
have then reached the line. A waiting candidate of the same entry is taken
back with it (or, when taken in that cycle, leaves the count alone), so no
line of a stream is skipped. A thread's takes are at least two cycles apart,
so no other take of the entry lies between a take and its give-back.

The MainPrefetch pass
~~~~~~~~~~~~~~~~~~~~~

The pass carries its thread, its line and its kind in the pass record. It
reads the tags and the line state in S0, as a core request does, and its S1
compares the tags with its own line instead of the core's late page index.
S2 decides it as a core ``OpPrefetchR`` or ``OpPrefetchW``, with these
differences:

- A hit, a line already in an MSHR or miss queue entry, an evicting line, a
  hazard that would replay a core request, a tag parity error, no free
  victim, and too little MSHR room or thread room (Misses, MSHRs and fills)
  all drop the pass. A dropped pass writes nothing, touches no PLRU bit and
  reports no error.
- A pass dropped for room alone, which would otherwise have sent its miss,
  raises ``pf_giveback_valid`` with its record in its S2 cycle, and the
  prefetcher gives the line back to its stream. A pass dropped for any other
  reason gives nothing back, since asking for its line again would meet the
  same reason.
- Thread control never sees the pass. It makes no outcome, so no park,
  replay, capture, wake or configuration park rule applies to it, and it
  releases no fill hold.
- The drop for room is decided from the registered rooms in the pass's own
  S2, before any way is reserved. The miss queue never drops a hardware
  prefetch it has taken, so a reserved way is always filled (PF-2).
- The pass that misses sends a miss with ``hw`` set, which makes its MSHR
  ``hw_only``.

Miss queue and MSHR rules
~~~~~~~~~~~~~~~~~~~~~~~~~

- A hardware prefetch needs the thread room and the MSHR room of Misses,
  MSHRs and fills, which S2 checks for its own pass, and it ages into the
  ownership class as a core prefetch does. A thread can therefore have three
  hardware prefetches queued.
- A queued entry takes the class of the most urgent request that has joined
  it: a demand miss, then an ownership request, then a prefetch. So a store
  that joins a queued prefetch, hardware or software, is allocated as an
  ownership request, and is never left behind other threads' ownership
  requests for good (PF-1).
- An entry or MSHR is ``hw_only`` from its creation by a MainPrefetch pass
  until any other request joins it. A join of a ``hw_only`` entry or MSHR is a
  late prefetch.

Prefetched bit
~~~~~~~~~~~~~~

Every line has one prefetched bit in flops beside its state. S2 reads the
bit of the way its pass hit straight from the flops, so a clear by the pass
one cycle ahead needs no bypass. The fill pass
sets it when its ``fill_req`` carries ``prefetched`` (the MSHR was
``hw_only`` when the fill was offered) and no join of that MSHR reached S2
since, and clears it otherwise, so an SC upgrade, an ownership fill, a
software prefetch and a demand miss all leave it clear (PF-5). To see a
join that came after the offer, the pipeline marks an MSHR when a miss joins
it in S2 and clears the mark with the MSHR's fill pass. A join that S1
recorded against a queued entry needs no mark, because it clears
``hw_only`` in the entry, or in the MSHR granted in that cycle, long before
the MSHR's fill can be offered. The first
demand hit on a line with the bit set clears it, trains the thread and counts
as a useful prefetch. A snoop, an eviction or a sweep leaves the bit as it is,
since the next fill of the way writes it.

Quiesce
~~~~~~~

A thread reads as quiesced only when its ``THREAD_PARK`` bit has been set
since the cycle before, it is not parked for another reason, its miss queue,
store buffer and maintenance slot are empty, its candidate register is empty
and no MainPrefetch pass of the thread is in S0 to S2 (PF-4). The park bit
and a clear enable empty the thread's entries and candidate register, so the
condition is met within three cycles of the park unless a pass has just
missed, and then its miss queue entry holds the thread until the fill.

Way prediction
--------------

A word read in S0 (load, LR, SC, AMO) needs the word of only the way that S1
will find hit, but the full tags leave the tag array's wrapper in S1. We keep
a small copy of the tags in flops instead, read it early in S0 and enable only
the banks of the ways that can hit. On an ordinary stream that is one bank of
the eight in the group, and with SECDED each bank is two macros, so a word
read enables 2 macros instead of 16.

The copy
~~~~~~~~

``mkl1_way_predict`` holds one entry per set and way: the low
``PartialTagBits`` bits of the line's page index and their even parity bit
(bit ``PartialTagBits``). The entry is written in the same cycle and from the
same line as the tag array, by a fill pass (with or without data) in its S0 and
by a tag rewrite in the cycle it is written. The copy is reset to zero, which
keeps it in flops (synthesis would otherwise take it for a memory of 4,608
bits). Only valid ways are looked at, and a way becomes valid only through a
fill, which has written its entry two cycles before, so nothing rests on the
reset value.

The partial tag is taken from the page index in every build. With fewer than
64 sets the lowest tag bits are page-offset bits, so the entry holds tag bits
from ``6 - SetBits`` upward, which are the same physical address bits (12 and
up) in every build.

The S0 path
~~~~~~~~~~~

In every cycle the module reads the entries of the set of the request at the
core port, which comes from the page offset early in the cycle, and compares
them with the low bits of ``core_req_ppn_i``, which arrive late. A way is
read when it is valid in the line-state flops and its entry matches, or when
one of the rules below forces it. The mask goes to the data array, which
turns it into bank enables through its own way-to-bank rotation
(``bank_of``). With fewer than four ways a group still has four banks, so the
rotation is never redone outside the data array.

The set is taken from the port and not from the S0 pass, because the pass
waits for the arbiter. The arbiter's choice of a word read meets the mask
only at the bank requests, one gate before the macros. ``s0_read_ways`` is
the mask of a word read that the arbiter took, and 0 in every other cycle.

The arbiter still plans side operations as if a word read took every bank of
its group, because the page index arrives too late for that choice. Only the
request of a bank that the mask leaves out falls. The bank stays in main use
for the side placement, so no side operation moves.

The mask is registered into S1 (``s1_read_ways_q``) and S2. Nothing in S1 or
S2 uses a word but that of the hit way, so the syndrome, the error log, the
scrub, the forwarding merge and the AMO operand only see ways that were read.
Assertions check this in S1 and S2.

Never a false negative
~~~~~~~~~~~~~~~~~~~~~~

A way whose full tag matches has a matching partial tag, so the prediction
never leaves out the hit way while the copy and the tags agree. There are
cases where S1 hits a way whose stored entry may not match, or whose state
changes between S0 and S1. The module reads these ways whatever their entry
holds:

- Every way of the set under an MSHR in SM_A, and the way of a pending tag
  rewrite in the set. S1 compares these ways against the MSHR's tag or the
  pending one instead of the stored tag, so a bad stored tag still hits there.
- The way of a fill pass in S1 or S2 of the same set. The fill in S2 makes its
  way valid at the end of the cycle, and the pass behind reads the state in
  S1 after that write. Its entry is right, but the way was not valid in S0.
  The fill in S1 writes the state after the compare of the pass behind, and
  its way is read as well, so the rule does not rest on that order.
- Every valid way whose entry fails parity. A bit error in the copy then costs
  reads until the way is filled again, and it is not reported.

Tag writes happen only in S0, so no pass in S1 or S2 writes a tag that the
pass behind compares. Only valid ways are read otherwise, so stale entries of
invalid, swept and disabled ways cost nothing, and the figure does not depend
on the contents after power-up.

Control bit
~~~~~~~~~~~

``WAY_PREDICT`` bit 0 is set by reset. The pipeline registers it once more,
so a write applies to passes taken from the second cycle after its APB access
phase. With it clear, a word read enables every way of the build, as before
the prediction. The bit may change at any time, because the hit way is read
either way.

Counters
~~~~~~~~

Counter 62 counts each word-reading core request taken at the port, once,
whatever its outcome. Counter 63 adds the number of ways in its mask, from 0
to ``NumWays``. Both events leave the pipeline when the pass is in S1, from
the registered mask, so the count stays off the S0 path. They come through
``perf_events_t`` and are registered on entry to the error unit like every
other event.

Partial tag width
~~~~~~~~~~~~~~~~~

``PartialTagBits`` is a package parameter of at least 4. A wider entry matches
fewer ways by chance, and a narrower one shortens the S0 path from
``core_req_ppn_i`` through the compare, the valid and forced terms and the
bank rotation to the 32 macro enables. The page index arrives at 0.60 of the
period under the constraints, which this feature does not change. The width
is chosen as the largest for which that path does not become a worst path of
the block.

We measured the path with ``make synth`` on the full build at three widths,
with the package parameter changed for each run and the worst paths from
``core_req_ppn_i`` read from the same synthesis. The figures are the slack
before any repair, with ideal clocks and wires estimated by fan-out, as in
Timing. The block without the prediction gave a worst slack of -271.5 ps and
a worst macro enable slack of -198.4 ps in the same flow, both on arbiter
paths from the store buffer offer.

.. list-table::
   :header-rows: 1

   * - ``PartialTagBits``
     - page index to macro enable
     - worst macro enable
     - worst of the block
     - cell area (um2)
   * - without the prediction
     - (not on this path)
     - -198.4 ps
     - -271.5 ps
     - 56,522
   * - 8
     - +341.5 ps
     - -122.0 ps
     - -218.5 ps
     - 59,483
   * - 12
     - +320.1 ps
     - -311.8 ps
     - -400.8 ps
     - 60,923
   * - 16
     - +267.3 ps
     - -265.5 ps
     - -369.4 ps
     - 62,082

The page index path keeps more than 260 ps of slack at every width
measured, so it is never a worst path, and the width is 16. Wider entries were
not measured. The worst paths of the block at every width are arbiter paths
outside the prediction, from the store buffer offer or the MSHRs through
the main pass select. They end at the tag read register, which the
prediction does not touch (-265.4 ps without the prediction, then -218.5,
-400.8 and -369.4 ps at 8, 12 and 16 bits), and at the macro enables, where
the word read of the arbiter meets the early mask in one gate. We take
the spread on the tag read register as the run-to-run spread of synthesis
that Marikina-L1D known issues describes for ``make synth``. The copy is 512
entries of ``PartialTagBits + 1`` flops, and the block grew by 2,961 um2 at
8 bits and 5,560 um2 at 16.

Errors and counters
-------------------

SECDED (72,64) covers each data word. A single-bit error is corrected in the
response and scrubbed by a locked read-modify-write. A double-bit error
completes a load, AMO or SC with the error flag, and data sent to the L2
carries poison. Poison also arrives on the L2-to-L1 data link. A poisoned
word, or a merge over a word with a double-bit error, is written with a fixed
uncorrectable check pattern, so the error survives fills, partial drains and
AMOs. Tag parity is checked on every valid way of a lookup. A parity error on
a clean line invalidates it. On a dirty line it is logged as uncorrectable and
the line is invalidated. On a line under an MSHR in SM_A the tag is rewritten
from the MSHR's address.

The rewrite works as follows:

- S1 compares every way that holds an SM_A line of its set against the
  MSHR's tag rather than the stored one. The two are equal while the MSHR
  waits, so the parity tree stays off the tag select, and a bad tag there
  still hits.
- The S2 pass that sees such a way fail parity reports it and, when no other
  rewrite is pending, registers the rewrite. The entry is written in the
  next cycle whose S0 leaves the tag port free.
- Until it is written, S1 also compares that way against the pending tag,
  and passes that read the bad entry before then report nothing, so the
  error is reported once.
- A bad tag found while another rewrite is pending is reported and marked
  against its MSHR until the MSHR leaves SM_A, so later lookups report
  nothing. Every fill pass writes its tag, with data or without, so the fill
  pass of the Comp writes that entry.
- A fill that writes the way first cancels the rewrite.
- A pass reports one error, so when several SM_A ways of its set fail
  parity, S1 hands S2 one whose error is neither pending nor reported. It
  passes over the way that the pass ahead of it in S2 may report in the same
  cycle, because S2 marks that way only then. Any further bad way is left to
  the next lookup of the set. When the Comp of such a line comes first, its
  fill pass writes the entry and that error is not reported.

A snoop data read or an eviction read reports the first word of its line that
has an error. After a SnpShared data read that word is scrubbed when its error
was single.

The error unit logs the first error (kind, set, way, word, syndrome,
address), counts errors by kind and by way, raises the interrupt, and asks for
a way disable when a way reaches its retirement threshold.

Counters
~~~~~~~~

Counters cover accesses, hits, misses, parks, wakes and replays per thread,
and snoops, snoop data responses, fills, write-backs, MSHR merges, MSHR-full
cycles, dropped prefetches, hold expiries and errors. Builds with the
prefetcher add its passes, misses sent, drops, useful and late prefetches.
A MainPrefetch pass counts as exactly one of sent and dropped. The counters
also count the word reads of core requests and the ways they read, for the
way prediction.

.. list-table::
   :header-rows: 1

   * - counter
     - event
   * - 0 + t
     - accesses taken from thread t
   * - 8 + t
     - hits of thread t
   * - 16 + t
     - misses of thread t
   * - 24 + t
     - parks of thread t
   * - 32 + t
     - wakes of thread t
   * - 40 + t
     - replays of thread t
   * - 48
     - snoops received
   * - 49
     - snoop responses with data
   * - 50
     - fills
   * - 51
     - WriteBack and WriteClean requests sent
   * - 52
     - misses merged into an MSHR
   * - 53
     - cycles with every MSHR busy
   * - 54
     - core prefetches dropped in their S2 (Misses, MSHRs and fills)
   * - 55
     - holds ended by their time limit
   * - 56
     - errors of every kind
   * - 57
     - MainPrefetch passes that reached S2
   * - 58
     - MainPrefetch passes that sent a miss
   * - 59
     - MainPrefetch passes dropped
   * - 60
     - useful prefetches (first demand hit on a prefetched line)
   * - 61
     - late prefetches (a request joined a ``hw_only`` miss)
   * - 62
     - word-reading core requests taken (load, LR, SC, AMO)
   * - 63
     - ways whose word those requests read, up to ``NumWays`` a request

Counters wrap at 32 bits, count only while
``COUNTER_CTRL`` enables them, and clear together.
A write of ``COUNTER_CTRL`` decides the counting of the events of the cycle
after its APB access phase and of later cycles. An enable or disable leaves
the events of earlier cycles counted as they were, and a clear removes them.
The events of a core request's own pass (access, hit, miss, park, replay,
merge, prefetch drop, error and word read) come in its S1 and S2, one and two
cycles after it is taken, and a snoop is counted in the cycle of its
transfer. So an enable, disable or clear applies to these events of every
request or message taken 2 cycles or more after its access phase and to none
taken 2 cycles or more before it. Every other event, such as a fill, a wake
or a write-back sent, counts by the cycle in which it happens.

Area
----

The table gives the cells, flip-flops and area of each kept unit from the
synthesis step of one run of ``make pnr``, with every unit kept as a module,
at the ASAP7 slow corner, tabled as ``make synth-area`` does. A unit counts
the modules flattened into it (FIFOs, link endpoints, the RAM wrapper) and
not the kept units below it, so the rows add up to the whole block. Area is
the cell area of the Liberty files before placement, and the data array's
is almost all its 32 SRAM macros.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - SRAM macros
     - area (um2)
   * - ``mkl1_data_array``
     - 7,582
     - 10
     - 32
     - 17,523
   * - ``mkl1_tag_array``
     - 69,772
     - 19,240
     - 0
     - 10,356
   * - ``mkl1_pipe``
     - 56,850
     - 11,250
     - 0
     - 8,922
   * - ``mkl1_store_buffer``
     - 48,824
     - 8,346
     - 0
     - 6,715
   * - ``mkl1_miss_queue``
     - 20,644
     - 3,663
     - 0
     - 3,110
   * - ``mkl1_line_state``
     - 15,529
     - 2,560
     - 0
     - 2,228
   * - ``mkl1_fill_evict``
     - 15,131
     - 3,653
     - 0
     - 2,210
   * - ``mkl1_err_status``
     - 12,759
     - 2,777
     - 0
     - 1,841
   * - ``mkl1_mshr``
     - 11,631
     - 1,582
     - 0
     - 1,591
   * - ``mkl1_pipe_capture``
     - 8,573
     - 904
     - 0
     - 1,210
   * - ``mkl1_prefetch``
     - 7,761
     - 1,494
     - 0
     - 1,208
   * - ``mkl1_thread_ctrl``
     - 9,329
     - 1,438
     - 0
     - 1,189
   * - ``mkl1_pipe_rmw``
     - 7,122
     - 1,517
     - 0
     - 1,157
   * - ``mkl1_reconfig``
     - 6,847
     - 1,316
     - 0
     - 1,007
   * - ``mkl1_snoop_table``
     - 6,900
     - 1,163
     - 0
     - 932
   * - ``mkl1_pipe_s2``
     - 6,788
     - 71
     - 0
     - 747
   * - ``mkl1_atomics``
     - 3,116
     - 344
     - 0
     - 394
   * - ``mkl1_replace``
     - 2,379
     - 448
     - 0
     - 360
   * - ``mkl1_apb_regs``
     - 2,296
     - 199
     - 0
     - 326
   * - ``mkl1_coh_links``
     - 1,764
     - 444
     - 0
     - 275
   * - ``mkl1_pipe_arb``
     - 1,695
     - 11
     - 0
     - 177
   * - ``mkl1_coherence``
     - 544
     - 27
     - 0
     - 68
   * - ``mkl1_top``
     - 552
     - 2
     - 0
     - 34
   * - whole block
     - 324,388
     - 62,459
     - 32
     - 63,580

The tag array is the largest unit by cells because the tags sit in flops.
The pipeline comes next since it holds the way prediction's copy of 8,705
flops, and then the store buffer. About half of its area is its 64 entries
themselves, 7,680 payload flops (line, word, way, data and byte mask) each
with the multiplexer that loads or holds it. Most of the rest is read and
compare logic that works every cycle: the forwarding lookup and byte merge
over the eight entries of the load's thread, the copy of a head entry into
the drain offer register, the ownership lookup offer, the compare of all 64
lines against an ownership grant, and the compares of a store and of an
ownership result against their thread's eight lines. We measured these
parts by synthesizing the unit alone with each part removed in a copy. The
forwarding lookup and the offer copy took about 10% of the unit's area
each, and the three line compares and the lookup offer about 17% together.
