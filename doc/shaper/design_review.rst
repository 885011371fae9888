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
