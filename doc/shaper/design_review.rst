=====================================
Jarafuel-PIEO shaper design review
=====================================

1 Scope
=======

The shaper's plan was reviewed before design work by a reviewer who had no
part in it and worked only from the requirements and the plan. The
specification that the designers then wrote departs from the plan in the
points of its microarchitecture (Jarafuel-PIEO shaper microarchitecture,
section 10), and those changes were reviewed again in the same way. Each
finding below gives the failing case, its severity, the fix or the reason for
none, and the test that covers it. Top-level tests (``shp_*``) run the model
of ``dv/shaper/model`` through ``jf_shp_top`` and the list's tests
(``pieo_*``) run the list alone against its own model, both under
``make test``. A name without a build runs in the small build unless the
table says otherwise.

2 Review of the plan
====================

The review of the plan reported the findings below.

== =========================================== ======== =========================================== ================================
#  Failing case                                Severity Fix                                         Covered by
== =========================================== ======== =========================================== ================================
S1 Halving a full sublist cannot keep every    serious  A full target passes its last entry to the  shp_dr_s1_pool_pattern (full,
   adjacent pair above 64 entries, so legal             next sublist, or to a new row when the      4,096 entries in 126 rows),
   rank patterns empty the row pool near 2,870          next is full, and a removal merges. The     pieo_full_fill and the list
   entries                                              list's checker asserts the pair rule.       checker's pair assertion
S2 Two ops per descriptor at one op per 4      serious  Targets set from the op budget (one every   shp_dr_s2_rate_lag,
   cycles cannot give one descriptor per 8              9 cycles), the row's smallest eligibility   shp_cc_all_queues (full),
   cycles, and a 64-entry minimum does not fit          time late by two cycles with the            shp_cc_elig_in_flight
   the op loop                                          eligible-left rule, and the lag stated
S3 A reinsert waiting while its queue is       serious  Every INSERT is matched against the flush   shp_dr_s3_reinsert_wrap
   disabled lands after the SCRUB pass and the          table and the scheduler's generation copy
   queue owns two entries after re-enable               as it issues, and dropped on a match
S4 Reset with time_ns bit 31 set makes a TAT   serious  A TAT valid bit, cleared by the sweep and   shp_dr_s4_tat_scrub,
   of 0 look 1.9 s in the future                        by the TAT scrub; an invalid TAT counts as  shp_cc_reset_bit31
                                                        the decision time
S5 An enqueue between a send and its TAT       serious  One in-order pacing pipeline with TAT       shp_dr_s5_tat_forward
   write reads the old TAT and leaves early             forwarding for head arrivals and sends
S6 Steps of 4,096 ns per cycle lose up to one  minor    Accuracy is specified and measured with     shp_dr_s6_pace_accuracy,
   step per descriptor                                  time advancing with the clock               shp_cc_rate_write
S7 A SCRUB pass misses entries moved between   minor    Every op clamps and matches the rows it     shp_dr_s7_flush_churn,
   rows by splits and merges                            writes, and a flush ends after a clean pass shp_cc_flush_moved
S8 The reinsert FIFO grows without bound       minor    An EXTRACT needs a reinsert credit too      shp_dr_s8_ha_burst
   during a burst of head arrivals
== =========================================== ======== =========================================== ================================

3 Review of the changed plan
============================

Design work found one more fault, S9, and the review of the specification
reported S10 to S17.

=== =========================================== ======== =========================================== ================================
#   Failing case                                Severity Fix                                         Covered by
=== =========================================== ======== =========================================== ================================
S9  An EXTRACT that also removes a flushed      serious  Only SCRUB, and an INSERT that would pass   pieo_small_random,
    entry can leave a pair at 64 entries (one            a flushed entry on, remove flushed entries, pieo_full_random with the list
    of 1, 64 and 1 around the target)                    so one removal per op and one merge keep    checker's pair assertion
                                                         the pair rule
S10 Row B, the neighbour, got no eligibility,   serious  Row B gets the same compares in S3 as row A shp_dr_s10_merge,
    lag or flush compare, so a merge could hide          in S2, feeding its eligible-left bit, its   pieo_small_directed (flushed
    a flushed entry and a pass-on could drop a           clamp and the seen flags                    entries moved by pass-on and
    neighbour's eligible-left bit                                                                    merge)
S11 A SCRUB takes the slot a lone queue's next  minor    A SCRUB waits for a slot that no INSERT or   shp_dr_s11_scrub_slot,
    op needs (20 cycles instead of 16), and the          EXTRACT needs, for at most 32 cycles, and   shp_lone_queue (both builds),
    9-cycle figure holds only on average                 the 9-cycle figure is stated over 256       shp_latency_idle (both builds)
                                                         cycles with a 12-cycle longest gap
S12 The SCRUB timer restarted at each SCRUB,    minor    The timer keeps a fixed 256-cycle grid      shp_dr_s12_empty_flush
    so passes stretched past the flush bound
S13 Ordinary ops set the seen flag before the   minor    Seen flags count only rows the current      shp_dr_s13_busy_row
    SCRUB reached a row, so flushes took three           pass has visited, never a removed entry
    passes
S14 Several flushed entries in one row need as  minor    A SCRUB that leaves a flushed entry in its  shp_dr_s14_shared_row
    many passes                                          row scrubs it again next time, and the
                                                         bound counts the repeats
S15 A rank pattern can move a flushed entry     minor    A flushed entry that would be passed on is  shp_dr_s15_flush_pattern
    into a visited row every pass                        dropped, and a merge keeps the higher row,
                                                         so flushed entries only move towards rows
                                                         the pass has not visited
S16 Several port rules were tied to cycles a    minor    The specification states how the decision   shp_dr_s16_queue_count,
    model cannot see, and QUEUE_COUNT lowered            time identifies the select cycle, when a    shp_main_path (register rules)
    under a backlogged queue had no outcome              write takes effect, and that QUEUE_COUNT
                                                         gates only new beats
S17 A SCRUB that found nothing might leave its  minor    A SCRUB always rewrites its row with the    shp_dr_s17_starved_row,
    row unclamped, so a starved row's times              clamp                                       pieo_small_time, pieo_full_time
    alias into the future after 2.1 s
=== =========================================== ======== =========================================== ================================

The reviewer also worked through INSERTs into full sublists at both ends of
the pointer array, merges at 65 on both sides, equal ranks across a
boundary, the read bypass with a freed and a new row, a disable with the
queue's entry in each place it can be, a generation wrap, re-enable while
flushing, beats around the pop of a queue's last descriptor, and the budgets
without a SCRUB, and found that each held.

4 Review of the scheduler arbitration
=====================================

The scheduler no longer alternates INSERTs with EXTRACTs and head arrivals
with reinserts. A gap of two ops between EXTRACTs is allowed after three gaps
of one, a reinsert is forced while the 8 reinsert credits are spent, and the
head-arrival bound became *a* + 1,275 (*a* + 2,535 in the small build). The
flush of a queue that holds no descriptor at its disable now ends with its
walk. The change was reviewed by a reviewer who had no part in it and worked
from the requirements, the interface specification (sections 6 and 7) and
the plan (Jarafuel-PIEO shaper microarchitecture, sections 4, 6, 8 and 10).
Rule numbers are those of the scheduler's order of choice in section 4 of
the plan. The findings are listed below.

=== =========================================== ======== =========================================== ================================
#   Failing case                                Severity Fix                                         Covered by
=== =========================================== ======== =========================================== ================================
S18 An empty EXTRACT takes a reinsert credit    serious  None needed. The RTL already returns the    shp_dr_s18_empty_extract (both
    that nothing returns, because it has no              reinsert credit of an empty result at once, builds), with a_ri_credit_home
    pop. A lone queue paced at 1,024 ns per              as it returns its output credit, and        in jf_shp_sched_chk
    descriptor, sent one beat just after each            shp_dr_s18_empty_extract sends every beat
    send, makes one empty EXTRACT per beat by            within 23 cycles of its TAT
    rule 4, and after 8 beats no EXTRACT is
    ever selected again
S19 Rule 1 puts an owed SCRUB ahead of a        minor    None needed. In the RTL an owed SCRUB takes shp_dr_s19_scrub_phase (both
    waiting INSERT whenever no EXTRACT waits.            no slot that an INSERT waits for during its builds, lone queue and idle beat
    A SCRUB due at *s* + 10 of a lone queue's            first 32 cycles, and                        started at every phase of the
    loop is on the bus for *s* + 11, the                 shp_dr_s19_scrub_phase measures 16 and 24   SCRUB grid)
    reinsert reaches S0 at *s* + 16 and the              cycles at every phase of the grid
    next send comes 20 cycles after the last.
    One due as a head arrival leaves P3 on an
    idle block puts its beat on ``m_deq`` at
    *a* + 25 instead of *a* + 24
S20 After 32 cycles a SCRUB needs a gap that    minor    None needed. In the RTL a late SCRUB opens  shp_dr_s20_scrub_no_insert
    may hold a second op, which needs three              any gap while a reinsert credit is left,    (full), with a_scrub_grid in
    gaps of one. From reset, with 2,048 queues           and shp_dr_s20_scrub_no_insert sees no run  jf_shp_sched_chk timing each
    of one unpaced descriptor loaded under               of EXTRACTs longer than 300 cycles          SCRUB from its grid point
    PAUSE, EXTRACTs follow each other every 4
    cycles with no INSERT, so no SCRUB is
    taken for 8,192 cycles instead of 44 and a
    running flush overruns its bound
S21 The rate of section 6.4 is stated as sends  minor    The rates are stated for EXTRACTs selected  shp_cc_rate_competing (full,
    whenever eligible entries wait. With 8               while PAUSE is clear and the output FIFO    four seeds)
    queues disabled while their entries hold             has a credit
    the smallest ranks, 8 of the 28 decisions
    of a window are stale pops and send
    nothing, and PAUSE or ``m_deq_tready`` low
    stops sends altogether
S22 Section 6.4 says a SCRUB is always the      minor    A gap of two that holds a SCRUB has it as   jf_shp_sched_chk (gap rule),
    first of two ops between decisions. While            its first op                                shp_cc_rate_competing (full,
    the credit is spent, the gap that serves a                                                       four seeds)
    head arrival is that INSERT and a
    reinsert, with no SCRUB
=== =========================================== ======== =========================================== ================================

The reviewer also worked through the cases below, and each held.

* The budget while the reinsert credit is spent gives gaps of 12, 8, 8 and 8
  cycles, so every 252 cycles hold 28 decisions and no gap exceeds 12 cycles.
  Twenty-eight gaps could hold one more gap of two before a window of 256
  cycles fell to 27 decisions.
* A SCRUB on its grid takes a gap of two at most 36 cycles after its grid
  point while the credit is spent, and a forced reinsert always closes that
  gap.
* A stale INSERT dropped as either op of a gap, PAUSE set and cleared with the
  count kept, the output FIFO credit running out and a reset in mid-traffic
  left no gap of more than two ops while eligible entries waited.
* The head-arrival bound recomputed from 28 entries ahead, one turn every 36
  cycles and 6 SCRUBs in the wait (41 in the small build) gives *a* + 1,275
  and *a* + 2,535.
* A reinsert is taken in every gap while the credit is spent, and at most 6
  wait ahead of it otherwise, so it is visible by *s* + 100 and *s* + 135
  respectively, within *s* + 144.
* With head arrivals only, reinserts only, or both saturated for a long time,
  no op kind starves. Head arrivals get about 6 turns in 256 cycles in the
  last case, and ``sched_ha_room`` holds the enqueue stream without a loss.
* A queue counted empty at its disable owns no entry and has no INSERT in
  flight. A head arrival is counted from its commit, and a reinsert is made
  only by a pop at *s* + 6 that leaves a descriptor counted, so a disable
  after either sees a count of at least one.
