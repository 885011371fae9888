===========================
Jarafuel-PIFO tree
===========================

1 Organization
==============

``jf_tree`` holds up to 21,844 entries in a 4-way heap of seven levels. Level
*L* has 4^\ *L* nodes of four slots, and every node is kept sorted by key, so
slot 0 holds the node minimum. Levels 0 to 2 are flip-flops and resolve an
operation in the cycle it is issued. Levels 3 to 6 sit in RAM and are updated
by a wave that moves down one level per cycle. The small build
(``JF_CFG_SMALL``) is the same RTL with two ways and three levels, of which
level 2 is in RAM.

The modules of the tree are listed below.

===================== =======================================================
Module                Content
===================== =======================================================
``jf_tree``           op decode, young entry, outputs, the mirror of level 3
                      heads, the RAM levels and their forwarding
``jf_tree_ff``        flip-flop levels and the issue to the first RAM level
``jf_tree_level``     one RAM level: node array, head array, read and write
                      stages, bypass, node update
``jf_tree_ahead``     forwarding of heads that a RAM level computes in the
                      cycle in which the level above needs them
``jf_tree_node``      sorted node update, one slot out and one entry in
``jf_tree_cmp``       key comparator with the clamp outcome
``jf_tree_argmin``    child with the smallest subtree counter
``jf_tree_mode_copy`` one copy of the SP mode register
===================== =======================================================

1.1 Node word
-------------

A node word holds four slots and four subtree counters, in the fields below.
The counters are indexed by child, not by slot, so a re-sort moves entries and
tags but never a counter. A free slot always names a child whose counter is
zero.

========= ================ =============================================
Field     Bits             Content
========= ================ =============================================
entry     4 x 47           {key, queue, generation, index}, slot order
valid     4                slots in use, always a prefix
tag       4 x 2            child node of each slot (not stored at level 6)
counter   4 x *C*\ (*L*)   entries below each child (not stored at level 6)
========= ================ =============================================

The counter width *C*\ (*L*) holds the capacity of one child subtree. The
sizes of the full build are listed below.

===== ====== ====== =========== ========= =======================
Level Nodes  Kind   *C*\ (*L*)  Node word Head copy
===== ====== ====== =========== ========= =======================
0     1      flops  13          252 bits  none
1     4      flops  11          244 bits  none
2     16     flops  9           236 bits  none
3     64     RAM    7           228 bits  64 heads in flip-flops
4     256    RAM    5           220 bits  4 arrays of 64 x 47
5     1,024  RAM    3           212 bits  4 arrays of 256 x 47
6     4,096  RAM    none        192 bits  4 arrays of 1,024 x 47
===== ====== ====== =========== ========= =======================

Each RAM level keeps its node array and the head (slot 0 entry) of every
node in ``jf_ram_1r1w`` instances. The head copy of a level is split into one
array per child position, so a node and its three siblings are read in one
cycle. Level 3 keeps its heads in flip-flops only, so the flip-flop levels
read them without a RAM access.

Memories are not reset and need no initialization. A node whose parent
counter is zero is read as empty, with tags 0 to 3 and zero counters,
whatever its array holds. Flip-flop state is reset.

2 Operations
============

2.1 Order
---------

Keys are ordered as in the interface specification, section 5.1, and
``tree_sp_mode`` is registered inside the tree, because the policy only
changes while the tree is empty. Each flip-flop level, each RAM level, each
level of ``jf_tree_ahead`` and the root outputs have their own copy of that
register, so that no one flip-flop drives every comparator. Each copy is an
instance of ``jf_tree_mode_copy``, whose register carries the ``keep``
attribute, because synthesis would otherwise merge the copies into one.
The flip-flop levels compare the inserted key before the clamp, and its clamp
outcome overrides the result late in the cycle. The RAM levels compare the
clamped key of ``tree_op_entry`` with the outcome, which travels down beside
it. A LOW key sorts ahead of and a HIGH key behind every entry of its class. A
new entry sorts behind entries with an equal key.

A PUSH compares ``tree_op_push_key``. A POP or REPLACE may insert the waiting
head arrival or the refill, and the tracker knows which only late in the
cycle, so every compare of the inserted key on the head path is made for
``tree_op_push_key`` and for ``tree_op_refill_key``, each with its own clamp
outcome, and ``tree_op_refill`` selects the results. The compares of the
inserted key with the forwarded heads of the first RAM level (section 3.2)
are made without the clamp. The select passes the raw result and whether the
chosen head is of the key's class (always true outside SP), and the outcome
is applied after it, which takes the late outcome of a refill off the select
chain.

2.2 Node updates
----------------

Every operation changes at most one node per level, on one path. The path
and the change at each node are listed below.

======== ====================== ===============================================
Op       Path                   Change at each node on the path
======== ====================== ===============================================
PUSH     child with the         A node with a free slot takes the entry and
         smallest counter       ends the push. A full node keeps the smaller of
                                the entry and the slot heading the chosen child,
                                passes the larger down and counts one more
                                entry in that child.
POP      child of slot 0        Slot 0 leaves for the level above and the head
                                of its child takes its place. The counter of
                                that child drops by one. An empty child leaves
                                a free slot and ends the pop.
REPLACE  child of slot 0        As POP, except that the new entry settles in
                                the first node whose child is empty or has a
                                larger head. Counters stay.
======== ====================== ===============================================

A slot entry that is passed down to its own child is placed in slot 0 of
that child without a compare, because heap order makes it the smallest
entry there. The smallest-counter child of every flip-flop node is kept in a
register, and ties go to the lowest child.

Each flip-flop level computes its node update for a POP or REPLACE twice, once
with the head of the child moving up and once with the node as the operation
leaves it otherwise. The decision whether the head moves up (for a REPLACE,
the compare of the new entry with that head) selects the result, so the node
update does not wait for it. At level 2 that compare may come from the
forwarded-head select of section 3.2.

2.3 Young entry
---------------

An entry inserted in cycle *t* is young in cycle *t* + 1. ``tree_first_young``
is set when the inserted entry landed in root slot 0. At that time the insert
also records where the former minimum went: root slot 1, or slot 0 of the
child below the young entry. ``tree_second_entry`` and ``tree_pop_entry``
read that place directly, and a POP or REPLACE in cycle *t* + 1 removes the
entry there. A REPLACE whose entry is smaller than the young head takes the
young head's slot, and the young head moves into the child in place of the
removed entry. Otherwise ``tree_second_entry`` is the smaller of root slot 1
and the head below root slot 0, with ties to root slot 1, which is the entry
the root re-sort puts first after a pop.

3 Timing
========

3.1 Schedule
------------

An operation issued in cycle *t* updates levels 0 to 2 in cycle *t* and level
*L* of the RAM levels in cycle *t* + *L* - 2. Each RAM level has a read stage,
a compute stage and a write stage, as listed below for level *L*.

============= ================================================================
Cycle         Work
============= ================================================================
*t* + *L* - 3 The level above knows the branch and issues the read of the node
              and of the four child heads below it, whatever the operation.
*t* + *L* - 2 Compute: node update, counter update, branch of the next level.
*t* + *L* - 1 Write stage: node and head arrays are written.
============= ================================================================

A read takes the data of the write stage when it reads the node being
written in the next cycle, and the data of the previous write when it reads
the node written in its own cycle, because the arrays return old data on a
read of the address being written.

3.2 Forwarding between levels
-----------------------------

When two operations follow each other down one path, the later one needs, in
its compute cycle at level *L*, the head of the child that the earlier one is
computing at level *L* + 1 in that same cycle. ``jf_tree_ahead`` supplies that
head. The new head of every RAM node being computed is one of four values at
its own level or below: slot 0, slot 1, the operation's entry, or the head
read from the array. All candidates are compared with the entries and the
operation entry of every level above them in parallel, and the choice is then
made from the deepest level upward by selecting compare results, so the
forwarding adds one compare and a select chain. The last flip-flop level uses
the same result in place of the level 3 mirror.

The tree therefore accepts an operation in every cycle. ``tree_op_ready`` is a
register that is low in reset and in the first cycle after it.

3.3 Critical paths
------------------

The whole block was synthesized and timed with ``make synth`` (Yosys and
OpenSTA, full build with the RAMs on ASAP7 macros, slow corner, 2,778 ps,
ideal clocks, no wires) on the RTL of commit 2a5b7b5 (a working tree that
differed from it in white space and formatting comments only), once with
every module mapped on its own (``SYNTH_FLATTEN=none``, the default) and once
with every unit mapped as one module (``SYNTH_FLATTEN=units``), as the layout
flow maps the unit it lays out. No path fails in either. The worst path ending in each
unit is listed below (slack in ps, path of the second mapping).

========== ========== ========== ======================================================
Unit       none       units      Worst path ending in the unit
========== ========== ========== ======================================================
jf_tree    +259.9     +217.3     next-word macro read in ``jf_qm``, refill clamp in
                                 ``jf_aft``, refill compare and level 2 node register
                                 in ``jf_tree_ff``
jf_rank    +709.2     +1,004.6   entering rank register of ``jf_aft``, window base in
                                 force, WFQ start and finish compare, stage 4 rank
jf_deq     +867.9     +768.5     ``mac_credit_count`` input, grant register
jf_qm      +1,372.8   +1,088.3   root entry register of the tree, candidate select,
                                 next-word macro read enable
jf_aft     +1,164.6   +1,108.4   next-word macro read, refill clamp, entering rank
                                 register
jf_regs    +1,117.3   +1,208.7   next-word macro read, clamp outcome, clamp counter
                                 event register
jf_reclaim +1,348.3   +1,200.2   queue manager register, held entry count
outputs    +1,463.6   +1,525.3   FIFO read pointer, ``m_rsp_tdata`` or ``m_deq_tdata``
========== ========== ========== ======================================================

The block takes 449,914 cells and 603,751 um2 in the first mapping and
420,489 cells and 600,917 um2 in the second, of which the tree takes 205,889
and 186,029 cells. At commit aa342ac the second mapping failed by 129.7 ps on
a path that left the rank window's register pair, passed the pick compare,
the clamp in ``jf_aft`` and the entering rank, and returned into the live
count of the window in the same cycle. The rank engine now registers what it
observes and the tracker registers the entering rank, so no path leaves a
unit and returns to it within a cycle, and the rank engine sends the clamp
registers only (microarchitecture document, section 5.5). At commit 16aef3d,
before the SP class tests of the clamp were formed for every class, the two
mappings gave +99.6 and +105.7 ps. Packing narrow arrays several entries to a
macro row (microarchitecture document, section 7) cut the area from 825,474
um2 at commit 5883d5f.

The refill key no longer waits for the payload read. The SRPT key is the
enqueue units less the head mark, both read in ``jf_aft``, and the refill
decision picks between two finished updates of each flip-flop level node
(section 2.2). The worst paths into the flip-flop levels start at the next-word
read, and the clamp outcome of the refill key, the sign of one 32-bit sum
against each bound, follows it before the late override in the tree. Every level keeps its own copy of
the SP mode register, so no single register drives the comparators of the
whole tree.

The margin of about a tenth of the period that wires will need (about
280 ps) is not reached on the paths into the flip-flop levels, by 20.1 ps in
the first mapping and 62.7 ps in the second. The earlier figures were +52.3 ps
(``none``, commit 5883d5f) and -107.8 ps (``units``, commit 09c9d17).
