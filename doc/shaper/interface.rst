==========================================
Jarafuel-PIEO shaper interface specification
==========================================

1 Design
========

The Jarafuel-PIEO shaper is a companion block of Jarafuel-PIFO that can be
used alone. It accepts transmit descriptors on an enqueue stream, keeps them
per queue in arrival order in a shared store of 16,384 entries, paces every
queue to its own rate with a burst allowance, and releases descriptors on a
dequeue stream. Among the queues whose head descriptor is eligible at the
current time, the one with the smallest rank is released first.

Every enabled queue that holds a descriptor owns exactly one entry in a PIEO
(push-in, extract-out) list. An entry carries the queue, its generation, the
rank of the head descriptor and the head's eligibility time. An EXTRACT takes
the entry of smallest rank among the entries whose eligibility time is not
after the decision time, so a paced queue is never released early.

The block has one clock (``clk``, 360 MHz) and one active-low asynchronous
reset (``rst_n``). Sizes in this document are those of the shipped build. A
small build with 8 queues, 32 descriptors and 4 sublists of 4 entries exists
for proofs and unit tests. It follows the same rules with its own sizes: the
queue limit of BAD_QUEUE, QDROPPED, QSEL and QUEUE_COUNT is 8, the cap after
initialization and the reset value of FREE_COUNT are 32, and a SCRUB comes
every 64 cycles instead of 256.

2 Ports
=======

The ports of ``jf_shp_top`` are listed in the table below. All signals are
synchronous to the rising edge of ``clk``.

================== ===== ===== =================================================
Signal             Dir   Width Description
================== ===== ===== =================================================
clk                in    1     clock
rst_n              in    1     asynchronous reset, active low
s_enq_tvalid       in    1     enqueue stream valid
s_enq_tready       out   1     enqueue stream ready
s_enq_tdata        in    64    enqueue beat (section 3.1)
m_rsp_tvalid       out   1     response stream valid
m_rsp_tready       in    1     response stream ready
m_rsp_tdata        out   40    response beat (section 3.3)
m_deq_tvalid       out   1     dequeue stream valid
m_deq_tready       in    1     dequeue stream ready
m_deq_tdata        out   64    dequeue beat (section 4.1)
m_deq_tuser        out   32    decision time of the beat (section 4.1)
time_ns            in    48    time in nanoseconds (section 5.1)
s_axil_awvalid     in    1     AXI4-Lite write address valid
s_axil_awready     out   1     AXI4-Lite write address ready
s_axil_awaddr      in    12    write byte address
s_axil_awprot      in    3     ignored
s_axil_wvalid      in    1     write data valid
s_axil_wready      out   1     write data ready
s_axil_wdata       in    32    write data
s_axil_wstrb       in    4     write strobes
s_axil_bvalid      out   1     write response valid
s_axil_bready      in    1     write response ready
s_axil_bresp       out   2     OKAY (0) or SLVERR (2)
s_axil_arvalid     in    1     read address valid
s_axil_arready     out   1     read address ready
s_axil_araddr      in    12    read byte address
s_axil_arprot      in    3     ignored
s_axil_rvalid      out   1     read data valid
s_axil_rready      in    1     read data ready
s_axil_rdata       out   32    read data
s_axil_rresp       out   2     OKAY (0) or SLVERR (2)
================== ===== ===== =================================================

The streams follow AXI4-Stream rules. A transfer takes place in a cycle in
which both valid and ready are high. A valid output, once asserted, stays
asserted with stable data until the transfer. Ready outputs are registered and
never depend combinationally on the matching valid input.

3 Enqueue stream
================

3.1 Beat layout
---------------

An enqueue beat carries one descriptor, with the fields listed below. The
layout is that of the main block, so a harness can drive either block.

=========== ======= ====================================================
Field       Bits    Meaning
=========== ======= ====================================================
queue       13:0    queue number, 0 to 4,095 in use
length      27:14   packet length in bytes, 0 to 16,383
handle      43:28   descriptor handle, returned unchanged
rank        59:44   rank of the descriptor, smaller is served first
reserved    63:60   must be zero
=========== ======= ====================================================

3.2 Handshake and commit
------------------------

``s_enq_tready`` is low during reset and initialization (section 9), when the
response FIFO or the head-arrival FIFO lacks room for every beat already in
flight, and in every cycle whose pipeline slot is taken by a pop (section 6.1)
or by a per-queue register operation (section 8.4). A rejected descriptor
never stalls the stream, so one full or disabled queue never blocks the
others.

A beat accepted in cycle *a* commits in cycle *c* = *a* + 3. The status, the
allocation of a store entry and the head-arrival decision are made at the
commit against the state of that cycle.

3.3 Response
------------

Every accepted beat produces exactly one response beat, in beat order, no
earlier than cycle *a* + 4. Its fields are listed below.

=========== ======= ====================================================
Field       Bits    Meaning
=========== ======= ====================================================
handle      15:0    handle of the beat
queue       29:16   queue field of the beat
status      32:30   status code below
reserved    39:33   zero
=========== ======= ====================================================

The status codes are listed below in the order in which they are checked.
The first code whose condition holds at the commit is returned. Only ACCEPT
stores the descriptor. Every other status drops it, increments the matching
global counter and, when the queue field is below 4,096, increments the
queue's QDROPPED counter. Lowering QUEUE_COUNT below a queue that holds
descriptors leaves them queued and sent as before, and only new beats of that
queue get BAD_QUEUE.

==== ============ ==========================================================
Code Name         Condition
==== ============ ==========================================================
3    BAD_QUEUE    reserved bits not zero, or queue at or above QUEUE_COUNT
4    DISABLED     the queue is disabled or flushing
1    QUEUE_FULL   the occupancy of the queue is at or above its cap (QCAP)
2    STORE_FULL   the store holds no free entry
0    ACCEPT       none of the above
==== ============ ==========================================================

The occupancy counts every descriptor of the queue accepted by an earlier
commit and removes every descriptor sent or discarded by a pop or a disable
that committed earlier. A store entry freed by a pop that commits in cycle
*p* can be allocated from cycle *p* + 3. STORE_FULL is returned only when no
entry is free by that count and none has been returned by the walker of
section 7.

4 Dequeue stream
================

4.1 Beat layout
---------------

Every dequeue beat carries one descriptor, with the fields listed below.

=========== ======= ====================================================
Field       Bits    Meaning
=========== ======= ====================================================
queue       13:0    queue number
length      27:14   length from the enqueue beat
handle      43:28   handle from the enqueue beat
rank        59:44   rank from the enqueue beat
reserved    63:60   zero
=========== ======= ====================================================

``m_deq_tuser`` carries the decision time *t* of the EXTRACT that released
the descriptor (section 6.1). The TX DMA can use it as a launch time, and a
testbench can recompute every eligibility time from it. While ``time_ns``
increases in every cycle, *t* also identifies the select cycle *s*.

Descriptors of one queue leave in the order in which they were accepted.
Descriptors are never lost and never sent twice, except that a disable
discards the descriptors of its queue (section 7).

5 Time and pacing
=================

5.1 Time input
--------------

``time_ns`` must not decrease and must not advance by more than 4,096 ns from
one cycle to the next. Only bits 31:0 are used. All stored times are 32-bit
values compared modulo 2^32: a time *a* is not after a time *b* when
(*b* - *a*) mod 2^32 is below 2^31. No stored time lags ``time_ns`` by 2^30 ns
or more, so the compare never aliases.

5.2 Rate configuration
----------------------

Each queue has the pacing parameters listed below, written through the
per-queue registers of section 8.3.

=========== ====== ==============================================================
Parameter   Bits   Meaning
=========== ====== ==============================================================
gap         24     ns per byte, unsigned with 12 fraction bits, 0 = unpaced
tau         24     burst tolerance in ns
TAT         44     theoretical arrival time in ns, 12 fraction bits, internal
TAT valid   1      internal, cleared by initialization and by the TAT scrub
=========== ====== ==============================================================

5.3 Eligibility time
--------------------

A queue's list entry carries the eligibility time ``elig`` below, whether the
entry is made by a head arrival or by a reinsert.

* With the TAT valid, ``elig`` = (TAT[43:12] - tau) mod 2^32.
* With the TAT invalid, ``elig`` is a value of ``time_ns[31:0]`` sampled
  after the commit of the beat or the pop, so the entry is eligible at once.

5.4 TAT update
--------------

When the pop of a queue's head descriptor of length *L* commits (section
6.1) with decision time *t*, the TAT of the queue is updated as follows, with
all arithmetic modulo 2^44 and ``T = t * 2^12``.

* The base is ``T`` when the TAT is invalid or when (``T`` - TAT) mod 2^44 is
  below 2^43, and the TAT otherwise.
* The new TAT is base + *L* x gap, and the TAT becomes valid.

A stale pop (section 6.3) leaves the TAT unchanged. The gap and tau used are
the values in force at the pop's commit: a write whose B response was
returned before the commit is used, a write accepted after it is not, and
either value may be used in between. A rate written while a queue is
backlogged therefore applies from its next send.

5.5 TAT scrub
-------------

The pacing engine visits every queue in turn and clears the TAT valid bit of
a TAT whose integer part lags ``time_ns[31:0]`` by 2^29 ns or more. A full
visit of all queues takes at most 6,000 cycles. A TAT lagging the time by
2^29 ns or more is therefore equivalent to an invalid one: both make the next
entry of the queue eligible at once and both make the next update start from
*t*.

6 Scheduling order
==================

6.1 Decisions and pops
----------------------

An EXTRACT is selected in a cycle *s*. Its decision time *t* is
``time_ns[31:0]`` sampled in cycle *s* - 1, and it appears on ``m_deq_tuser``
of the resulting beat. The EXTRACT removes the entry of its queue from the
list. The queue manager pops the queue's head descriptor in cycle
*p* = *s* + 6, which is the point that orders the extract against enqueues of
the queue:

* a beat of the queue accepted in cycle *s* + 2 or earlier commits before the
  pop, so the pop sees it, links it behind the head and, if it becomes the new
  head, carries it into the reinsert;
* a beat accepted in cycle *s* + 3 or later commits after the pop. When the
  pop took the last descriptor, such a beat is a head arrival.

No beat is accepted in cycle *s* + 3 when the EXTRACT found an entry,
because the pop takes its slot. The dequeue beat enters the output FIFO at
the end of cycle *p* + 1 and is on the stream from cycle *p* + 2 at the
earliest, and in cycle *p* + 2 exactly when the output FIFO holds no earlier
beat and ``m_deq_tready`` is high.

6.2 Insertions
--------------

An entry is inserted in two cases.

* Head arrival: an accepted beat of an enabled queue that holds no other
  descriptor and owns no entry. The entry carries the beat's rank. Its
  eligibility time uses the tau in force at the commit of the beat, with the
  rule of section 5.4.
* Reinsert: a pop that leaves descriptors in its queue. The entry carries the
  rank of the new head.

Head arrivals enter the list in the order of their commits and reinserts in
the order of their pops. The order between a head arrival and a reinsert is
not specified beyond the windows below.

Insertions and extracts take effect in one order inside the list. The first
cycle in which an entry may be visible to an EXTRACT and the cycle from which
it certainly is are listed below, for a beat accepted in cycle *a* and for a
decision selected in cycle *s*.

============== ======================= ==========================
Entry          Never visible before    Certainly visible from
============== ======================= ==========================
head arrival   *a* + 13                *a* + 1,275
reinsert       *s* + 16                *s* + 144
============== ======================= ==========================

The upper bounds cover the longest wait of an INSERT behind full
head-arrival and reinsert FIFOs while the block holds the rates of section
6.4. In the small build a head arrival is certainly visible from *a* + 2,535,
because a SCRUB is due every 64 cycles there. An idle block inserts at the
lower bound.

6.3 Extract rule and eligibility lag
------------------------------------

An EXTRACT takes the entry of smallest rank among the visible entries whose
eligibility time is not after its decision time *t*. Ranks are unsigned 16-bit
values. Among equal ranks the entry inserted first is taken. An EXTRACT never
takes an entry whose eligibility time is after *t*, and it is not selected
while no entry is eligible except as an empty EXTRACT, which has no effect.

The list learns that an entry has become eligible with a lag. An entry whose
eligibility time is not after ``time_ns[31:0]`` of cycle *T* is certainly
eligible for every EXTRACT selected in cycle *T* + 7 or later, and an entry
that is eligible by that rule and certainly visible is never passed over for
one of larger rank.

An entry whose generation differs from its queue's current generation at the
pop is stale. The pop drops it: no beat is sent, the TAT is not changed, no
descriptor is removed and CNT_STALE counts it.

6.4 Rates
---------

The list performs at most one operation every 4 cycles. A descriptor costs
two operations (its EXTRACT and the INSERT that made its queue's entry), and
INSERTs and EXTRACTs alternate while both wait. At most 8 EXTRACTs await
their reinsert at a time, and while 8 do, the next EXTRACT must follow a
reinsert. A head-arrival INSERT or a SCRUB then puts two operations between
two EXTRACTs, which is allowed only after three EXTRACTs that each followed
one operation. Head arrivals and reinserts otherwise alternate while both
wait. One operation in every 256 cycles is a SCRUB of the list, on a fixed
grid. It is taken in a slot that no INSERT or EXTRACT needs, in the first
pair of operations allowed while 8 EXTRACTs await their reinsert or, when
neither comes within 32 cycles, as the first operation after an EXTRACT once
the rule above allows, and at most 44 cycles after its grid point. While
eligible entries wait, PAUSE is clear and the output FIFO has room, the block
therefore makes at least one decision every 9 cycles over every window of 256
cycles, and two decisions are at most 12 cycles apart with at most two
operations between them. When one of the two is a SCRUB, it is the first. A lone backlogged unpaced queue is sent at most 16 cycles
after its previous send, and on an idle block the dequeue beat of an unpaced
queue is on the stream at most 24 cycles after its enqueue beat. These
figures hold in both builds.

7 Flush and re-enable
=====================

A queue is disabled by writing 0 to QCTRL.ENABLE (section 8.3) while it is
enabled. The disable takes a pipeline slot and commits in a cycle *d* like a
beat. At the commit:

* the queue's generation is incremented modulo 4 and the queue becomes
  disabled, so beats that commit after *d* get DISABLED;
* every descriptor of the queue counted at *d* is discarded. None of them is
  ever sent. QDROPPED of the queue increases by their number, and a walker
  returns them to the store, at least three entries every four cycles from
  cycle *d* + 4 or from the end of the walk of an earlier disable, whichever
  is later, with CNT_FLUSHED counting each;
* the queue's entry, if any, is stale from then on. It is removed by the list
  or dropped if an EXTRACT takes it, and a reinsert of the old generation is
  dropped before it enters the list.

The queue is flushing (QCTRL.FLUSHING) from *d* until its walk is done and,
when it held descriptors at *d*, until a full pass of the SCRUB operation
begun after *d* has found no entry of its old generation in the list. This
takes at most the walk plus 48 cycles, and two passes of the SCRUB operation
more when the queue held descriptors at *d*. A pass visits the 128 rows one SCRUB at a time, 256 cycles apart, and visits a
row once more for each further flushed entry it holds, so two passes take at
most 2 x (128 + 7) x 256 cycles (2 x (4 + 7) x 64 in the small build). At most
8 queues flush at a time. A disable that finds 8 queues flushing waits, and
its write response is returned when it commits.

Writing 1 to QCTRL.ENABLE enables a disabled queue at the commit of the
write. While the queue is flushing the enable is held (QCTRL.PENDING reads 1)
and takes effect when the flush ends. Writing 0 while an enable is held
cancels it. Writing the value that the queue already has changes nothing.

8 Registers
===========

8.1 Access
----------

Registers are 32 bits wide and aligned. Byte strobes are ignored: every write
replaces the whole register. A read or write of an offset not listed,
including one with address bits 1:0 not zero, returns SLVERR and has no
effect, as does a per-queue access while QSEL is at or above 4,096. A write to
a read-only register returns OKAY and has no effect. Bits outside a field are
ignored on write and read as zero. One access is handled at a time over both
channels, and reads and writes take turns when both wait. A write takes effect
after its W handshake and before its B response, and a per-queue access takes
the cycles its unit needs, with its response returned when it is done. The
exceptions are PAUSE, which can still let an EXTRACT be selected up to 8
cycles after the B response of the write that sets it, and QGAP and QTAU
(section 5.4).

8.2 Global registers
--------------------

The global registers are listed below. Counters are 32 bits, wrap at 2^32,
and are cleared by reset.

======= ================ ==== ======= ==================================================
Offset  Name             Type Reset   Content
======= ================ ==== ======= ==================================================
0x000   ID               RO   -       0x4A530001: "JS", major version 0, minor 1
0x004   STATUS           RO   0       bit 0 INIT_DONE, bit 1 FLUSHING (a queue is
                                      flushing), bit 2 FLUSH_FULL (8 queues flushing)
0x008   CONTROL          RW   0       bit 0 PAUSE: while set, no EXTRACT is selected
0x00C   QUEUE_COUNT      RW   4096    queues in use, bits 12:0, values above 4,096
                                      read back as 4,096
0x010   LIST_COUNT       RO   0       entries in the PIEO list
0x014   FREE_COUNT       RO   16384   free store entries
0x018   FLUSH_STATUS     RO   0       bits 7:0, one bit per flush slot in use
0x040   CNT_ACCEPTED     RO   0       ACCEPT responses
0x044   CNT_QFULL        RO   0       QUEUE_FULL responses
0x048   CNT_SFULL        RO   0       STORE_FULL responses
0x04C   CNT_BADQ         RO   0       BAD_QUEUE responses
0x050   CNT_DISABLED     RO   0       DISABLED responses
0x054   CNT_SENT         RO   0       descriptors sent (pops that were not stale)
0x058   CNT_STALE        RO   0       stale entries dropped by a pop or before an INSERT
0x05C   CNT_SCRUBBED     RO   0       flushed entries removed from the list
0x060   CNT_FLUSHED      RO   0       descriptors returned by the walker
======= ================ ==== ======= ==================================================

8.3 Per-queue registers
-----------------------

Per-queue registers act on the queue held in QSEL. They are listed below.
After initialization every queue is disabled, with cap 16,384, gap 0 and
tau 0.

======= ========= ==== ==================================================
Offset  Name      Type Content
======= ========= ==== ==================================================
0x080   QSEL      RW   selected queue, bits 13:0, reset 0
0x084   QCTRL     RW   bit 0 ENABLE, bit 1 PENDING (RO), bit 2 FLUSHING (RO)
0x088   QGAP      RW   gap, bits 23:0
0x08C   QTAU      RW   tau, bits 23:0
0x090   QCAP      RW   occupancy cap, bits 14:0, a value above 16,384
                       reads back as written and limits nothing
0x094   QDEPTH    RO   occupancy of the queue
0x098   QSENT     RO   descriptors of the queue sent
0x09C   QDROPPED  RO   descriptors of the queue rejected or discarded
======= ========= ==== ==================================================

8.4 Per-queue access and concurrent traffic
-------------------------------------------

An access to QCTRL, QCAP or QDEPTH takes one slot of the enqueue pipeline and
commits in that slot like a beat, so it is ordered exactly against beats and
pops: a beat committed before the slot sees the old value, a later one the
new. An access to QGAP or QTAU is ordered against the pacing engine's work as
section 5.4 states. QSENT, QDROPPED and the CNT counters return a count that
includes every event committed before the read was accepted and none
committed after its response. FREE_COUNT and LIST_COUNT return a value that
the block held at some cycle from 8 cycles before the read was accepted to
8 cycles after its response.

9 Initialization and reset
==========================

``rst_n`` resets the whole block, which has one clock domain. While
``rst_n`` is low and until STATUS.INIT_DONE is set, every ready and valid
output is low, so no port accepts a transfer. After ``rst_n`` rises, an
initialization sweep writes the per-queue tables, one queue per cycle, and
INIT_DONE is set within 4,200 cycles. Memories are not reset and nothing
depends on their contents before the sweep.

After initialization the block holds no descriptor, the list is empty, every
queue is disabled with the values of section 8.3, every TAT is invalid,
QUEUE_COUNT is 4,096, CONTROL and every counter are zero. A reset in
mid-traffic discards every descriptor, response and register access in
flight. An access presented in the first cycle after reset ends waits until
INIT_DONE and is then served normally.
