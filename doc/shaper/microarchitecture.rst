==========================================
Jarafuel-PIEO shaper microarchitecture
==========================================

1 Units
=======

The shaper is built from the seven units below. ``jf_shp_top`` holds their
instances and the wiring only. Every unit has its own ``clk`` and ``rst_n``,
takes the sizes from ``jf_shp_params.vh`` and the field layouts from
``jf_shp_defs.vh``, and shares ``rtl/lib`` (RAM wrappers, ``jf_fifo``,
``jf_or_mux``) with the main block. The small build defines
``JF_SHP_CFG_SMALL`` and changes only the sizes.

========= ============== ========================================================
Unit      Module         Content
========= ============== ========================================================
qm        jf_shp_qm      enqueue pipeline for beats, pops and per-queue register
                         operations, queue state and configuration, descriptor
                         store (payload, next and previous words), free list,
                         response FIFO
pace      jf_shp_pace    pacing table (gap, tau, TAT), length x gap multiply,
                         eligibility times, TAT scrub
sched     jf_shp_sched   head-arrival and reinsert FIFOs, generation copy,
                         op arbitration, SCRUB timer, FIFO credits
pieo      jf_shp_pieo    pointer array, sublist RAM, free row pool, op pipeline
deq       jf_shp_deq     output FIFO and dequeue stream
flush     jf_shp_flush   flush table, pass tracking, two-ended walker
regs      jf_shp_regs    AXI4-Lite slave, global registers and counters,
                         per-queue counters, initialization status
========= ============== ========================================================

A descriptor takes the path below. A beat commits in the queue manager. If it
opens its queue, the pacing engine gives the head arrival an eligibility time
and the scheduler queues it as an INSERT. An EXTRACT of the list returns the
entry of a queue, whose pop in the queue manager reads the head's payload and
next word, sends the beat to the output FIFO and passes the send to the pacing
engine, which updates the TAT and, when the queue still holds descriptors,
makes the reinsert.

2 Enqueue pipeline (jf_shp_qm)
==============================

One pipeline serves beats, pops and per-queue register operations, one slot
per cycle. The slot kind of each cycle is fixed one cycle ahead in a register,
so ``s_enq_tready`` is low in every cycle whose slot belongs to a pop, a
register operation or a flush recheck. The stages are listed below.

===== ====================================================================
Stage Work
===== ====================================================================
E0    input register of the slot (beat captured at the end of its accept
      cycle, or the EXTRACT result of the list, or a register operation),
      read addresses of queue state, queue configuration, and for a pop the
      payload and next word of the entry's index
E1    read data, forwarding of the E2 writes of the two slots before,
      reserved-bit and range checks, occupancy, flush-table compare
E2    commit: status, allocation, payload, next and previous word writes,
      queue state write, free-list push of a popped index, response FIFO
      write, outputs to pace, deq, sched, flush and regs, all registered
===== ====================================================================

A beat accepted in cycle *a* is in E0 in *a* + 1 and commits in *a* + 3. The
queue state holds head, tail, count and generation, and the configuration
holds enable, enable pending and cap. A beat that finds its queue empty is a
head arrival: it sets head and tail and goes to the pacing engine. Any other
accepted beat writes the next word of the tail (its own index and rank) and
its own previous word (the old tail).

A pop enters E0 from the registers of the list's EXTRACT result in cycle
*s* + 4, so its payload and next-word reads have a register address. In E2 it
compares the entry's generation with the queue's, and a stale pop stops
there. Otherwise it decrements the count, moves the head to the next index,
pushes the popped index on the free list, writes the beat to the output FIFO
of jf_shp_deq and passes the send (queue, length, decision time, and when the
count stays above zero the next rank and index) to the pacing engine. The list
warns the queue manager two cycles ahead (``pieo_pop_warn``), which keeps the
E0 slot of cycle *s* + 4 free of beats.

A disable commits in E2 like a beat: it increments the generation, clears the
count and passes the head, tail, count and old generation to the flush unit.
A disable finding the flush table full, counting a disable in E2, returns
HELD and the register unit retries it. An enable of a flushing queue sets
enable pending, and the flush unit's recheck slot, sent when the flush ends,
turns it into an enable.

Allocation draws from a never-used counter until all 16,384 entries have been
used once, then from the free-list RAM through a prefetch register. The free
list takes the pop's push in E2 and the walker's returns in the other cycles
(section 6).

3 Pacing engine (jf_shp_pace)
=============================

The pacing word of a queue holds gap, tau, TAT and TAT valid. Every request
passes one in-order pipeline: head arrivals and sends from the queue manager,
gap and tau accesses from the register unit, and the TAT scrub, which takes
the cycles that carry no other request.

===== ====================================================================
Stage Work
===== ====================================================================
P0    choice of the request (queue manager first, then a register access,
      else the scrub), read address of the pacing word
P1    read data, forwarding, the two 24 x 7-bit partial products
P2    product sum, and beside it the product less tau x 2^12
P3    base choice with both candidate sums formed side by side, new TAT,
      eligibility time, scrub lag compare, pacing-word write, output to
      the scheduler (registered)
===== ====================================================================

A send whose queue keeps descriptors and every head arrival leave P3 as an
INSERT request with the eligibility time of the interface specification
(Jarafuel-PIEO shaper interface specification, section 5.3). A register
holds the final word of the request leaving P3, and a later request of the
same queue takes it in P1, P2 or P3, which covers every write that its RAM
read missed. The scrub reads one queue per idle cycle and clears the valid bit
of a TAT lagging the time by 2^29 ns or more, and thanks to that forwarding
its write always carries the newest word. The multiply uses the gap seen in
P1.

4 Scheduler (jf_shp_sched)
==========================

The scheduler queues head arrivals (32 entries) and reinserts (8 entries) and
issues one op to the list whenever ``pieo_op_ready`` allows, from a registered
op bus. The ops issued between two EXTRACTs form a gap, and a waiting
EXTRACT is issued after a gap of one op, or of two where the gap budget
below allows it. A dropped INSERT counts as an op. The choice is made in this
order.

1. SCRUB when one is owed. A timer on a fixed 256-cycle grid owes one SCRUB
   per period. For its first 32 cycles an owed SCRUB takes only a slot that
   no INSERT waits for: the slot behind an EXTRACT that followed an INSERT
   within 4 cycles, in place of a second EXTRACT, or a slot of a list that
   has taken no op for 16 cycles while no EXTRACT waits. Those slots lie in
   the gap of a lone queue's loop, so the SCRUB delays neither that loop nor
   a head arrival on an idle block. After 32 cycles it is taken ahead of an
   INSERT when no EXTRACT is ready, and otherwise at the start of a gap
   while a reinsert credit is left or the budget allows a gap of two, which
   bounds it at 44 cycles after its grid point. While the reinsert credit is
   spent, an owed SCRUB takes the first gap of two that the budget allows,
   ahead of a head arrival.
2. INSERT at the start of a gap and EXTRACT after one op, while both wait.
   An INSERT may follow a SCRUB in its gap when the budget allows a gap of
   two.
3. Head arrivals and reinserts alternate while both wait, except that a
   reinsert is taken while the reinsert credit is spent and either the gap
   already holds an op or the budget allows no gap of two.
4. An EXTRACT waits while CONTROL.PAUSE is set, while the output FIFO or the
   reinsert FIFO has no credit, and while the list reports no eligible entry
   and no INSERT was issued in the last 4 cycles. The last rule lets an
   EXTRACT follow a lone INSERT directly. An EXTRACT that then finds nothing
   returns an empty result.

A gap of two is allowed only after three gaps of one (``single_gaps_q``
counts them up to 3 and clears on a gap of two that it allowed). An EXTRACT
that follows another with no op between counts as a gap of one. A gap of
one op takes 8 cycles and a gap of two takes 12, so any 28 gaps take at most
21 x 8 + 7 x 12 = 252 cycles, which gives the decision rates of the
interface specification (section 6.4). A gap of two that arose while no
EXTRACT waited leaves the count alone. The budget binds only while the
reinsert credit is spent: an EXTRACT then needs a reinsert INSERT first, so a
head arrival or a SCRUB in its gap makes the gap two ops long. Head arrivals
then get one INSERT turn in five, a gap of two every 36 cycles, less the gaps
that SCRUBs take. No order of ops can give them more while every EXTRACT
reinserts and 28 EXTRACTs are made in 256 cycles, because those EXTRACTs,
their reinserts and the SCRUB take 57 of the 64 slots.

Every EXTRACT takes one output credit and one reinsert credit. The output
credit returns when the beat leaves ``m_deq``, or at once for an empty or
stale result. The reinsert credit returns when the reinsert leaves its FIFO,
or at once when the result was empty, the pop was stale or the pop emptied
the queue. An INSERT whose queue
and generation match a flush slot in use, or whose generation differs from the
scheduler's generation copy of its queue, is dropped as it issues and counted
in CNT_STALE. The copy is a 4,096 x 2-bit RAM written by every disable and
read one cycle ahead for the head of each FIFO.

Each FIFO has a head register in front of the op bus, and the generation
copy is read as an entry enters it. An INSERT that finds its FIFO and head
register empty passes straight to the op bus and is checked against the
disables of the last 5 cycles and the flush table. A stale INSERT leaves the
bus empty for its cycle and counts as an INSERT turn. ``sched_ha_room`` is
registered and high while the head-arrival FIFO and its head register have
at least 12 free entries, which covers every beat between the ready register
and the FIFO write.

5 PIEO list (jf_shp_pieo)
=========================

5.1 Organization
----------------

The list holds up to 4,096 entries of 76 bits: queue, generation, rank,
eligibility time and the index of the queue's head descriptor. Entries are
kept in sublists of up to 64 entries, one per row of a 128-row RAM, sorted by
rank with ties in insertion order, and the sublists are ordered so that the
whole list is sorted. The pointer array, in flip-flops, holds for each
position in use the row number, the count, the smallest rank, the smallest
eligibility time and a pending flag with the eligible-left bit of the last op
on the row. Rows not in use are marked in a 128-bit pool register.

Every two adjacent sublists together hold more than 64 entries. 4,096 entries
therefore never need more than 127 rows, and an INSERT always finds a free
row when it needs one.

5.2 Operations
--------------

The three operations are listed below. *t* is the op's decision time,
``time_ns[31:0]`` of the cycle before its select.

======== =====================================================================
Op       Effect
======== =====================================================================
INSERT   target is the last sublist whose smallest rank is at most the new
         rank (the first if none, a new row if the list is empty). The entry
         goes after every entry of equal or smaller rank. A full target
         passes its last entry to the front of the next sublist when that one
         holds fewer than 64, and otherwise to a new row placed after the
         target.
EXTRACT  the first sublist that is eligible; in it the first entry whose
         eligibility time is not after *t*, which is removed and returned. An
         empty result when no sublist is eligible.
SCRUB    the row under the SCRUB pointer, if in use: removes the first
         entry that matches a flush slot in use and rewrites the row. The
         pointer advances in row-number order unless a flushed entry is left
         in the row, so a row with several flushed entries is scrubbed again
         by the next SCRUB.
======== =====================================================================

An EXTRACT or SCRUB that removes an entry merges its sublist with a neighbour
when the two then hold 64 entries or fewer. Before the removal every pair
held 65 or more, so only a pair that held exactly 65 can merge, and the
neighbour is chosen at the select from the counts (the next sublist first).
A sublist that the removal leaves empty is dropped without a merge, and its
row returns to the pool. A merged sublist keeps the higher-numbered of its
two rows, and the other row returns to the pool. A new row is the
lowest-numbered free row.

Every row that an op writes gets two actions. An eligibility time lagging *t*
by 2^29 ns or more is set to *t* - 2^29, and an entry matching a flush slot
in use sets that slot's seen flag in the op's event when the row has already
been visited by the current SCRUB pass (a row number below the SCRUB pointer
at the select, or the SCRUB's own row when that SCRUB advances the pointer).
An entry that the op removes is never reported. The only flushed entries
removed are one per SCRUB and the last entry of a full INSERT target that
would be passed on while it matches a flush slot: that entry is dropped
instead, the target stays full and ``pieo_ev_removed`` is raised. An
EXTRACT removes no flushed entry except the one it returns, which the pop
drops as stale.

These rules move a flushed entry only towards rows that the pass has not
yet visited (a pass-on moves to a later position, a merge keeps the higher
row, a new row is taken only when no flushed entry is passed on), so a pass
that starts after a slot was filled removes every entry of that slot and
ends with its seen flag clear. The returned EXTRACT entry carries its
eligibility time after the clamp at *t*.

5.3 Op pipeline
---------------

An op is selected in S0 and the next op can be selected 4 cycles later. The
interval is the recurrence through the pointer array: the select of an op
needs the counts and smallest ranks that the op before it changes in S3.
The stages are listed below.

===== =======================================================================
Stage Work
===== =======================================================================
S0    select on the pointer array: target position (thermometer of smallest
      ranks for INSERT, first eligible position for EXTRACT, row match for
      SCRUB), one-hot muxes of the rows and counts of the target and both
      neighbours, registered
S1    merge neighbour and pass-on choice from the counts, row A read, pool
      pick, compares of an INSERT's own entry
S2    row A data with per-entry rank, eligibility, lag and flush compares and
      the clamp, registered; row B read
S3    first positions (insert, first eligible, first flush match), row B
      per-entry compares, new counts, smallest ranks and eligible-left bits,
      pointer-array and pool update, EXTRACT result and op event into the
      output registers, leaves of the time tree, write of the pass-on row
S4    write of the main row (insert, removal, merge shift, row B clamp),
      time tree level 1
S5    time tree level 2
S6    time tree level 3, pointer-array update of the smallest times
===== =======================================================================

Both rows that an op writes are written by the end of its S4, before the
next op reads in its S1 and S2, so the row reads need no bypass. Row B gets
the same per-entry eligibility, lag and flush compares in S3 as row A in S2,
and an INSERT's own entry is compared in S1. The smallest
eligibility time of a row is not formed over the written row, because a
six-level tree of 32-bit modular compares does not fit two cycles. It runs
over row A's clamped times as registered in S3, with the removed or
passed-on entry masked out and one substituted leaf (the new entry of an
INSERT, or for a merge the neighbour's smallest time from the pointer array,
which is exact by S3), as three levels of 4-way compares, one in each of S4,
S5 and S6. A row that receives a passed-on entry takes the smaller of its
pointer-array time and that entry's time. Until it lands, the pointer array
counts the row as eligible only when the op's eligible-left bit is set, so
the op selected 4 cycles later never passes over an entry that was eligible
at this op's decision time. An EXTRACT in S0 of cycle *s* therefore sees
every entry eligible at *t* of an op selected in *s* - 6 or later, which gives
the lag of 7 cycles of the interface specification.

A SCRUB is issued every 256 cycles and normally steps the row number, so a
pass over all 128 rows takes 32,768 cycles, plus 256 cycles for each repeat
of a row. The first SCRUB of row 0 starts a pass, and the SCRUB of row 127
that advances the pointer ends it, both reported in the op event.
``pieo_count`` is updated at the end of S3.

6 Flush (jf_shp_flush)
======================

The flush table has 8 slots of queue, old generation, walk state and pass
state. A disable from the queue manager fills a free slot. The slot's
queue is flushing until its walk is done and a full SCRUB pass, whose start
event came 15 or more cycles after the slot was filled, has ended without
setting the slot's seen flag. The 15 cycles cover an INSERT of the old
generation taken by the list before the scheduler could see the slot. The
slot then sends the recheck to the queue manager and frees when the queue
manager takes it. The table is exported from registers to the list, the
scheduler and the queue manager.

A slot filled by the disable of an empty queue (``qm_dis_count`` of 0) needs
no pass and is marked clean at the fill. Every entry of a queue, and every
head arrival or reinsert on its way to the list, carries a descriptor that
stays counted until the pop of its EXTRACT commits at *s* + 6, and a pop
that empties the queue makes no reinsert, so an empty queue owns no entry of
its generation anywhere. Entries of older generations are gone, because the
queue was enabled again only after their flush ended.

The walker returns the descriptors of one slot at a time to the free list
from both ends of the list: forward through the next words from the head,
and backward through the previous words from the tail. Each chain has a
two-cycle loop with a registered address and registered data, and the two
chains alternate, so the walk returns one entry per cycle. The walker reads
only in cycles granted by the queue manager (``qm_walk_grant``), which are
the cycles without a pop in E0, and its return lands two cycles after the
read, in a cycle without a pop push. A walk therefore returns at least three
entries every four cycles.

7 Inter-unit signals
====================

Signals are named after the unit that drives them. Every output below is
driven from a register unless the table says otherwise. A valid signal is a
one-cycle strobe unless a ready is listed.

7.1 Queue manager outputs
-------------------------

=================== ========== ======================================================
Signal              Width      Content
=================== ========== ======================================================
qm_pace_valid       1          head arrival or send, from E2
qm_pace_kind        1          JF_SHP_PACE_HEAD or JF_SHP_PACE_SEND
qm_pace_queue       QUEUE_AW   queue
qm_pace_gen         2          current generation of the queue
qm_pace_rank        16         head arrival: its rank; send: rank of the next head
qm_pace_index       INDEX_W    head arrival: its index; send: index of the next head
qm_pace_length      14         send: length sent
qm_pace_time        32         send: decision time
qm_pace_reinsert    1          send: the queue still holds descriptors
qm_deq_valid        1          beat for the output FIFO
qm_deq_data         64         dequeue beat
qm_deq_time         32         decision time
qm_pop_done         1          a pop committed (stale or not)
qm_pop_stale        1          with qm_pop_done: the pop was stale
qm_pop_reinsert     1          with qm_pop_done: a reinsert follows
qm_dis_valid        1          disable committed
qm_dis_queue        QUEUE_AW   its queue
qm_dis_gen          2          old generation
qm_dis_head         INDEX_W    head of the discarded list
qm_dis_tail         INDEX_W    tail of the discarded list
qm_dis_count        DCOUNT_W   descriptors discarded, 0 for an empty queue
qm_end_ready        1          recheck taken, combinational from registers
qm_walk_grant       1          walker may read in this cycle
qm_walk_next        INDEX_W    next index, cycle after a granted forward read
qm_walk_prev        INDEX_W    previous index, cycle after a granted backward read
qm_qop_done         1          register operation done
qm_qop_status       2          JF_SHP_QOP_OK, HELD or PEND
qm_qop_rdata        32         read data
qm_rsp_event        1          a response was decided
qm_rsp_status       3          its status
qm_rsp_queue        14         its queue field
qm_sent_valid       1          a descriptor was sent
qm_sent_queue       QUEUE_AW   its queue
qm_stale_valid      1          a stale pop
qm_free_count       DCOUNT_W   free store entries
qm_init_done        1          queue tables swept
=================== ========== ======================================================

7.2 Pacing engine, scheduler and list outputs
---------------------------------------------

=================== ========== ======================================================
Signal              Width      Content
=================== ========== ======================================================
pace_ins_valid      1          INSERT request, from P3
pace_ins_kind       1          JF_SHP_INS_HEAD or JF_SHP_INS_REINSERT
pace_ins_entry      ENT_W      list entry
pace_pcfg_done      1          gap or tau access done
pace_pcfg_rdata     32         read data
pace_init_done      1          pacing table swept
sched_op_valid      1          op on the bus, held until pieo_op_ready
sched_op_kind       2          JF_SHP_OP_INSERT, EXTRACT or SCRUB
sched_op_entry      ENT_W      INSERT entry
sched_ha_room       1          s_enq_tready may be high
sched_stale_valid   1          an INSERT was dropped as stale
sched_init_done     1          generation copy swept
pieo_op_ready       1          an op on the bus is taken in this cycle (S0)
pieo_any_elig       1          some sublist counts as eligible
pieo_pop_warn       1          an EXTRACT that found an entry is in S2
pieo_ext_valid      1          EXTRACT result, in S4
pieo_ext_found      1          with pieo_ext_valid: an entry was taken
pieo_ext_entry      ENT_W      the entry
pieo_ext_time       32         its decision time
pieo_ev_valid       1          op event, in S4
pieo_ev_seen        8          flush slots matched in the rows written
pieo_ev_pass_start  1          the op was the SCRUB of row 0
pieo_ev_pass_end    1          the op was the SCRUB of the last row
pieo_ev_removed     1          the op removed a flushed entry (SCRUB, or INSERT pass-on)
pieo_count          QCOUNT_W   entries in the list
deq_credit          1          a beat left m_deq
=================== ========== ======================================================

7.3 Flush and register outputs
------------------------------

=================== ============= ===================================================
Signal              Width         Content
=================== ============= ===================================================
flush_slot_valid    8             slot in use
flush_slot_queue    8 x QUEUE_AW  queue of each slot
flush_slot_gen      8 x 2         old generation of each slot
flush_free_slots    4             free slots
flush_end_valid     1             recheck for flush_end_queue, held until qm_end_ready
flush_end_queue     QUEUE_AW      queue whose flush ended
flush_walk_valid    1             read request in a granted cycle
flush_walk_back     1             the read is of the previous words
flush_walk_index    INDEX_W       read address
flush_free_valid    1             return of flush_free_index to the free list
flush_free_index    INDEX_W       returned index
regs_init_done      1             every unit swept, ports may open
regs_qop_valid      1             per-queue operation for qm, held until qm_qop_done
regs_qop_write      1             write
regs_qop_field      2             JF_SHP_QF_CTRL, CAP or DEPTH
regs_qop_queue      QUEUE_AW      queue
regs_qop_data       32            write data
regs_pcfg_valid     1             gap or tau access, held until pace_pcfg_done
regs_pcfg_write     1             write
regs_pcfg_field     1             JF_SHP_PF_GAP or TAU
regs_pcfg_queue     QUEUE_AW      queue
regs_pcfg_data      24            write data
regs_pause          1             CONTROL.PAUSE
regs_queue_count    13            QUEUE_COUNT
=================== ============= ===================================================

8 Cycle budgets
===============

The lone-queue loop and the idle latency of the interface specification
(section 6.4) rest on the budgets below, counted from the S0 of an EXTRACT in
cycle *s*, and from a beat accepted in cycle *a*.

============================================== =========================
Step                                           Cycle
============================================== =========================
EXTRACT result in the list's output registers  *s* + 4 (S4)
pop in E0, commit in E2                        *s* + 4, *s* + 6
reinsert out of P3                             *s* + 10
reinsert op on the bus                         *s* + 11
INSERT in S0, pointer array updated            *s* + 12, *s* + 15
next EXTRACT of the queue in S0                *s* + 16
beat committed (head arrival)                  *a* + 3
head arrival out of P3, op on the bus          *a* + 7, *a* + 8
INSERT in S0, EXTRACT in S0                    *a* + 9, *a* + 13
pop commit, beat on m_deq                      *a* + 19, *a* + 21
============================================== =========================

The head-arrival bound of the interface specification (section 6.2) is
reached as follows. ``s_enq_tready`` in cycle *a* needs at most 20 entries in
the head-arrival FIFO and head register at the start of *a* - 1, and at most 8
beats accepted from *a* - 8 to *a* - 1 reach the FIFO first, so the head
arrival that reaches the scheduler in *a* + 7 has at most 28 entries ahead of
it. The head of the FIFO gets a turn at least every 36 cycles, plus 36 cycles
for each SCRUB that takes a gap of two in between. SCRUBs are owed 256 cycles
apart and taken within 44 cycles, so at most 6 of them fall within the wait.
The turn of the head arrival therefore comes by
*a* + 7 + 29 x 36 + 6 x 36 = *a* + 1,267, its S0 by *a* + 1,271, and it is
visible from *a* + 1,275. In the small build a SCRUB is owed every 64 cycles,
up to 41 of them fall within the wait, and the bound is *a* + 2,535. A
reinsert is taken at every turn but the first op of a gap of two while the
credit is spent, and at every second INSERT turn otherwise, which keeps it
within *s* + 144.

9 Storage
=========

The arrays are listed below with the ASAP7 macros that the RAM wrapper's
tiling gives in the shipped build.

================================ ============= ==============================
Array                            Entries x bits Kind
================================ ============= ==============================
sublist rows (pieo)              128 x 4,864   1R1W, 76 macros of 128 x 64
payload (qm)                     16,384 x 30   1R1W
next words (qm)                  16,384 x 30   1R1W
previous words (qm)              16,384 x 14   1R1W, walker only
free list (qm)                   16,384 x 14   1R1W
queue state (qm)                 4,096 x 45    1R1W
queue configuration (qm)         4,096 x 17    1R1W
pacing words (pace)              4,096 x 93    1R1W
generation copy (sched)          4,096 x 2     1R1W
sent and dropped counters (regs) 2 x 4,096 x 32 1R1W
pointer array (pieo)             128 x 64      flip-flops
================================ ============= ==============================

10 Changes from the plan
========================

The plan of the shaper was changed in the points below, each for the reason
given.

* The list entry carries the index of the queue's head descriptor (76 bits
  instead of 62). The pop then reads the payload and next word at a register
  address without a head-table read first, which keeps a RAM chase off the pop
  path and the lone-queue loop within 16 cycles.
* Pops and per-queue register operations take slots of the enqueue pipeline.
  One pipeline orders beats, pops and disables exactly without replica
  tables. The enqueue stream takes one beat per cycle except in those slots.
* Flushed entries are removed by SCRUB, one per visit with the row visited
  again while one is left, and by an INSERT that would pass one on. An
  EXTRACT that also removed a flushed entry could leave two adjacent sublists
  at 64 entries (design review finding S9), and one data-dependent removal
  per row keeps the op loop short. Seen flags count only rows the pass has
  visited, and flushed entries move only towards rows it has not, so a flush
  ends after its walk and at most two SCRUB passes.
* The smallest eligibility time of a written row is formed from row A's
  registered times with one substituted leaf, not over the written row,
  because a six-level tree of 32-bit modular compares does not fit S5 and
  S6.
* The neighbour row is read one cycle after the target row through the same
  port, so the rows need no second copy, and both rows are written by S4,
  so no read bypass is needed.
* The walker runs from both ends of the list through next and previous
  words, so a registered chase still returns one entry per cycle.
* The scheduler budgets gaps of two ops between EXTRACTs instead of plain
  alternation of head arrivals and reinserts. With every EXTRACT reinserting
  and head arrivals waiting, alternation gives gaps of up to 16 cycles and 21
  decisions in 256 cycles. The budget holds the decision rates, and head
  arrivals wait longer in that state instead.
* The head payload is read in the queue manager's pop slot, which owns the
  store, so no RAM port crosses units. The dequeue unit keeps the output FIFO
  and the stream.
