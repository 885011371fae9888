==========================================
Jarafuel-PIFO interface specification
==========================================

1 Design
========

Jarafuel-PIFO is a rank-ordered transmit scheduler for 16,384 queues. It
accepts transmit descriptors on an enqueue stream, keeps them per queue in
arrival order in a shared store of 32,768 entries, and releases them on a
dequeue stream in the order of a rank key. Every enabled queue that holds at
least one descriptor owns exactly one entry in a 4-way, 7-level pipelined PIFO
tree of 21,844 entries. A pop takes the entry with the smallest key, sends the
head descriptor of that queue, and puts the queue back into the tree with the
key of its next descriptor in the same operation.

Keys come from one of five run-time policies (host rank, strict priority,
weighted fair queueing, earliest deadline first and shortest remaining
processing time). The block has one clock (``clk``, 360 MHz) and one
active-low asynchronous reset (``rst_n``). It orders descriptors only and
never sees packet bytes.

Sizes in this document are those of the shipped build. A small build with 8
queues, 32 descriptors and a 2-way, 3-level tree of 14 entries exists for
proofs and unit tests. It follows the same rules with its own sizes: the
queue limit of BAD_QUEUE, QSEL and QUEUE_COUNT is 8, FREE_COUNT resets to 32,
and the stale-entry limit of section 9 is 6.

Every rule in this document is stated at the ports, or at the two observation
interfaces of section 13, so that a testbench can predict every output.

2 Ports
=======

The ports of ``jf_pifo_top`` are listed in the table below. All signals are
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
mac_credit_valid   in    1     credit return strobe
mac_credit_count   in    8     credits returned, in 64-byte units
time_ns            in    48    free-running time in nanoseconds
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
asserted with stable data until the transfer. Ready outputs may change in any
cycle and never depend combinationally on the matching valid input.

3 Enqueue stream
================

3.1 Beat layout
---------------

An enqueue beat carries one descriptor. Its fields are listed below.

=========== ======= ====================================================
Field       Bits    Meaning
=========== ======= ====================================================
queue       13:0    queue number
length      27:14   packet length in bytes, 0 to 16,383
handle      43:28   descriptor handle, returned unchanged
host rank   59:44   rank used by the host policy
reserved    63:60   must be zero
=========== ======= ====================================================

The cost of a descriptor in credits and in SRPT backlog is its length in
64-byte units, ``units = (length + 63) >> 6``, from 0 to 256.

3.2 Handshake
-------------

``s_enq_tready`` is a function of registered state. It is low during reset
and initialization (section 11), when the response FIFO or the push FIFO
lacks room for every beat already in the pipeline, and for one cycle each time
a per-queue register access or a deferred enable takes an enqueue slot
(section 10.4). A rejected descriptor never stalls the stream, so one full or
disabled queue never blocks the others.

A beat accepted in cycle *a* commits in cycle *c* = *a* + 5. All checks,
the rank and the head-arrival decision of section 8.1 refer to the commit
cycle.

3.3 Response
------------

Every accepted beat produces exactly one response beat, in beat order. Its
fields are listed below.

=========== ======= ====================================================
Field       Bits    Meaning
=========== ======= ====================================================
handle      15:0    handle of the beat
queue       29:16   queue field of the beat
status      32:30   status code below
reserved    39:33   zero
=========== ======= ====================================================

The status codes are listed below in the order in which they are checked. The
first code whose condition holds at the commit is returned. Only ACCEPT stores
the descriptor. Every other status drops it and increments the drop counter of
the queue when the queue number addresses one of the block's queues. Lowering
QUEUE_COUNT below a queue that holds descriptors leaves them queued and sent
as before, and only new beats of that queue get BAD_QUEUE.

==== ============ ==========================================================
Code Name         Condition
==== ============ ==========================================================
3    BAD_QUEUE    reserved bits not zero, or queue at or above QUEUE_COUNT
4    DISABLED     the queue is disabled, or CONTROL.DRAIN is set
1    QUEUE_FULL   the occupancy of the queue is at or above its cap
2    STORE_FULL   the store holds no free entry
0    ACCEPT       none of the above
==== ============ ==========================================================

The occupancy used by the cap check counts every descriptor of the queue
accepted before cycle *c* and removes every descriptor popped by a pop decided
before cycle *c* (section 8.1). An entry becomes free for allocation at most
4 cycles after its pop decision or after the walker returns it, and
STORE_FULL is returned only when no entry is free by that count. Which free
entry a descriptor receives is not specified.

4 Dequeue stream and credits
============================

4.1 Beat layout
---------------

Each popped descriptor leaves on the dequeue stream as one beat. Its fields
are listed below.

=========== ======= ====================================================
Field       Bits    Meaning
=========== ======= ====================================================
queue       13:0    queue number
length      27:14   length in bytes
handle      43:28   handle
key         59:44   tree key of the entry that the pop took
reserved    63:60   zero
=========== ======= ====================================================

The output FIFO holds 8 beats. Dequeue beats leave in pop order.

4.2 Credits
-----------

The block keeps a signed credit balance in 64-byte units. At reset it is
loaded with CREDIT_LIMIT (1,024 by default). In every cycle with
``mac_credit_valid`` high, ``mac_credit_count`` is added, and the sum is
capped at CREDIT_LIMIT. A pop is granted only while the balance is above zero
and the output FIFO has room for every pop in flight. The cost of a popped
descriptor, its units, is debited at most 2 cycles after the pop decision.
Because the debit trails the grant, the balance can fall below zero, and it
never falls below -768. A stale pop (section 9) sends nothing and debits
nothing. A write to CREDIT_LIMIT sets both the limit and the balance, and
should be made while the block is drained. In a cycle with a return and a
debit, the cap applies to the balance plus the return, before the debit.

5 Scheduling
============

5.1 Keys and comparison
-----------------------

A tree key is 16 bits. Outside SP, keys are compared modulo 2^16: *a* is
smaller than *b* when *a* - *b*, taken as a signed 16-bit value, is negative.
Under SP a key is {class (15:13), round (12:0)}. Keys are ordered by class
first and then by round modulo 2^13, so *a* is smaller than *b* when its
class is lower, or when the classes are equal and *a*.round - *b*.round,
taken as a signed 13-bit value, is negative. Class 0 is served first.

The block also keeps a 32-bit wide rank for every stored descriptor, so that
a deep queue never wraps. Wide ranks are compared modulo 2^32 in the same way,
and SP wide ranks are {class (31:29), round (28:0)} with rounds compared
modulo 2^29. The tree key is the low 16 bits of the wide rank after the clamp
(section 7), or {class, round[12:0]} under SP.

5.2 Operations
--------------

The tree accepts at most one operation per cycle. A PUSH inserts an entry. A
POP removes the entry with the smallest key. A REPLACE removes the entry with
the smallest key and inserts another in the same cycle.

An entry inserted in cycle *t* is young during cycle *t* + 1 and visible from
cycle *t* + 2. A POP or REPLACE in cycle *t* takes an entry whose key is the
smallest among the entries visible in cycle *t*. The order among equal keys is
free. Every pop therefore returns the minimum key among visible entries, and
the testbench checks exactly that.

5.3 What a pop does
-------------------

A pop takes entry *e* of queue *q*. The outcome depends on the generation of
*e* and on the occupancy of *q*, as listed below.

====================================== ============== ======================
Case                                   Tree operation Output
====================================== ============== ======================
generation of *e* is not current       POP            nothing (stale pop)
*q* holds one descriptor               POP            head descriptor
*q* holds more                         REPLACE        head descriptor
====================================== ============== ======================

The replacement of a REPLACE is the next descriptor of *q* with its own key.
When a pop removes the last descriptor of its queue, or is stale, and a head
arrival is waiting, the pop is issued as a REPLACE that inserts the waiting
head arrival instead. A head arrival (section 8.1) is otherwise inserted by a
PUSH. A head arrival committed in cycle *c* waits from cycle *c* + 2, the
cycle after it enters the push FIFO. When pushes and pops both wait they take
turns, so no two pops in a row pass a waiting head arrival.

6 Rank policies
===============

The policy is a global register (POLICY) and applies to every queue. Let *a*
be the acceptance cycle and *c* = *a* + 5 the commit cycle of a beat of queue
*q*, and let ``head_pre`` be true when *q* holds no descriptor counting
descriptors accepted before cycle *c* and pops decided before cycle *c*. The
wide rank *w* of the beat is computed as follows. ``base`` is the global window
base and ``rb[k]`` the round base of SP class *k*, both the values in force
during cycle *c* - 1 (section 7.2). Additions are modulo 2^32, or 2^29 for SP
rounds.

====== =========================================================================
Policy Wide rank of the beat
====== =========================================================================
HOST   ref + sext32(host_rank - ref[15:0])
SP     class *k* of *q*, round = rb[k] + 1 when head_pre, else max(rb[k], last_round[q]) + 1
WFQ    start + ((length x cost[q]) >> WFQ_SHIFT), start = base when head_pre, else max(base, last_finish[q])
EDF    time_ns(*a*)[37:6] + budget[q]
SRPT   units of the beat
====== =========================================================================

Under HOST, ``ref`` is ``base`` unless the global window is empty in force
during cycle *c* - 1 (section 7.2). It is then the wide rank of the oldest head
arrival (section 8.1) committed before cycle *c* that has not entered the tree
before cycle *c* - 1, under any policy, or ``base`` when there is none. That
head arrival is the one that opens the window, so the beats committed before
it reaches the window are unwrapped in its frame rather than in the frame of
the last entry before the tree emptied. The base in force during *c* - 1 does
not take in the pops of cycles *c* - 3 to *c* - 1, so a beat can still be
unwrapped against a minimum popped in those cycles.

Under SP the wide rank is {*k*, round}, and ``last_round[q]`` is set to round at
the commit of every accepted beat. Under WFQ ``last_finish[q]`` is set to *w* at
the commit of every accepted beat. The product in WFQ is 30 bits and the
shift is 0 to 15. The per-queue fields (class, cost, budget) are the values
in force at the commit, counting every per-queue register write committed
earlier (section 10.4).

Under SRPT the key of an entry is computed when it enters the tree. A head
arrival enters with the units of its descriptor. The replacement of a REPLACE
decided in cycle *t* enters with the backlog of the queue after that pop, in
64-byte units, counting descriptors committed with ACCEPT before cycle *t*
and saturated at 32,767.

Queues of one SP class with equal rounds tie, so backlogged queues of one
class take turns.

7 Key window
============

7.1 Window registers
--------------------

Every key entering the tree is clamped into a window, so that all live keys
stay within 2^15 - 1 of each other outside SP, and every live round of an SP
class within 2^12 - 1 of the others of its class. The window is kept in
registers that take in the tree one cycle late. Outside SP these are two
32-bit registers, ``base`` and ``high``. Under SP each class *k* has a live
count ``n[k]``, a round base ``rb[k]`` and a round high ``rh[k]`` (29 bits).

Let ``empty(t)`` be true when the tree holds no entry at the start of cycle
*t*, and ``root(t)`` be the smallest key among all entries, young ones
included, at the start of cycle *t*. Define ``unwrap(k) = base + sext32(k -
base[15:0])``. Let *w'* be the clamped wide rank of an entry that entered the
tree in cycle *t* - 1. At the end of every cycle *t*, the registers outside
SP are updated as follows, where ``base`` on the right is the value during
cycle *t*.

* If an entry entered in *t* - 1 and ``empty(t - 1)``, both ``base`` and
  ``high`` become *w'*.
* If an entry entered in *t* - 1 otherwise, ``high`` becomes max(high, *w'*)
  and ``base`` becomes min(unwrap(root(t - 1)), *w'*).
* If no entry entered in *t* - 1 and the tree was not empty at the start of
  *t* - 1, ``base`` becomes unwrap(root(t - 1)).
* Otherwise both hold.

The SP registers are updated at the end of cycle *t* from the op of cycle
*t* - 1 as follows.

* An entering entry of class *k* with clamped round *r'* sets ``rb[k]`` and
  ``rh[k]`` to *r'* when ``n[k]`` is zero, and otherwise lowers ``rb[k]`` to
  *r'* and raises ``rh[k]`` to *r'* where that moves them.
* A POP or REPLACE that took an entry of class *j* with round *p* sets
  ``rb[j]`` to the unwrapped *p*, ``rb[j] + sext29(p - rb[j][12:0])`` with
  the difference taken as a signed 13-bit value. When the root head was
  young in *t* - 1, the pop skipped it, and it is of class *j* with a round
  *y* below *p*, ``rb[j]`` is set to the unwrapped *y* instead.
* When both apply to one class (a REPLACE of the same class), ``rb`` becomes
  the lower of *r'* and the value that the pop sets.
* ``n[k]`` counts the entries of class *k* in the tree at the start of cycle
  *t*, so during cycle *t* it counts the tree as it stood at the start of *t*
  - 1.

Rounds are compared modulo 2^29 as in section 5.1, and min and max follow the
comparisons of section 5.1 for wide ranks. The policy that decides which set
of registers follows an op is the one in force in the cycle of the op. All
registers reset to zero. The set of the other policy holds.

7.2 Window in force
-------------------

The window in force during cycle *t* is formed from the registers and the
entry of cycle *t* - 1, which the registers take in only at the end of *t*.
Outside SP, with *w'* the clamped wide rank of that entry:

* if no entry entered in *t* - 1, ``base_f = base`` and ``high_f = high``,
  and the global window is empty in force when ``empty(t - 1)``;
* if it entered and ``empty(t - 1)``, ``base_f = high_f = w'``;
* otherwise ``base_f = min(base, w')`` and ``high_f = max(high, w')``.

Under SP, for class *k*, with *r'* the clamped round of an entry of class *c*
that entered in *t* - 1:

* class *k* is empty in force when ``n[k]`` is zero and no entry of class *k*
  entered in *t* - 1;
* for *k* = *c* and ``n[k]`` zero, ``rb_f[k] = rh_f[k] = r'``;
* for *k* = *c* otherwise, ``rb_f[k] = min(rb[k], r')`` and ``rh_f[k] =
  max(rh[k], r')``;
* for every other class, ``rb_f[k] = rb[k]`` and ``rh_f[k] = rh[k]``.

The window in force does not take in the pop of cycle *t* - 1. ``base_f``
and ``rb_f`` can therefore stand below the smallest live key, which lowers the
ceiling of the clamp for one cycle more than the tree alone would. For the
same reason a class whose last entry was popped in *t* - 1 is not empty in
force during *t*, and a key of that class entering in *t* is clamped against
the rounds of the popped entries.

7.3 Clamp
---------

An entry with wide rank *w* that enters the tree in cycle *t* is clamped
against the window in force during *t* as follows.

* Outside SP, if ``empty(t)``, *w* is not clamped. Otherwise, with ``lo =
  high_f - 32767`` and ``hi = base_f + 32767``, a *w* below ``lo`` becomes
  ``lo``, and otherwise a *w* above ``hi`` becomes ``hi``.
* Under SP, an entry of class *k* with wide round *r* is not clamped when
  class *k* is empty in force. Otherwise an *r* below ``rh_f[k] - 4095``
  becomes that value, and otherwise an *r* above ``rb_f[k] + 4095`` becomes
  that value.

Every entering wide rank that lies below ``lo`` or above ``hi`` (or whose
round lies outside the class limits) increments CNT_CLAMPS once, even where
its 16-bit key is unchanged. The saturation of an SRPT key (section 6) is not
a clamp and is not counted. WINDOW_BASE reads ``root`` (section 10).

Because keys only enter inside the window in force and pops remove the
smallest, every live key lies between ``base_f`` and ``high_f`` in every
cycle, and ``high_f - base_f`` never exceeds 32,767. Under SP the same holds
per class with 4,095.

8 Ordering of concurrent requests
=================================

8.1 Enqueue and pop of one queue
--------------------------------

A pop decided in cycle *t* sees every descriptor whose beat committed before
cycle *t*. A beat committed in cycle *c* is ordered after every pop decided in
cycle *c* or earlier. If its queue holds no descriptor after those pops, the
beat is a head arrival and its queue is pushed into the tree. Otherwise the
descriptor is linked behind the tail of its queue. An enqueue that meets the
pop of the last descriptor of its queue in its commit cycle is therefore a
head arrival, and the queue is never left backlogged without an entry. A head
arrival enters the push FIFO in cycle *c* + 1.

8.2 Disable against enqueue and pop
-----------------------------------

A disable is a write of QCTRL.ENABLE from 1 to 0 and travels the enqueue
pipeline like a beat (section 10.4), so beats accepted before it are stored
and counted, and beats accepted after it get DISABLED. It commits in cycle
*c*. Pops of the queue decided before *c* are live. Pops of the queue decided
in cycle *c* or later find the entry stale (section 9).

8.3 Register access against traffic
-----------------------------------

A per-queue register access commits in the enqueue pipeline at its own
position among the beats. A global register write takes effect no later than
the first cycle in which its write response is valid, so the order with beats
in flight at that time is free.
Counter reads return a value that the counter held between the read request
and the read response.

8.4 Walker against allocation
-----------------------------

The walker returns entries to a free list of its own, which allocation also
draws from, so it never waits for a pop and never delays an enqueue. Which
free entry an enqueue receives is not specified.

8.5 Equal keys
--------------

The order among entries with equal keys is free.

8.6 Credit return against debit
-------------------------------

A credit return and a debit in one cycle are both applied.

9 Flush and reclaim
===================

Disabling a queue that holds descriptors bumps its 2-bit generation, counts
those descriptors (the snapshot), and hands the whole list to the walker at
once. The enqueue count of the queue is made equal to its dequeue count, so
the queue reads as empty from the commit on. Disabling an empty queue changes
no generation. The walker returns the listed entries to the store at one per
cycle and, when the list is done, adds the snapshot to the drop counter of the
queue and to CNT_FLUSHED.

The tree entry of the queue carries the old generation and stays until a pop
finds it. That pop is stale. It sends nothing, debits nothing and increments
CNT_STALE. Stale entries leave the tree in key order, not in the order they
were made, so the block tracks for every generation of a queue whether an
entry of that generation is stale in the tree. A queue can have stale entries
of up to 3 generations at once.

A re-enable (QCTRL.ENABLE written from 0 to 1) is handled as follows.

* While the walk of the queue is pending, the enable is held. The write
  completes at once, QCTRL.PENDING reads 1, and the enable takes effect when
  the walk ends. Writing ENABLE as 0 cancels a held enable.
* When the generation that the next disable of the queue would move to
  (the current generation plus one, modulo 4) still has a stale entry in the
  tree, or when the block holds 5,460 or more stale entries in all, the enable
  is refused. ERROR.ENABLE is set and the queue stays disabled. A held enable
  is tested in the same way when the walk ends.
* Otherwise the queue is enabled at the commit of the write.

10 Registers
============

10.1 Access rules
-----------------

Registers are 32 bits wide at 4-byte aligned offsets, and an offset whose
bits 1:0 are not zero is unmapped. Read and write channels are served one
transaction at a time each, with address and data in either order. A write with
a strobe other than 4'b1111, or to an unmapped offset, is ignored and answered
with SLVERR. A read of an unmapped offset returns zero with SLVERR. A write to
a read-only register is ignored and answered with OKAY. Bits outside a field
are ignored on write and read as zero. Per-queue registers are reached through
QSEL, which holds all 32 bits written. When QSEL is 16,384 or more, a per-queue
access is answered with SLVERR, and a read of it returns zero. Every other
access, a refused POLICY write or enable included, is answered with OKAY.

10.2 Global registers
---------------------

The global registers are listed below with their reset values.

====== ============= ==== ============ ===============================================
Offset Name          Type Reset        Content
====== ============= ==== ============ ===============================================
0x000  ID            RO   0x4A460101   31:16 0x4A46, 15:8 major, 7:0 minor version
0x004  STATUS        RO   0            bit 0 INIT_DONE, bit 1 DRAINED, bit 2 DRAIN_REQ
0x008  CONTROL       RW   0            bit 0 DRAIN
0x00C  POLICY        RW   0            2:0 policy: HOST 0, SP 1, WFQ 2, EDF 3, SRPT 4
0x010  QUEUE_COUNT   RW   16384        14:0 number of queues in use
0x014  CREDIT_LIMIT  RW   1024         19:0 credit limit, 1 to 524,287, section 4.2
0x018  CREDIT_BAL    RO   1024         19:0 credit balance, two's complement
0x01C  WFQ_SHIFT     RW   0            3:0 shift of the WFQ product
0x020  WINDOW_BASE   RO   0            15:0 smallest key in the tree (0 when empty), bit 16 not empty
0x024  ERROR         W1C  0            bit 0 POLICY write refused, bit 1 ENABLE refused
0x028  FREE_COUNT    RO   32768        15:0 free entries in the store
0x02C  TREE_COUNT    RO   0            15:0 entries in the tree
0x040  CNT_ACCEPTED  RO   0            beats answered ACCEPT
0x044  CNT_QFULL     RO   0            beats answered QUEUE_FULL
0x048  CNT_SFULL     RO   0            beats answered STORE_FULL
0x04C  CNT_BADQ      RO   0            beats answered BAD_QUEUE
0x050  CNT_DISABLED  RO   0            beats answered DISABLED
0x054  CNT_POPS      RO   0            live pops (descriptors popped for the dequeue stream)
0x058  CNT_STALE     RO   0            stale pops
0x05C  CNT_CLAMPS    RO   0            entering ranks clamped (section 7.3)
0x060  CNT_FLUSHED   RO   0            descriptors discarded by flushes
0x080  QSEL          RW   0            31:0 queue selected for 0x084 to 0x09C
====== ============= ==== ============ ===============================================

ID identifies the block by the ASCII characters JF (0x4A46) in its upper half
and gives the version in its lower half, so this release reads 0x0101 there
(version 1.1). The counters are 32 bits and wrap. Status values (STATUS,
CREDIT_BAL, WINDOW_BASE, FREE_COUNT, TREE_COUNT) and counters return a value
that they held at some cycle between the read address handshake and the read
response. QUEUE_COUNT resets to, and is capped at, the number of queues of the
build (16,384). Pop counters count at the pop decision, before the descriptor
reaches the output FIFO. A POLICY write is accepted only while STATUS.DRAINED
is 1. Otherwise it is ignored and sets ERROR.POLICY. Values outside the five
policies are ignored in the same way. When a refusal and a write of one to its
ERROR bit fall in the same cycle, the bit stays set.

10.3 Per-queue registers
------------------------

The per-queue registers act on the queue in QSEL and are listed below. Their
reset values are loaded by the initialization sweep.

====== ========== ==== ======= =====================================================
Offset Name       Type Reset   Content
====== ========== ==== ======= =====================================================
0x084  QCTRL      RW   0x001   bit 0 ENABLE, bit 1 PENDING (RO), bit 2 FLUSHING (RO),
                               5:4 number of generations with a stale entry (RO),
                               10:8 SP class
0x088  QCOST      RW   1       15:0 WFQ cost (inverse weight)
0x08C  QBUDGET    RW   0       15:0 EDF budget in 64 ns ticks
0x090  QCAP       RW   0xFFFF  15:0 occupancy cap in descriptors
0x094  QDEPTH     RO   0       15:0 occupancy
0x098  QDROPS     RO   0       dropped and flushed descriptors of the queue
0x09C  QPOPS      RO   0       live pops of the queue
====== ========== ==== ======= =====================================================

ENABLE reads the enable in force. PENDING is set while an enable is held.
FLUSHING is set while the walk of the queue is pending.

10.4 Per-queue access timing
----------------------------

A read of QCTRL, QCOST, QBUDGET, QCAP or QDEPTH, or a write of one of the
first four, takes one enqueue slot. ``s_enq_tready`` is low for one cycle and
the access travels the enqueue pipeline in that slot, reading in the same
stage as a beat and writing at the commit. Its response follows its commit
within 4 cycles, so its latency is bounded under full traffic. A per-queue
read and a per-queue write in flight together take their slots one after the
other, in either order. A deferred enable takes an enqueue slot in the same
way. QDROPS and QPOPS are read from a copy of the counters and take no slot. A
counter read includes every event that occurred before its read address
handshake.

10.5 Drain and policy change
----------------------------

While CONTROL.DRAIN is 1, every beat gets DISABLED and pops go on.
STATUS.DRAIN_REQ reads DRAIN. STATUS.DRAINED reads 1 when DRAIN is set and the
store, the tree, the walker, the push FIFO, the output FIFO, the enqueue
pipeline and the response FIFO are empty. Responses held back by
``m_rsp_tready`` therefore keep DRAINED at 0. A policy change is made by
setting DRAIN, waiting for DRAINED, writing POLICY and clearing DRAIN. Because
the tree is empty at the change, the window of section 7 restarts from the
first new key.

11 Reset and initialization
===========================

``rst_n`` resets every control register of the block asynchronously. Memories
and data registers are not reset. After ``rst_n`` rises, an initialization
sweep loads every per-queue table with its reset value at one queue per cycle,
which takes 16,384 cycles plus a few. Until the sweep ends, ``s_enq_tready``,
``m_rsp_tvalid``, ``m_deq_tvalid``, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid`` and ``s_axil_rvalid`` stay low and credit
returns are ignored. When it ends, ``s_enq_tready`` and the three AXI4-Lite
ready signals rise in the same cycle, a transfer waiting on any of them is
taken in that cycle, and STATUS.INIT_DONE reads 1 from then on.

The block has one clock domain, so a reset always resets all of it. Every
descriptor queued or in flight is lost, the credit balance returns to its reset
value, and no response or dequeue beat is produced for descriptors accepted
before the reset. The reset defaults schedule every queue with host rank and
no register write.

A beat that committed before the reset but whose response was not given
still had one outcome, decided at its commit by the rules of section 3.3,
and everything that the block shows before the reset agrees with it. Where
those rules allow both STORE_FULL and ACCEPT, an accepted descriptor counts
in the occupancy, the free entries and the counters, can become a head
arrival and can be popped and sent, while a dropped one does none of these
and counts as a drop. A beat accepted but not committed before the reset has
no outcome.

12 Performance
==============

The block targets the figures below. Measured values are reported in the
README with the make target and the commit that measured them.

=========================================== ===================================
Figure                                      Target
=========================================== ===================================
pops per cycle, 4 or more backlogged queues 1
pops per cycle, every beat a new queue      0.5 or more
lone backlogged queue                       one pop every 3 cycles or better
enqueue to dequeue, idle port               16 cycles or fewer
=========================================== ===================================

Latency is counted from the cycle in which the beat is accepted to the first
cycle in which its dequeue beat is valid, with ``m_deq_tready`` high, the tree
empty and credits available.

13 Observation interfaces
=========================

Two internal interfaces are documented for verification so that a testbench
can order its reference model exactly. They are read by bound monitors and
are not ports of the block.

13.1 Tree operations
--------------------

The operation interface of ``jf_tree`` carries every tree operation. An
operation is issued in a cycle in which ``tree_op_valid`` and
``tree_op_ready`` are both high. Its signals are listed below.

==================== ===== ========================================================
Signal               Width Meaning
==================== ===== ========================================================
tree_op_valid        1     an operation is offered
tree_op_ready        1     the tree accepts an operation in this cycle
tree_op_kind         2     PUSH 1, POP 2, REPLACE 3
tree_op_entry        47    inserted entry {key 46:31, queue 30:17, generation 16:15,
                           index 14:0}
tree_op_clamp        2     clamp outcome of the inserted key: none 0, low 1, high 2
tree_op_push_key     16    key of the waiting head arrival before the clamp
tree_op_push_clamp   2     clamp outcome of that key
tree_op_refill       1     a POP or REPLACE inserts the next descriptor of the popped
                           queue, not the waiting head arrival
tree_op_refill_key   16    key of that next descriptor before the clamp
tree_op_refill_clamp 2     clamp outcome of that key, except under SRPT, where it is
                           high when the backlog exceeds 32,767 and none otherwise
tree_pop_entry       47    entry that a POP or REPLACE issued in this cycle takes
==================== ===== ========================================================

The key in ``tree_op_entry`` is the key after the clamp, and ``tree_op_clamp``
is the outcome of that key. The two raw keys and their outcomes feed the
compares along the tree's paths, and a PUSH always inserts the waiting head
arrival. Under SRPT the refill key is the backlog before saturation (its low
15 bits), and the high outcome stands for the saturated key, which sorts
behind every entry as a high outcome does. Their values are free when the
operation does not insert the entry they describe. The cycle of a POP or
REPLACE is the pop decision cycle of sections 3.3, 6 and 8.

13.2 Per-queue access commits
-----------------------------

``jf_qm`` commits per-queue register accesses and deferred enables in a cycle
in which ``qm_qop_commit`` is high, with ``qm_qop_commit_queue``,
``qm_qop_commit_field``, ``qm_qop_commit_write``, ``qm_qop_commit_wdata`` and
``qm_qop_commit_status`` (OK 0, PENDING 1, REFUSED 2) describing it.
