=====================================
Jarafuel-PIFO microarchitecture
=====================================

1 Units
=======

The block is split into seven units under ``jf_pifo_top``, which holds only
instances and wiring. Every per-queue table of section 2 is written by its
owning unit only. Another unit reads it through a read port of the owner, and
forwards the owner's recent writes from the owner's broadcast bus where it
needs them. The units are listed below.

========= ============= ========================================================
Prefix    Module        Owns
========= ============= ========================================================
qm\_      jf_qm         enqueue pipeline, response FIFO, payload and next-word
                        arrays (pop copy and walker copy), previous-index walker
                        array, pop-filled free list, never-used counter,
                        per-queue configuration, enqueue-side queue state
rank\_    jf_rank       per-queue policy state (last finish, last round), wide
                        rank computation, global and SP class windows
aft\_     jf_aft        push FIFO, look-ahead reads, pop decision, op issue,
                        dequeue-side queue state, its replica for qm, replica of
                        the enqueue counts, head table, head marks
tree\_    jf_tree       PIFO levels 0 to 6, level-3 head mirror, same-cycle head
                        forwarding between RAM levels
deq\_     jf_deq        credit balance, grant, output FIFO, dequeue stream
rcl\_     jf_reclaim    flush records, walker, walker-filled free list
regs\_    jf_regs       AXI4-Lite slave, global registers, counters, drain
========= ============= ========================================================

``jf_rank_clamp`` is a combinational module owned by the rank engine and
instantiated in the tracker, where keys enter the tree. ``jf_regs`` holds the
register file, the counters and the drain handshake. Its AXI4-Lite channels
and the per-queue operation port sit in ``jf_regs_axil``, and each per-queue
counter table in ``jf_regs_count_table``.

Every module that uses the block sizes includes ``jf_params.vh`` and
``jf_defs.vh`` inside the module body. The library wrappers, ``jf_or_mux``,
``jf_fifo``, ``jf_reclaim_fifo``, ``jf_tree_node`` and ``jf_tree_argmin`` take
parameters instead. The small build defines ``JF_CFG_SMALL`` and changes only
those values.

2 Per-queue tables
==================

The per-queue tables and their fields are listed below. Widths are for the
shipped build.

================= ====== ======================================================= ==============
Table             Owner  Fields                                                  Read by
================= ====== ======================================================= ==============
config            qm     enable 1, enable request 1, class 3, cost 16, budget    qm (E0 to E1)
                         16, cap 16
enqueue state     qm     tail 15, enqueue count 16, enqueue units 24,            qm (E0 to E1)
                         generation 2, stale made 4, flushing 1
enqueue replica   aft    enqueue count 16, enqueue units 24, generation 2        aft look-ahead
policy state      rank   last finish 32, last round 29                           rank (E0 to E1)
dequeue state     aft    dequeue count 16, dequeue units 24, stale dropped 4     aft look-ahead
dequeue replica   aft    same fields as dequeue state                            qm (E0 to E1)
head table        aft    head index 15                                           reclaim
head mark         aft    mark of the live head 24                                aft look-ahead
drop, pop counts  regs   32 each, with a read copy each                          regs
================= ====== ======================================================= ==============

Occupancy is enqueue count minus dequeue count, modulo 2^16. Backlog is
enqueue units minus dequeue units, modulo 2^24. The mark of a descriptor is
the enqueue units of its queue just after its commit, modulo 2^24, and the
head mark of a queue is the mark of its live head. Stale made and stale dropped
hold one bit per generation, toggled when a disable leaves an entry of that
generation stale and when a stale pop drops it, so generation *g* has a stale
entry in the tree while the two bits *g* differ.

Every unit that owns a table needing a reset value sweeps it after reset, one
queue per cycle, and raises its ``*_init_done``. The counter tables hold two
queues in a word and sweep one word per cycle. ``jf_regs`` combines them into
``regs_init_done``. The tree needs no sweep because a node whose parent
counter is zero is treated as empty whatever the RAM holds.

3 Enqueue pipeline (jf_qm with jf_rank)
=======================================

A beat, a per-queue register operation or a deferred enable (a recheck) takes
one slot of the pipeline. The pipeline never stalls. ``s_enq_tready`` is a
registered signal that is low when the response FIFO or the push FIFO might
overflow with the slots already in flight, when a register operation or a
recheck takes the slot, or before ``regs_init_done``. The stages are listed
below.

===== ====================================================================
Stage Work
===== ====================================================================
E0    input register (beat, time_ns sampled at acceptance), reserved-bit and
      queue-range checks, per-queue read addresses for config, enqueue state,
      dequeue replica, policy state
E1    read data, forwarding of commits, pop decisions and the register writes
      in E2 and E3
E2    final config, WFQ multiply, EDF deadline
E3    occupancy, rank additions (both head and backlogged variants)
E4    checks and commit: status, allocation, payload and next-word writes,
      table writes, response, commit bus, flush record, register operation
      result
E5    head arrival to the push FIFO, and the same-cycle pop fix-up below
===== ====================================================================

The head-arrival decision in E4 (cycle *c*) counts pops decided up to cycle
*c* - 1, read from the registered decision bus. A pop of the last descriptor
of the same queue decided in cycle *c* itself is seen in E5. The beat is then
a head arrival after all and is pushed in E5. The link that E4 wrote into the
popped entry is harmless because that entry is free and not in the tree.

A disable commits in E4 of its slot. The tracker sees ``qm_disable_e4`` and
``qm_disable_queue_e4`` from the E4 registers in the same cycle and treats a pop of that queue decided
in that cycle as stale, so the snapshot counts exactly the pops decided before
the commit.

4 Pop path (jf_aft, jf_tree, jf_deq)
====================================

In cycle *t* - 1 the tracker computes the candidate entry *C* that a pop in
cycle *t* takes and issues the look-ahead reads for it. The tree offers the
root head *A* (with its young flag) and the second entry *B* (the smaller of
root entry 1 and the head of the child node of *A*). The candidate is *B* when
a POP or REPLACE is issued in cycle *t* - 1 and *A* is not young, and *A*
otherwise. A pop in cycle *t* takes *B* when *A* is young and *A* otherwise,
which equals *C*.

The look-ahead reads, issued in cycle *t* - 1 with data in cycle *t*, are the
payload and the next word of *C*.index, and the enqueue replica, the dequeue
state and the head mark of *C*.queue. A read returns the old word when its
address is written in the same cycle, so recent writes are forwarded as listed
below.

=================== ================================ =========================
Array               Written                          Forwarded into cycle *t*
=================== ================================ =========================
next word           commit cycle, in ``jf_qm``       link of cycle *t* - 1
enqueue replica     cycle after the commit, from the commits of cycles *t* - 1
                    registered commit bus            and *t* - 2, newest first
dequeue state       decision cycle                   decision of cycle *t* - 1
head mark           op cycle                         none
=================== ================================ =========================

The read address of *C* is a select between two tree outputs, *A* (a
register of the tree) and *B* (behind the compare that picks it in the tree),
and its select is an AND of registers: the candidate valid, the turn and the
push FIFO head valid of the tracker, ``deq_grant`` of the handoff, and the
ready and young flags of the tree. It cannot be a register itself, because
*C* is known only in cycle *t* - 1. Registering it would put the decision in
cycle *t* + 1 and break one pop per cycle, and reading both *A* and *B*
would double the tables and the two arrays of ``jf_qm``.

The oldest waiting push sits in a register in front of the push FIFO, so the
push clamp and the op start from flip-flops. A head arrival that finds the
register free, or freed in that cycle, and the FIFO empty goes straight into
the register, so it waits from the same cycle as through the FIFO. The
almost-full flag counts the register with the FIFO.

The head mark needs no forwarding. A write in cycle *t* - 1 installs the live
head of its queue, which is young in cycle *t*, so a live pop in *t* never
takes it, and a stale pop does not use the mark.

The head mark is written by every op that inserts an entry. A PUSH, and a
REPLACE that inserts the waiting head arrival *H*, write the mark of *H*,
which travels with it in the push FIFO (``qm_push_mark``). A REPLACE that
inserts the next descriptor *R* of the popped queue writes the head mark plus
the units of *R*, taken from the next word of *C* (or its forwarded link). A
POP writes nothing. Every descriptor ahead of a live head has been popped or
flushed, so the SRPT key of *R* is the enqueue units less the head mark,
saturated at 32,767. It is a two-operand subtract of two ``jf_aft`` RAM
reads, and the payload read feeds only the dequeue state and the handoff.

Issue rule in cycle *t*: a pop is issued when the tree is ready, *C* is
valid, ``deq_grant`` is high, and either no push waits or the turn is the
pop's. The turn passes to the push after a pop that took no push, and to the
pop after a push. When the pop is stale or takes the last descriptor and a
push waits, the push becomes the replacement of a REPLACE and both are served.
The issue decision does not depend on look-ahead data, so the next candidate
select is early in the cycle.

The stale and last decision, which only picks among finished results in the
tree, uses no carry chain. The work of cycle *t* that follows the look-ahead
data is listed below, in the order in which it ends. The worst paths of the
block are given in the tree document (Jarafuel-PIFO tree, section 3.3).

======================================= ==================================================
Work in cycle *t*                       Feeds
======================================= ==================================================
stale (generation compare) and last     ``tree_op_refill``, ``tree_op_kind``, the pick of
(carry-free zero test)                  the compare results in the tree, head table
refill raw key (next word, or the low   compares of the refill key along the head path
bits of enqueue units less head mark)
refill clamp outcome (pair tests of     override of the refill compares, after the
section 5.5), SRPT saturation           forwarded-head select
clamped keys, new dequeue state, new    tree node data, entry register of the window,
head mark                               dequeue state, head mark, decision bus
======================================= ==================================================

5 Inter-unit signals
====================

5.1 Enqueue side to rank engine
-------------------------------

The signals between the enqueue pipeline and the rank engine are listed below.

================= ====== ==== =====================================================
Signal            From   W    Meaning
================= ====== ==== =====================================================
qm_valid_e0       qm     1    a beat is in E0 (register operations excluded)
qm_queue_e0       qm     14   queue, read address of the policy state
qm_len_e0         qm     14   length
qm_hrank_e0       qm     16   host rank
qm_time_e0        qm     48   time_ns sampled at acceptance, of which the rank
                              engine takes the 64 ns ticks (bits 37 to 6)
qm_class_e2       qm     3    class in force, valid with the beat in E2
qm_cost_e2        qm     16   cost in force
qm_budget_e2      qm     16   budget in force
qm_valid_e4       qm     1    a beat is in E4
qm_commit_e4      qm     1    the beat in E4 is accepted
qm_head_pre_e4    qm     1    head_pre of the beat in E4 (interface
                              specification, section 6)
rank_wkey_e4      rank   32   wide rank of the beat in E4, selected by head_pre
================= ====== ==== =====================================================

The rank engine forwards its own policy-state writes between beats of one
queue. ``rank_wkey_e4`` may depend combinationally on ``qm_head_pre_e4``.

Under HOST the host rank is unwrapped in E3 against the global window base in
force. While ``jf_rank_window`` reports the global window empty in force
(``empty_w``), it is unwrapped against the oldest head arrival that has not
entered the tree, as the interface specification, section 6, requires. In
cycle *t* that head arrival is taken from the first of the following that
holds one:

* the head register of the push FIFO (``aft_push_head_valid``), which holds
  the oldest head arrival committed in *t* - 2 or earlier and not yet issued,
  and is reloaded at the end of the cycle of its PUSH or REPLACE;
* ``arrival_valid_e5``, a register of the rank engine set by a commit with
  ``qm_head_pre_e4`` in *t* - 1, whose rank ``arrival_wkey_e5`` takes
  ``head_rank_e4``;
* the beat committing in E4 with ``qm_head_pre_e4``, forwarded.

With none of them the base is used. A beat that becomes a head arrival only in
E5, because it met the pop of the last descriptor of its queue in its commit
cycle, is not taken into ``arrival_valid_e5``. That pop took an entry that
was in the tree in the cycle before, so the window is not empty in force in
the commit cycle or the cycle after it, and from then on the beat waits in
the push FIFO. E3 unwraps the host rank against the base, the push FIFO head,
``arrival_wkey_e5`` and ``head_rank_e4``, and the selects are formed from
registers, except that ``qm_commit_e4`` and ``qm_head_pre_e4`` pick the
forwarded sum last, at the E4 registers and after the policy muxes.

5.2 Queue manager and tracker
-----------------------------

The signals between the queue manager and the tracker are listed below.

=================== ====== ==== =====================================================
Signal              From   W    Meaning
=================== ====== ==== =====================================================
qm_push_valid       qm     1    head arrival, written into the push FIFO (E5)
qm_push_queue       qm     14
qm_push_gen         qm     2
qm_push_index       qm     15
qm_push_wkey        qm     32   wide rank (units under SRPT)
qm_push_mark        qm     24   mark of the head arrival
aft_push_afull      aft    1    registered, fewer than 8 free push FIFO entries
aft_push_wr_count   aft    8    push FIFO writes, modular
aft_push_rd_count   aft    8    push FIFO reads (pushes issued), modular
aft_la_valid        aft    1    look-ahead read enable (cycle *t* - 1)
aft_la_index        aft    15
qm_la_payload       qm     30   payload[index] in cycle *t*, no forwarding
qm_la_next          qm     56   next word (pop copy)[index], no forwarding
qm_cmt_valid        qm     1    E4 changed the enqueue counts of qm_cmt_queue
qm_cmt_queue        qm     14
qm_cmt_enq          qm     42   new enqueue replica value {gen, units, count}
qm_cmt_link_valid   qm     1    E4 wrote a next word (link behind the old tail)
qm_cmt_link_index   qm     15   old tail
qm_cmt_link_next    qm     56   next word written, every field forwarded
qm_disable_e4       qm     1    a disable commits in this cycle (from E4 registers)
qm_disable_queue_e4 qm     14
qm_rep_valid        qm     1    dequeue replica read enable (E0)
qm_rep_queue        qm     14
aft_rep_data        aft    44   dequeue replica in E1: {dropped, units, count}
aft_dec_valid       aft    1    a pop is decided in this cycle
aft_dec_queue       aft    14
aft_dec_stale       aft    1
aft_dec_last        aft    1    the live pop took the last descriptor
aft_dec_deq         aft    44   new dequeue state {dropped, units, count}
aft_free_valid      aft    1    a live pop's index is freed, one cycle after the pop
aft_free_index      aft    15
=================== ====== ==== =====================================================

The commit bus and the decision bus describe the current cycle and are
registered by the receiver before use, except ``qm_disable_e4``, which the
tracker uses in the same cycle (section 3). The enqueue replica is written
from that register, one cycle after the commit. A stale pop changes only the
dropped count.

The payload and next-word reads of ``jf_qm`` take their address from
``aft_la_index`` without a register, because the candidate of a pop is known
only in the cycle before its decision (section 4). At full size that address
reaches 384 macros. Its select is formed from registers, and the second entry
of the tree still sits behind a 16-bit compare in ``jf_tree``. Registering the
address would move the decision by a cycle or need the tree to offer its
candidates a cycle earlier, so the path is left as it is and is listed among
the known issues, together with the look-ahead reads of ``jf_aft``.

5.3 Reclaim
-----------

The signals of the walker are listed below.

================== ====== ==== =====================================================
Signal             From   W    Meaning
================== ====== ==== =====================================================
qm_flush_valid     qm     1    flush record at a disable commit (snapshot above zero)
qm_flush_queue     qm     14
qm_flush_count     qm     16   snapshot
qm_flush_tail      qm     15   tail index of the queue at the disable commit
rcl_head_rd_valid  rcl    1    head table read
rcl_head_rd_queue  rcl    14
aft_head_rd_index  aft    15   head index, the cycle after the read
rcl_walk_rd_valid  rcl    1    walker copy read
rcl_walk_rd_index  rcl    15
qm_walk_next_index qm     15   next index, the cycle after the read
rcl_back_rd_valid  rcl    1    previous-index array read
rcl_back_rd_index  rcl    15
qm_walk_prev_index qm     15   previous index, the cycle after the read
rcl_alloc_valid    rcl    1    walker free list offers an index
rcl_alloc_index    rcl    15
qm_rcl_alloc_ready qm     1    qm takes it in this cycle
rcl_qop_valid      rcl    1    recheck at the end of a walk
rcl_qop_queue      rcl    14
rcl_qop_count      rcl    16   snapshot of the finished walk
qm_rcl_qop_ready   qm     1    qm takes the recheck into a slot
================== ====== ==== =====================================================

The walker starts a record only when ``aft_push_rd_count`` has passed the
value of ``aft_push_wr_count`` two cycles after the flush, so any head arrival
of the queue has been issued and the head table is current. Because a record
can wait behind others for more than 128 pushes, half the range of the 8-bit
stamp, the walker does not store the stamp. It counts, for each push FIFO
slot, the records still waiting on the write into that slot, and releases them
when the slot is read. The recheck clears the flushing flag at its commit,
applies a held enable, and reports the snapshot to the drop counters, so those
counters have one update source.

The head table read is decoded from registers only: the walker busy flag, the
flag of its last return, the flag that a record has passed its stamp, the
head of the record buffer and the recheck FIFO level.

Every walker read takes its address from a register, and every read returns
into a register, because at full size the head table, the two walker arrays
and the free list are macros spread over the die. A chase through one array
then takes two cycles a step, so the walker follows each list from both ends
at once. The forward chain starts at the head from the head table and reads
the walker copy of the next indices. The backward chain starts at the tail
from the flush record and reads the previous-index array, which the E4 link
writes at the new entry with the old tail. The two chains take turns, so a
list of *n* entries is returned at one entry per cycle in the *n* cycles after
the head table read, in the order given below. The next record may start in
the cycle of the last return. An even walk of four or more entries ends on a
backward return, whose data would also load the backward register in that
cycle, so the tail of the starting record takes priority there.

======================== ======================== ===========================
Cycle after the head     Entry returned           Read issued in that cycle
read                     (position, head is 0)    while a return follows
======================== ======================== ===========================
1                        0, head table data       none
2                        *n* - 1, tail register   next index of entry 0
*k* odd, 3 or more       (*k* - 1) / 2            previous index of entry
                                                  *n* - (*k* - 1) / 2
*k* even, 4 or more      *n* - *k* / 2            next index of entry
                                                  *k* / 2 - 1
======================== ======================== ===========================

The arrays need no forwarding, because every link of a flushed list commits at
or before the disable and the walk starts at least two cycles later. The
walker never reads the next index of the tail or the previous index of the
head, which may name an entry that has been popped and reused.

5.4 Registers
-------------

The signals between the register block and the other units are listed below.

================== ====== ==== =====================================================
Signal             From   W    Meaning
================== ====== ==== =====================================================
regs_init_done     regs   1    every sweep has ended (ports open one cycle later)
regs_policy        regs   3
regs_queue_count   regs   15
regs_drain         regs   1
regs_wfq_shift     regs   4
regs_credit_limit  regs   20
regs_credit_load   regs   1    pulse, load the balance with the limit
regs_qop_valid     regs   1    per-queue operation
qm_qop_ready       qm     1
regs_qop_write     regs   1
regs_qop_field     regs   3
regs_qop_queue     regs   14
regs_qop_wdata     regs   32
qm_qop_commit      qm     1    an operation commits (E4), register or recheck
qm_qop_commit_*    qm          field and status (interface specification,
                               section 13.2). The queue, write and wdata of
                               the same commit go to the testbench monitor
                               only.
qm_qop_rdata       qm     32   register value read or after the write
qm_drop_valid      qm     1    drop counter update
qm_drop_queue      qm     14
qm_drop_amount     qm     16   1 for a rejected beat, the snapshot for a recheck
qm_status_valid    qm     1    a beat (never a recheck) commits with qm_status_code
qm_status_code     qm     3
qm_free_count      qm     16   free entries held by qm
qm_idle            qm     1    no slot in flight and no descriptor queued
aft_pop_valid      aft    1    live pop decided (also to jf_deq)
aft_pop_queue      aft    14
aft_stale_valid    aft    1
aft_clamp_valid    aft    1
aft_idle           aft    1    push FIFO empty and nothing in flight
rcl_free_count     rcl    16   entries on the walker free list
rcl_idle           rcl    1    no record pending and the walker idle
deq_idle           deq    1    output FIFO empty and no pop in flight
deq_balance        deq    20
================== ====== ==== =====================================================

5.5 Tree, tracker, rank engine and handoff
------------------------------------------

The tree operation interface is specified in the interface specification,
section 13.1. The other signals are listed below.

=================== ====== ==== ===================================================
Signal              From   W    Meaning
=================== ====== ==== ===================================================
regs_sp_mode        regs   1    policy is SP, registered in jf_regs (tree_sp_mode)
tree_first_valid    tree   1    root entry 0 exists
tree_first_entry    tree   47   root entry 0 (*A*)
tree_first_young    tree   1    *A* was inserted in the previous cycle
tree_second_valid   tree   1
tree_second_entry   tree   47   *B*
tree_count          tree   16   entries in the tree
tree_empty          tree   1    no entry
aft_enter_wkey      aft    32   register, clamped wide rank of the entry of the
                                previous cycle
aft_push_head_valid aft    1    register, a head arrival waits in the push FIFO
aft_push_head_wkey  aft    32   register, its unclamped wide rank (PUSH_WKEY field)
rank_base_w         rank   32   global window in force (base_f, high_f)
rank_high_w         rank   32
rank_sp_rb          rank   232  class windows in force, eight 29-bit values,
rank_sp_rh          rank   232  class 0 lowest
rank_base_q         rank   32   window registers (base, high)
rank_high_q         rank   32
rank_sp_rb_q        rank   232  class round base and round high registers
rank_sp_rh_q        rank   232
rank_sp_empty_q     rank   8    register, n[k] is zero
deq_grant           deq    1    a pop may be issued in this cycle
aft_pop_index       aft    15   with aft_pop_valid and aft_pop_queue
aft_pop_key         aft    16
aft_pop_payload     aft    30   payload of the popped entry
=================== ====== ==== ===================================================

The clamp module computes, from a wide rank, the policy, the window
registers, the entry register of the tracker and ``tree_empty``, the final
16-bit key, the raw 16-bit key, the clamp outcome and the clamped wide rank.
In the compare the tree treats a LOW outcome as smaller and a HIGH outcome as
larger than every entry (under SP, than every entry of the same class).

The window follows the tree one cycle late (interface specification, section
7). The rank engine registers every tree and op signal that it observes,
together with the SP mode, before any logic, and the tracker registers the
clamped wide rank of every entering entry with a valid bit and ``tree_empty``
of its cycle (``enter_valid_q``, ``enter_fresh_q``, ``enter_wkey_q``, sent as
``aft_enter_wkey``). The window update in ``jf_rank_window`` then starts from
registers only and has a whole cycle. No signal leaves a unit and returns to
it in the same cycle, and every window signal that reaches the clamp compare
in the tracker is a register of the rank engine or of the tracker.

The clamp widens the registers by the entry register itself. Which of the two
candidates sets each bound (the register, or the entry of the previous cycle)
is picked by a 16-bit compare (13-bit under SP, for the entry's class only)
of registers, which runs beside the look-ahead read. The key is tested
against both candidates, each test being the sign of one sum with the span
folded into a constant (*w* - high + span, and *w* - base - span - 1), and
the pick selects the sign bit. The window limits that replace a clamped key
(high - span and base + span) are formed from both candidates and picked
last. Under SP the class of a refill arrives with the next-word read, so
every class tests the round against its own registers and forms its limits,
and the class selects the outcome bits and limits last. The rank engine forms
the same window in force from the same registers for its rank functions and
for the bound checkers (``rank_base_w`` to ``rank_sp_rh``).

The tracker sends the tree both keys that an operation may insert, the head
arrival's and the refill's, each with its clamp outcome, and
``tree_op_refill`` picks between them (interface specification, section 13.1).
The tree compares both along the head path, so the pick, which waits for the
stale and last decision, selects finished compare results. The last descriptor
is found without a carry chain. The enqueue count minus the dequeue count is
one exactly when their sum with the dequeue count inverted is zero, and a sum
is zero exactly when every bit of *a* XOR *b* equals *a* OR *b* one place
down.

6 Entry accounting
==================

Every store index is counted in exactly one place, which the bound checker of
the second invariant sums to 32,768. The places are listed below.

=================================== =================================
Place                               Counted by
=================================== =================================
never used, pop-filled free list,   ``qm_free_count``
prefetch registers, taken walker
indices not yet allocated
queued descriptors                  ``qm_dbg_queued``
popped and not yet freed            ``aft_dbg_inflight``
awaiting the walker, walker free    ``rcl_dbg_held``
list
=================================== =================================

7 Storage
=========

Every array above 4,096 bits sits behind ``jf_ram_1r1w``, and smaller arrays
stay in flip-flops. The ASAP7 netlist maps the large arrays onto fakeregfile
macros (``JF_ASAP7_MACROS``), and ``make elab`` fails on any larger array
outside the wrappers.

7.1 Macro tiling
----------------

The wrapper tiles an array with one macro kind, in banks of the macro depth
and slices of the macro width. Of all tilings it takes the one with the
smallest total Liberty cell area. An array of 32 bits or less can be packed 2
entries to a macro row, and one of 16 bits or less 4 entries (23 and 11 bits
on the 46-bit macro). A packed entry sits in a lane of its row. The row is the
address divided by the lane count, and the lane is the low address bits.
Among tilings of equal area the one with fewer lanes wins, then the deeper
macro, so an array is packed only where that saves area.

A write places its data in every lane and sets the write mask (``wmask_in``)
over its own lane only, so the other entries of the row keep their contents.
A read fetches the whole row. The bank and the lane of the read are
registered while ``rd_en`` is asserted and select the entry from the row in
the next cycle, so the read latency is one cycle, as for a flip-flop array.
The registered selects are one-hot, and ``jf_or_mux`` forms the output as
the OR of the words, each gated by its select bit.
On a cycle without ``rd_en`` the macros and both selects hold, so ``rd_data``
keeps the entry last read, even when that entry is written meanwhile. A read
and a write of the same row in one cycle return the row as it was before the
write, whichever lanes they address.

The Liberty files describe ``wmask_in`` as a write bus as wide as the data,
with no polarity attribute. The wrapper and the simulation models take a set
mask bit as a write, like the active-high ``wen_in`` and ``ren_in``. Macro
bits that hold no entry are never written.

``jf_ram_1rw`` wraps the one-port fakeram7 macros, which have no write mask.
A lane write would need its row read first, which one port cannot do in the
cycle of the write, so that wrapper never packs. No array of the shipped
build uses it.

7.2 Arrays
----------

The arrays of the shipped build and their macros are listed below. The last
column gives the macros that the array would take with one entry per row.
Every macro is a ``fakeregfile_128x64`` except the ten ``fakeregfile_32x46``
of tree level 3. The counts were taken at commit 16aef3d by Yosys from the
full build with ``JF_ASAP7_MACROS``, read as ``make elab`` reads it, with the
macro instances listed by name. The previous-index array and the tail field
of the flush records were added at commit 21d4c6b, and the sum of the table,
2,074, is the macro count of ``build/elab/full.stat`` from ``make elab`` at
that commit.

=================================== ====== ============ ========= ===== ======= ===========
Array                               Unit   Entries      Bits      Lanes Macros  One per row
=================================== ====== ============ ========= ===== ======= ===========
payload                             qm     32,768       30        2     128     256
next words, pop copy                qm     32,768       56        1     256     256
next words, walker copy             qm     32,768       15        4     64      256
previous indices, walker copy       qm     32,768       15        4     64      256
pop-filled free list                qm     32,768       15        4     64      256
configuration                       qm     16,384       53        1     128     128
enqueue state                       qm     16,384       62        1     128     128
policy state                        rank   16,384       61        1     128     128
enqueue replica                     aft    16,384       42        1     128     128
dequeue state                       aft    16,384       44        1     128     128
dequeue replica                     aft    16,384       44        1     128     128
head table                          aft    16,384       15        4     32      128
head mark                           aft    16,384       24        2     64      128
flush records                       rcl    16,384       45        1     128     128
walker free list                    rcl    32,768       15        4     64      256
drop and pop counters, with copies  regs   4 x 8,192    64        1     4 x 64  4 x 64
tree levels 3 to 6, nodes and heads tree   64 to 4,096  per level 1     186     186
=================================== ====== ============ ========= ===== ======= ===========

The macros of each unit are listed below, summed from the table above. With
the Liberty areas of 275.188 um2 (128x64) and 82.413 um2 (32x46), packing
lowers the macro area of the block from 859,411 um2 to 568,812 um2.

=========== ======= ===========
Unit        Macros  One per row
=========== ======= ===========
jf_qm       832     1,536
jf_rank     128     128
jf_aft      480     640
jf_tree     186     186
jf_reclaim  192     384
jf_regs     256     256
jf_deq      0       0
total       2,074   3,130
=========== ======= ===========

7.3 RAM FIFOs
-------------

The flush records and the walker free list are RAM FIFOs (``jf_reclaim_fifo``)
with an output buffer of three entries. A RAM read is issued whenever the
buffer and the read in flight hold fewer than three entries and the RAM holds
one. The RAM controls therefore come from the FIFO's own registers, and the
consumer's pop only shifts the buffer. Three entries sustain one pop per cycle
with the one-cycle read latency. A write goes straight into the buffer while
the RAM part is empty and the buffer has room, and into the RAM otherwise.

The walker free list registers each returned index before its RAM, because
the index is read from the head table or a walker array in the same cycle.
The count includes that register, so an index read in cycle *c* is counted
from cycle *c* + 2. The pop-filled free list of ``jf_qm`` fills its four
prefetch registers from its RAM in the same way. Its RAM controls depend on
the list count, the prefetch fill and the freed index, which is registered
on arrival from ``aft_free_index``, and never on the allocation of the same
cycle.

7.4 Counter tables
------------------

Each per-queue counter (drops and pops) sits in its own
``jf_regs_count_table``. It holds the counter table, which the counter
updates read and write, and a read copy for the AXI4-Lite side, which gets
the same writes. A word holds the counters of two queues, the even queue in
the low half. At full size each array is 64 banks of ``fakeregfile_128x64``
that placement spreads across the die. Every address and enable of both
arrays is therefore driven straight from a register of the table, and both
read outputs drive a register before any other logic. The bank select inside
the wrapper is registered as well (section 7.1).

The stages of a counter update are listed below.

====== ==================================================================
Stage  Work
====== ==================================================================
C0     event register, table read
C1     table word out of the banks, word matches against the writes ahead
C2     table word registered, forwarding, 32-bit add
C3     write register, which writes the table and the copy
C4, C5 the words written one and two cycles earlier, kept for forwarding
====== ==================================================================

The read in C0 misses the writes of the three events just ahead, which are
in C1 to C3 at that time. In C2 their words sit in the C3, C4 and C5
registers, and the youngest one of the same word replaces the table word.
The matches are compared in C1 and registered, so C2 holds only a 4-way
select ahead of the add. Events of one queue or of the two queues of a word
in consecutive cycles therefore count exactly. The initialization sweep
writes its zero words through the C3 register and gates events off until it
ends.

A counter read (QDROPS, QPOPS) asserts ``count_read`` three cycles after its
read address handshake in cycle *a*. The table registers the address (R0),
reads the copy in the next cycle and registers the copy word as it leaves the
banks (R2). The counter of the queue is selected from that register, and the
AXI4-Lite read data register takes it in the next cycle, so the read data is
valid in cycle *a* + 7 whatever the traffic. An event seen at the port of
``jf_regs`` in cycle *s* is written into the copy in cycle *s* + 4. The copy
read issued in cycle *a* + 4 therefore includes every event seen up to cycle
*a* - 1, as section 10.4 of the interface specification requires.
