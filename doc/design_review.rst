===========================
Jarafuel-PIFO design review
===========================

1 Scope
=======

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the plan. They traced concrete
cases through it, including operations that meet on one queue, full queues,
errors and resets in mid-operation, and recomputed its budgets. A second review
of the plan added six cases. Each finding below gives the failing case, its
severity, the fix or the reason for none, and the test or run that covers it.
Test names refer to doc/verification.rst.

2 First review
==============

The first review reported the findings in the table below.

== ================================================== ======== ============================================ ==========================
#  Failing case                                       Severity Fix                                          Covered by
== ================================================== ======== ============================================ ==========================
1  Enqueue of a queue's second descriptor is in        serious  The enqueue commits in E4. A pop sees         (pending)
   flight while the pop of its last descriptor                  enqueues committed before its decision
   decides, so the queue is left backlogged with                cycle, and an enqueue is ordered after
   no tree entry                                                every pop decided up to its commit cycle,
                                                                with a same-cycle fix-up in E5.
2  Every beat opens a new queue, so pushes and pops   serious  Push FIFO with an almost-full that lowers     (pending)
   need two operations per cycle                               ``s_enq_tready``. A pop that empties its
                                                               queue or drops a stale entry takes a
                                                               waiting push as a REPLACE.
3  A window base taken from the last pop clamps every serious  The base is the smallest key in the tree,    (pending)
   key to a stale value after reset or an idle gap             and the first key into an empty tree sets
                                                               it.
4  A pop skips a young entry and the base moves past  serious  The base includes young entries, and an SP   (pending)
   it, so the modular compare stops being transitive           class base is lowered to a skipped young
                                                               round.
5  Payload in two one-port banks runs out of one      serious  The payload is one 1R1W array.               (pending)
   bank under skewed pops
6  Disable races leak entries or leave a reclaim that serious  The disable is a token that commits in E4,   (pending)
   never starts                                                pops in the commit cycle are stale, and a
                                                               zero snapshot starts no walk.
7  Push waves read a RAM level one cycle after pop    serious  Every op computes level L in cycle           (pending)
   waves, so two reads meet on one array                       t + L - 2, with node and head arrays.
8  The walker yields to pops and never advances       serious  The walker fills a free list of its own.     (pending)
9  Three compare depths follow the next-word read on  serious  The clamp runs beside the path compare and   (pending)
   the replace path                                            its outcome selects the result.
10 Minima coming up one path pop at one every two     serious  (see section 3, case 5)                      (pending)
   cycles
11 SRPT keys saturated at 65,535 look behind the base minor    Saturation at 2^15 - 1.                      (pending)
12 An idle WFQ queue keeps a finish tag far ahead     minor    A head arrival starts at the base, and tags  (pending)
                                                               are 32 bits wide.
13 Free plus queued is one short on every pop         minor    The invariant counts entries in flight.      (pending)
14 Register reads and the disable snapshot have no    minor    A per-queue access takes an enqueue slot,    (pending)
   free RAM port under traffic                                 and counters are read from a copy.
15 Reclaim records and the walk queue are missing     minor    Added to the storage plan.                   (pending)
   from the storage table
== ================================================== ======== ============================================ ==========================

3 Second review
===============

The second review reported six cases against the plan. The table below gives
the fix that the specification now carries.

== ================================================== ======== ============================================ ==========================
#  Failing case                                       Severity Fix                                          Covered by
== ================================================== ======== ============================================ ==========================
1  Keys below the current minimum are raised to it,   serious  The low bound is the highest key admitted    (pending)
   so ranks 50 and 20 pushed after 100 leave in the            since the tree was empty minus 2^15 - 1,
   wrong order                                                 so a lower key is kept and becomes the new
                                                               minimum.
2  A deep queue's 16-bit ranks wrap before they are   serious  Ranks are stored 32 bits wide in the next    (pending)
   clamped and the queue starves the others                    words, the window registers are 32 bits,
                                                               and only the entering key is truncated.
3  An SP queue returning from idle waits thousands of serious  A head arrival takes the class round plus    (pending)
   rounds                                                      one, and rounds are 29 bits wide.
4  The SRPT key grows as the remaining work shrinks   serious  The key is the remaining backlog, computed   (pending)
                                                               when the entry enters the tree.
5  Top-class queues under one subtree pop at half the serious  (pending)                                    (pending)
   required rate
6  A disabled low-priority queue is never reclaimed   serious  The walk starts at the disable from a head   (pending)
   and a re-enable hangs the register bus                      table. A re-enable completes at once and is
                                                               held until the walk ends.
== ================================================== ======== ============================================ ==========================
