===========================
Jarafuel-PIFO design review
===========================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the plan. They traced concrete
cases through it, including operations that meet on one queue, full queues,
errors and resets in mid-operation, and recomputed its budgets. A second review
of the plan added six cases, design work found two more faults in the
contract, and the tree's same-cycle head forwarding, which replaced the plan's
one-bubble rule, was reviewed in the same way. Each finding below gives the
failing case, its severity, the fix or the reason for none, and the test or
run that covers it. Test names are those of the verification document
(Jarafuel-PIFO verification, section 4), and each runs under ``make test``.
Where another target covers a finding, the table names it.

2 First review
==============

The first review reported the findings in the table below.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  An enqueue of a queue's second descriptor is serious  The enqueue commits in E4. A pop sees       corner_enq_last_pop, qm_small
   in flight while the pop of its last                   enqueues committed before its decision
   descriptor decides, so the queue is left              cycle, an enqueue is ordered after every
   backlogged with no tree entry                         pop decided up to its commit cycle, and
                                                         the same-cycle case is fixed up in E5.
2  Every beat opens a new queue, so pushes and  serious  A push FIFO whose almost-full lowers       rate_new_queue
   pops need two operations per cycle                    ``s_enq_tready``. A pop that empties its
                                                         queue or drops a stale entry takes a
                                                         waiting push as a REPLACE.
3  A window base taken from the last pop clamps serious  The base is the smallest key in the tree,  dr03_window_restart
   every key to a stale value after reset or             and the first key into an empty tree sets
   an idle gap                                           it.
4  A pop skips a young entry and the base moves serious  The base includes young entries, and an SP dr04_young_skip
   past it, so the modular compare stops being           class base is lowered to a skipped young
   transitive                                            round.
5  Payload in two one-port banks runs out of    serious  The payload is one 1R1W array.             dr05_store_full_skew
   one bank under skewed pops
6  Disable races leak entries or leave a        serious  The disable is a slot that commits in E4,  dr06_disable_race, corner_flush_root
   reclaim that never starts                             a pop in the commit cycle is stale, and a
                                                         zero snapshot starts no walk.
7  Push waves read a RAM level one cycle after  serious  Every op computes level L in cycle         dr07_push_then_pop, tree_full
   pop waves, so two reads meet on one array             t + L - 2, with node and head arrays.
8  The walker yields to pops and never advances serious  The walker fills a free list of its own.   dr08_walker_progress
9  Three compare depths follow the next-word    serious  The clamp runs beside the path compare and ``make synth``, README results
   read on the replace path                              its outcome selects the result.
10 Minima coming up one path pop at one every   serious  Heads computed in the same cycle are       sr5_sp_subtree_rate, section 5
   two cycles                                            forwarded between RAM levels, so the tree
                                                         takes one op every cycle.
11 SRPT keys saturated at 65,535 look behind    minor    Saturation at 2^15 - 1.                    dr11_srpt_saturation
   the base
12 An idle WFQ queue keeps a finish tag far     minor    A head arrival starts at the base, and     dr12_wfq_idle_return
   ahead                                                 tags are 32 bits wide.
13 Free plus queued is one short on every pop   minor    The invariant counts entries in flight.    dr13_free_accounting, jf_pifo_inv_chk
14 Register reads and the disable snapshot      minor    A per-queue access takes an enqueue slot,  dr14_reg_under_traffic
   have no free RAM port under traffic                   and counters are read from a copy.
15 Reclaim records and the walk queue are       minor    Listed in the storage table of the         ``make elab`` array check
   missing from the storage table                        microarchitecture document (section 7).
== ============================================ ======== ========================================== ===================================

3 Second review
===============

The second review reported six cases against the plan. Each held for the
plan, and the table below gives the fix that the specification now carries.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  Keys below the current minimum are raised to serious  The low bound is the highest key admitted   sr1_host_order
   it, so ranks 50 and 20 pushed after 100               since the tree was empty minus 2^15 - 1,
   leave in the wrong order                              so a lower key is kept and becomes the new
                                                         minimum.
2  A deep queue's 16-bit ranks wrap before they serious  Ranks are stored 32 bits wide in the next  sr2_wfq_alternate
   are clamped and the queue starves the others          words, the window registers are 32 bits,
                                                         and only the entering key is truncated.
3  An SP queue returning from idle waits        serious  A head arrival takes the class round plus  sr3_sp_idle_return
   thousands of rounds                                   one, and rounds are 29 bits wide.
4  The SRPT key grows as the remaining work     serious  The key is the remaining backlog, computed  sr4_srpt_remaining
   shrinks                                               when the entry enters the tree.
5  Top-class queues under one subtree pop at    serious  Same fix as first-review finding 10.       sr5_sp_subtree_rate
   half the required rate
6  A disabled low-priority queue is never       serious  The walk starts at the disable from a head  sr6_sp_disable_reclaim
   reclaimed, and a re-enable hangs the                  table. A re-enable completes at once and
   register bus                                          is held until the walk ends.
== ============================================ ======== ========================================== ===================================

4 Found during design
=====================

Design work on the reviewed contract found the faults below, which were fixed
in the specification and the RTL.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  Stale entries leave the tree in key order.   serious  Each generation keeps its own stale bit,    qm_stale_order, qm_small
   With a 2-bit count of stale entries, three            and an enable is refused while the
   newer stale entries can leave before an               generation that the next disable moves to
   older one, the generation wraps, and the              still has a stale entry.
   older entry reads as live
2  A flush record that waits behind others for  serious  The walker counts waiting records per push  reclaim_full, reclaim_small
   more than 128 pushes compares its 8-bit               FIFO slot instead of storing a stamp.
   stamp the wrong way and stalls the walker
== ============================================ ======== ========================================== ===================================

5 Review of the tree's head forwarding
======================================

The same-cycle head forwarding between RAM levels changed the architecture, so
it was reviewed by a reviewer who had no part in it. No case was found in
which the tree returns a wrong result. Finding 3 is open. The full tree is
too large to lay out on the machines used, so this path is timed before
placement only. The full-size runs of the smaller units with macros missed
the clock on the wires to and from their banks (Jarafuel-PIFO verification,
section 13.3), so the register named in its fix is likely to be needed.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  Minima rising up one path through every RAM  major    Chain streams fill the tree in preorder,   tree_full
   level make a four-deep forwarding chain               so the minima come up one path to level
   (level 5 to level 2). In 2.4 million cycles           6. The tree checker counts every chain
   of the tree testbench it occurred 0 times,            depth, and the test fails on a depth
   the three-deep chain 5 times, so the                  not reached. Chains from level 6 and
   deepest forwarding is not verified                    level 5 to level 2 occur tens of
                                                         thousands of times.
2  The same-path stream of the tree testbench   moderate The stream fails when fewer than 9 in 10   tree_full, rate_same_path,
   reported an op rate of 1.0 without                    pops meet their push in a forwarding       sr5_sp_subtree_rate
   confirming that it reached the pattern,               chain or the pairs take less than one op
   and the tree was ready in every cycle, so             per cycle, and the testbench fails when
   the figure could not fail                             ``tree_op_ready`` is not low in the first
                                                         cycle after a reset and high after it.
                                                         The top-level tests fail when fewer than
                                                         9 in 10 pops refill from the level-3 node
                                                         of the pop before, or on a cycle of the
                                                         window without a pop.
3  The forwarding path from a level-5 or        serious  None yet. The full tree has not been       open
   level-6 macro to the level-2 node register            placed. If it fails after placement, the
   holds 276 ps of slack before placement                forwarded level-3 head is registered.
   only (``make synth`` at commit ded9b91)
== ============================================ ======== ========================================== ===================================

6 Review of the clamp and pop-decision timing
=============================================

The timing work on the clamp and the pop decision changed how the window and
the inserted key reach the tree, although no operation moved by a cycle and
no rule of the specification changed. The changed plan was reviewed by a
reviewer who had no part in it and worked from the requirements and that plan
only. The findings are listed below.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  Testing a key against both registers of a    serious  The pick of the pair, which reads          tr1_window_far_key and rank_full
   lazy window pair and taking either result             registers only, selects the sign bit of    (which failed on the first form),
   is wrong for keys about 2^31 away: with               the register that the pair resolves to.    global window only. SP rounds
   base pair (0x800, 0x1000) and high 0x1000,            The SP class windows use the same form.    cannot be driven 2^28 apart at the
   the key 0x7FFF_8801 is clamped LOW instead                                                       ports, so the SP form is not
   of HIGH and pops first                                                                           reached by a test.
2  A push clamp taken from flip-flops one cycle serious  The push head's outcome is computed in the tr2_window_move_push
   ahead misses a window move of the previous            cycle of the insert, from the push FIFO
   cycle: after a push of 0x8FFF over 0x1000,            head, against the window of that cycle.
   the next head 0x0100 enters unclamped and
   the live keys span more than 2^15
3  The same-class flag of the late clamp        minor    The flag is set whenever the policy is not tr3_clamp_low_other_bits,
   override defined by the top key bits lets a           SP, and is class equality under SP only.   tree_full
   LOW key outside SP sort behind 0x8100
4  No timing budget after the change: by stage  serious  Timed by synthesis after every round of    ``make synth``, README results
   estimates the SP refill path still misses             fixes, and the SRPT backlog path that
   by about 100 ps                                       became the worst was restructured too.
== ============================================ ======== ========================================== ===================================

7 Review of the pop-path and RAM-control timing
===============================================

The timing work for the layout at full size changed the plan in three places.
The SRPT key of a refill is taken from a per-queue head mark instead of the
payload read, and the enqueue replica moved from ``jf_qm`` into ``jf_aft``. The
RAM FIFOs of ``jf_reclaim`` read ahead into an output buffer, so their RAMs
see registers only. Narrow arrays are packed several entries to a macro row.
A reviewer who had no part in the change worked from the requirements and the
changed plan only. The findings are listed below.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  The forwarded link word carried only index   serious  Every field of the link is forwarded,      pp1_srpt_link_before_pop (small
   and rank. Under SRPT, D commits behind C one          including the units of the next            and full)
   cycle before the pop of C, so the head mark           descriptor.
   takes stale units and the pop of D is keyed
   32,767 instead of its backlog
2  The plan wrote the moved enqueue replica     serious  The replica is written one cycle after the  pp2_enq_beside_other_pop, under
   straight from the commit bus, against the             commit from the registered bus, and the    every policy
   rule that the receiver registers that bus.            look-ahead forwards the commits of the two
   Registered, a commit of queue q in cycle c            cycles before the pop, the newer first.
   is missed by the pop of q's only other
   descriptor in c + 2, which then counts as
   the last, and q is left without an entry
3  The plan forwarded a head mark write that no minor    The mark is written into its array in the  pp3_srpt_same_queue_pops (small
   live pop can use, and left the write cycle            cycle of the op, which the next pop of the and full)
   that matters unstated. A registered write             queue, two cycles later at the earliest,
   keys the pop two cycles later 6 instead of 4          reads.
4  The fall-through of the read-ahead FIFO      serious  A RAM word that lands is placed behind the  reclaim_small, reclaim_full, with
   either overflowed the buffer and broke the            kept entries and a fall-through write      ``jf_reclaim_fifo_chk`` (order,
   order, or left it empty while the count               behind it, and a write falls through only  overflow, underflow, count)
   showed an entry, depending on how a read in           while the RAM part is empty and the
   flight is counted                                     buffer has room beside the read in flight.
5  Three buffer entries sustain one pop per     minor    None needed. The RAM wrapper keeps a read  reclaim_full, with the checker's
   cycle only with a read latency of one cycle.          latency of one cycle, and a bank register  one-pop-per-cycle property
   A register near the banks would cut the rate          would need a deeper buffer.
   to 0.75
== ============================================ ======== ========================================== ===================================

The reviewer also worked through back-to-back pops of one queue, an enqueue
that commits in the cycle of its queue's last pop, a stale pop that takes a
waiting head arrival, a flush of the root's queue with its pop in flight, and
a policy change on a drained tree, and found that each held. They are run by
pp3_srpt_same_queue_pops, corner_enq_last_pop, pp4_srpt_stale_replace,
pp5_srpt_flush_root and pp6_srpt_policy_change.

8 Review of the registered walker
=================================

The walker now follows each discarded list from both ends with registered
addresses and data. The change was reviewed by a reviewer who had no part in
it. The findings are listed below.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  A walk of 4 entries ends on a backward       serious  The start of a record loads the backward   reclaim_small, reclaim_full
   return in the cycle in which the next                 register with priority, because the last   (length pairs (4, 2), (4, 3),
   record starts. If the data of that return             return of a walk needs no further read.    (6, 2), (4, 4) and (6, 3) started
   wins the backward register over the tail                                                         in the cycle of the last return,
   of the new record, the new record returns                                                        return and allocation order), with
   an entry of the old list a second time in                                                        ``a_tail_data`` and
   place of its tail, the tail is never                                                             ``a_return_unique`` of
   returned, and the counts stay balanced                                                           ``jf_reclaim_chk``
2  The plan gave the added macros without their minor    Given in the microarchitecture document    ``make elab`` (2,074 macros)
   area, and the walker paragraph and the macro          (sections 5.3 and 7.2).
   tables of the microarchitecture document
   no longer held
== ============================================ ======== ========================================== ===================================

The reviewer also worked through lists of 1 to 6 entries, pops decided in the
cycle before and in the cycle of the disable commit, an enqueue fixed up in
E5 behind a popped last descriptor, the reuse of freed entries whose previous
index is stale, the write port of the walker free list and a full record
FIFO, and found that each held. The tail of a flush record is the same E4
tail that a beat of the queue in E4 links behind. These cases are run by
reclaim_small, qm_small (flush tail and previous indices against the queue
manager model), dr06_disable_race, corner_flush_root and
dr08_walker_progress. The look-ahead reads of the payload and the next word
were left as they are (microarchitecture document, section 5.2).

9 Review of the window that follows the tree a cycle late
=========================================================

The window update moved out of the cycle of the op, so that no signal leaves
the rank engine and returns to it in the same cycle. The rank engine
registers the observed ops and the root, the tracker registers the clamped
rank of every entering entry, and the clamp tests each key against the
window registers widened by the entry of the previous cycle. The changed
plan was reviewed by a reviewer who had no part in it and worked from the
requirements and that plan only. The reviewer worked through a pop of the
minimum in the cycle a clamped key enters, the first key after the tree
empties, a young entry skipped by a pop in the cycle after it entered, two
clamped entries at both edges in consecutive cycles, keys across the 16-bit
wrap at the window edge and a policy change on a drained tree, and found
that each held the window invariant with exact 16-bit and 13-bit compares.
The findings are listed below.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  Pops of 100 and 200 in consecutive cycles,   minor    None in the design, because the window in  rv1_window_lag_global (the
   then a key of 32,900 over 32,000: the                 force is never wider than the tree allows. ``clamp_by_lag`` cover of the
   window in force still has base 100, so the            The interface specification, section 7,    model), rank_full and rank_small
   key is clamped HIGH to 32,867 where the               states the lag, including a class whose    (covers of global and SP clamps
   released rule left it alone. Under SP a               last entry popped in the cycle before,     made only by the lag and of an SP
   class whose last entry popped in the cycle            and the model follows it.                  clamp against an emptied class)
   before is not yet empty, and its next key is
   clamped against the old rounds
2  A wide rank exactly 2^16 below the floor is  minor    The specification counts every entering    rank_full and rank_small (covers of
   clamped LOW with its 16-bit key unchanged,            wide rank outside the window, whatever its clamps that leave the key or round
   and the released text did not say whether             key, and states that the SRPT saturation   unchanged), cl4_clamp_counter (SRPT
   CNT_CLAMPS counts it, nor that the SRPT               is not a clamp.                            counter holds)
   saturation is no clamp
== ============================================ ======== ========================================== ===================================

The reviewer noted that a policy change on a drained tree holds by zero
cycles of margin if the window update took the policy from an earlier stage
than the POLICY register. The rank engine registers the SP mode with the
observed op, so each op is taken in under the policy of its own cycle.

10 Review of the HOST unwrap reference
======================================

Under HOST, a beat committed while the global window is empty in force is
unwrapped against the oldest head arrival that has not yet entered the tree,
instead of against the base in force, which after the tree empties still
holds the frame of the last entry. The rank engine takes that head arrival
from the push FIFO head register of the tracker, from its own E5 register or
from the E4 commit, and picks by the registered empty state. The rule was
reached in two steps. Its first form took the newest rank committed with
ACCEPT and was reviewed by a reviewer who had no part in it and worked from
the requirements and the interface specification. The findings are listed
below. Finding 1 led to a second form, reviewed in the same way (section
11), whose findings led to the rule as built. The original case is run by
rv2_host_empty_window, with the second beat one, two and three cycles behind
the first, and rv2_host_window_control with four.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  After reset under HOST, with pops held off   serious  The reference is a head arrival that has   rv3_host_burst_backlog
   by credits, queue 1 commits host ranks                not yet entered the tree, which opens the  (both phases)
   0x0000, 0x6000 and 0xC000 in consecutive              window, so a backlogged rank never becomes
   cycles and queue 2 a head arrival of 0x2000           the reference and the beats of a burst are
   in the next. Queue 2 is unwrapped against             unwrapped in the frame that ``base_f``
   0xC000, a backlogged rank outside the                 takes when that entry enters.
   window, to 0x0001_2000, and is clamped HIGH
   to key 0x7FFF and counted in CNT_CLAMPS.
   The only live key is 0x0000, so 0x2000
   must enter unclamped, as it does one cycle
   later. Head arrivals alone drift in the
   same way (0x0000, 0x7000, 0xE000, then
   0x1000 is clamped HIGH from 0x0001_1000)
2  The plan forwards the rank of the beat       minor    Only a head arrival committed with ACCEPT  rv4_host_refused_beat
   committing in E4, and a refused beat also             is forwarded or kept as the reference. The
   commits there. With the tree empty, queue 1           sum for each reference is formed in E3 and
   accepted at 0x0000, queue 5 (QCAP 0)                  picked at the E4 register, so the E4
   refused QUEUE_FULL at 0x9000 and queue 2 at           status does not reach the adder.
   0x7000 in consecutive cycles, a forward
   without ACCEPT unwraps queue 2 to
   0xFFFF_7000, which is clamped LOW to key
   0x8001 and pops ahead of queue 1. Against
   queue 1, 0x7000 enters unclamped
3  Queue 1 holds the only entry, key 0x0000,    minor    None in the design. The same lag exists    rv1_window_lag_global
   and its pop is decided in cycle p. Head               while the tree holds entries, and it
   arrivals of queue 2 at 0x7FF0 and queue 3             needs a key 2^15 from a minimum popped at
   at 0x8010 commit in p + 1 and p + 2. The              most three cycles before. The interface
   window in force during p + 1 still holds              specification, section 6, states that the
   the popped entry, so queue 3 is unwrapped             base in force during *c* - 1 does not take
   against base 0 to 0xFFFF_8010. Behind                 in the pops of cycles *c* - 3 to *c* - 1.
   queue 2 alone it is clamped LOW to key
   0xFFF1 and pops first, although it lies
   0x20 above the only live key
== ============================================ ======== ========================================== ===================================

The reviewer found that the change cures a second head arrival one to three
cycles behind a first, with ranks that straddle the antipode of a base left by
an earlier drain. The rule also held for a backlogged beat committed behind a
head arrival still in the push FIFO, keys across the 16-bit wrap and exactly
2^15 from the reference, a REPLACE that takes the last entry and inserts a
waiting head arrival, per-queue register slots between beats, a reset in
mid-traffic with a beat in the first cycle after it, and a policy change on a
drained tree. The reference used when a beat opens an empty tree is not
visible at the ports, because that beat enters unclamped with its host rank
as key and later ranks are unwrapped relative to it, so the reset value and a
value left by another policy are both correct. The clamp of the interface
specification, section 7.3, is unchanged and bounds each entering key
whatever its reference, so the findings change the order and the clamp count
but keep all live keys within half the window of the minimum.

11 Second review of the HOST unwrap reference
=============================================

The second form of the rule took the reference of a HOST beat committed
while the global window is empty in force from the first head arrival
committed since the window became empty in force, or from the newest head
arrival when none had. The rank engine was to keep both in registers,
forward the head arrival in E4 and pick by the registered empty state. A
reviewer who had no part in the rule worked from the requirements and the
interface specification, and found the faults listed below. In both cases the expected order follows from
comparing each key modulo 2^16 with the minimum when it enters.

== ============================================ ======== ========================================== ===================================
#  Failing case                                 Severity Fix                                        Covered by
== ============================================ ======== ========================================== ===================================
1  Queue 1 holds the only entry, key 0x0000,    serious  While the window is empty in force during  rv5_host_after_last_pop (phase of
   and its pop, decided in cycle p, uses the             c - 1, ref is the oldest head arrival      this finding)
   last credit. Head arrivals of queue 2 at              committed before c that has not entered
   0x0000, queue 3 at 0x7000 and queue 4 at              the tree before c - 1. The rank engine
   0xE000 commit in p + 1, p + 3 and p + 4. The          takes it from the push register of the
   window is empty in force from p + 2, so               tracker, else from the head arrival in E5,
   queue 2, which opens it in p + 3, is never            else from the one in E4. With none waiting
   the reference. Queue 3 is unwrapped against           the beat opens the tree itself, so no
   queue 2 as the newest, and queue 4 against            newest register is needed.
   queue 3 as the first, to 0x0000_E000, which
   is clamped HIGH to key 0x7FFF and pops last.
   It lies 0x2000 below the minimum 0x0000, and
   committed in p + 5 it is unwrapped to
   0xFFFF_E000, clamped LOW to key 0xF001 and
   pops first. Two head arrivals committed in p
   and p + 1 fail in the same way, the second
   as the newest
2  Queue 1 holds the only entry, key 0x0000,    serious  Same fix as finding 1, because the E5 head rv5_host_after_last_pop (phase of
   for its only descriptor, and its pop,                 arrival waits in the push register when    this finding), rank_small
   decided in cycle p, uses the last credit.             the window is empty in force. A newest
   Its next beat, at 0x7000, commits in p, so            register kept instead must also take the
   it becomes a head arrival in E5 and opens             head arrivals of E5, and the E4 beat,
   the tree in p + 2. A head arrival of queue 2          which is newer, wins when both write in
   at 0xE000 committing in p + 3 must be                 one cycle.
   unwrapped against it to 0x0000_E000 and
   enter unclamped behind it. The rank engine
   learns of head arrivals only from
   qm_head_pre_e4 and qm_commit_e4
   (Jarafuel-PIFO microarchitecture, section
   5.1), and head_pre is false for the E5 head
   arrival. The newest register keeps 0x0000,
   so queue 2 is unwrapped to 0xFFFF_E000,
   clamped LOW to key 0xF001 and pops first
== ============================================ ======== ========================================== ===================================

The second form held for the original case, in which queue 0 drains and head
arrivals at 32,000 and 33,000 commit one, two, three or four cycles apart. In
each spacing 33,000 is unwrapped against 32,000, enters unclamped and pops
second. It also held for the first two cases of section 10, for a head
arrival that opens the tree and is popped before a second one enters, for a
burst of head arrivals with backlogged beats of their queues between them, for
keys across the 16-bit wrap (0x0010 behind 0xFFF0) and for a key exactly
2^15 from the reference (0x8000 behind 0x0000, clamped LOW to key 0x8001 and
popped first, as with a window in force). A REPLACE that inserts a waiting
head arrival as the last entry leaves never empties the window in force, so
the base is the reference throughout. After a reset in mid-traffic the
reference is 0, and a beat in the first cycle after the sweep opens the tree
with its host rank as key. After a drain and a policy change the reference is
a rank of the old policy, which the opening beat does not show. The third case
of section 10 still fails as recorded there, because the window in force
during p + 1 still holds the popped entry and the rule does not apply.
