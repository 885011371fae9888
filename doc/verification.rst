==============================
Jarafuel-PIFO verification
==============================

1 Running the tests
===================

The checks run from the top of the repository. The continuous-integration
script ``.ci/run`` installs the Debian packages they need and runs
``make lint elab coverage formal mutants test``. Build products and logs are
written below ``build/``.

The make targets are listed in the table below.

============== ===============================================================
Target         Checks
============== ===============================================================
lint           Verilator ``--lint-only -Wall`` and slang ``-Wextra`` on the full
               and small builds, and on the full build with its RAMs tiled onto
               the ASAP7 macros. Every warning is an error unless
               ``rtl/lint_waivers.vlt`` waives it with a reason.
elab           Yosys elaboration of the full build (RAMs tiled onto the macros,
               which are black boxes) and of the small build. Any latch,
               combinational loop, undriven or multiply driven net fails it.
test           Every self-checking test below ``dv/``.
coverage       Line and branch coverage of the RTL and the cover points of
               section 5, from the runs of section 9.1 (section 9).
formal         Bounded SymbiYosys proofs of the tree and the whole block at small
               sizes (section 11).
mutants        Every one-line fault of ``dv/mutants/mutants.tsv`` that is still
               run, each applied to a scratch copy and run against its test
               (section 10).
synth          Full-size synthesis and timing at the slow corner, after
               fan-out buffering and with ideal wires. Reports go to
               ``build/synth/``. Not part of continuous integration.
pnr            The OpenROAD flow on one unit (``PNR_TOP=<module>``) of the
               small or full build (``PNR_SIZE=small`` or ``full``). It checks
               that every net is routed and every cell placed, that the router
               reports no DRC violation, that every endpoint is constrained and
               that setup and hold slack are 0 or more at both corners
               (section 13). Not part of continuous integration.
pnr_check      The checks of ``pnr`` alone, on the layout that an earlier
               ``make pnr`` left (section 13). Not part of continuous
               integration.
gls            Synthesis of the small build onto ASAP7 cells, with hierarchy
               kept or with every unit flattened (``SYNTH_FLATTEN=units``), two
               top-level tests of that netlist against the reference model in
               Verilator, and a reset of the netlist from unknown state in
               Icarus (section 12). Not part of continuous integration.
top-long       The small random tests at more seeds and cycles (section 4.5).
               Not part of continuous integration.
fidelity-sweep The EDF fidelity test on generated workloads (section 6.3). Not
               part of continuous integration.
============== ===============================================================

``JOBS`` sets how many tests are built and run at once (2 by default, the
number of cores in continuous integration).

1.1 Adding a test
-----------------

Every directory below ``dv/`` may hold a ``rules.mk``, which the Makefile
includes. The fragment appends test names to ``TESTS``, gives make rules for
the files the tests need, and sets the variables in the table below for each
test name *T*. Build products go to ``$(BUILD)/<directory>/``, and
``dv/ram/rules.mk`` is a complete example.

============= =================================================================
Variable      Meaning
============= =================================================================
T_DEPS        files the test needs, built by rules in the fragment
T_CMD         one command, run from the top of the repository, that runs the
              test
T_TIMEOUT     seconds before the run is stopped, 600 when unset
============= =================================================================

A test passes when its command exits with status 0 and prints a line that
starts with ``PASS`` and none that starts with ``FAIL``. A failed build, a
crash and a time-out are failures. Each result is printed as ``PASS <name>``
or ``FAIL <name>``, the output of every test is kept in
``build/results/<name>.log``, and ``make test`` ends with the lines
``N known failures run`` and ``N passed, N failed``. The target fails when a
test failed or when no test ran.

``VERILATOR_TEST_FLAGS`` holds the flags for a Verilator test build: a
binary with timing and assertions, and X values replaced by random ones.

1.2 Known failures
------------------

``dv/known_failures.txt`` lists tests that are known to fail, one a line: the
test name, then the reason. Such a test still runs. Its result is printed as
``XFAIL <name>`` and does not fail the run. When it passes, the result is
``XPASS <name>``, which fails the run until the line is removed.

2 Top-level testbench
=====================

The top-level testbench drives every port of ``jf_pifo_top`` from a C++
Verilator harness and checks every output against one transaction-level
reference model, written from the interface specification alone. Two bound
monitors report the tree operations and the per-queue commits of the
observation interfaces (interface specification, section 13) to the model
through DPI-C. Every bound checker under ``dv/sva`` is compiled in, and
assertions are on.

The sources are listed below.

========================================= ======================================
File                                      Content
========================================= ======================================
``dv/model/jf_model.cpp``                 reference model
``dv/model/jf_checker.cpp``               checkpoints and replay of open outcomes
``dv/top/jf_harness.cpp``                 port drivers, MAC model, protocol
                                          checks
``dv/top/jf_tests.cpp``                   directed, register, reset and random
                                          tests
``dv/top/jf_figures.cpp``                 decision rate, latency and fidelity
                                          tests
``dv/top/jf_tests_pop_path.cpp``          pop path and SRPT refill key tests
``dv/top/jf_tests_clamp.cpp``             key window clamp on the refill path
``dv/top/gen_fidelity.py``                generator of the fidelity workload
``dv/sva/jf_tree_mon.sv``                 tree operation and refill-path
                                          monitor, bound to jf_tree
``dv/sva/jf_qm_mon.sv``                   per-queue commit monitor, bound to
                                          jf_qm
``dv/tests/cases/fidelity_10q_1000p.txt`` fidelity workload (generated)
``dv/top/rules.mk``                       builds, test list, figure summary and
                                          fidelity sweep
========================================= ======================================

2.1 Builds
----------

The harness is built twice. The small build (``JF_CFG_SMALL``: 8 queues, 32
store entries, a 2-way tree of 3 levels) carries the directed, register,
reset and random tests. The full build carries the figures, the test with
every queue backlogged and the tests that need deep queues. Both are built
with ``--assert --x-assign unique --x-initial unique`` and run with
``+verilator+rand+reset+2`` and the test seed, so every register and memory
starts from values drawn from the seed. A test is run as
``build/top/<build>/Vjf_top +test=<name> +seed=<n>``, and ``+cycles=<n>``
sets the length of a random test.

2.2 Stimulus
------------

Every valid that the harness drives rises after a random gap and is held with
stable data until its transfer, and every ready it drives is random per
cycle, with phases from always ready to mostly stalled. AXI4-Lite address and
data are offered in either order, and idle buses carry random data. The MAC
model returns the units of each transferred beat after a random delay, holds
them all for a while, or drains the wire at 25 bytes per nanosecond and
returns credits as each packet leaves it. ``time_ns`` advances 2.778 ns per
cycle from a base that tests place near a wrap of the key. The key window
tests also move it forward by up to 2^38 ns between two beats, because the
specification states no limit on its steps. Resets fall at
random points in traffic, and every port then holds a request from the first
cycle after ``rst_n`` rises.

2.3 Checks
----------

The checks made in every test are listed below.

=============== ================================================================
Check           Rule
=============== ================================================================
Responses       one per accepted beat, in beat order, with the exact status
Dequeue beats   queue, length, handle and key of each beat in pop order, every
                descriptor once unless it was dropped or flushed
Pop order       each POP or REPLACE takes a visible entry whose key equals the
                smallest key among the visible entries
Keys            each inserted key and clamp outcome equals the model's rank
                and clamp for that descriptor
Tree operations a REPLACE for every live pop that leaves descriptors behind,
                a waiting head arrival taken by the REPLACE of a pop that
                empties its queue or is stale, head arrivals in commit order,
                exactly one live entry per enabled backlogged queue, live keys
                inside half the window
Push turns      no two pops in a row that both pass a head arrival waiting
                since two cycles after its commit
Store           no index held by two queued descriptors, STORE_FULL only when
                no entry is free by the 4-cycle rule
Output FIFO     popped beats never more than 8 ahead of the dequeue stream
Credits         a pop only while the balance is above zero under some allowed
                debit timing, the balance never below -768, units sent never
                above the limit plus the returns plus 768
Registers       configuration values exact, counters including every event
                before the read address handshake, status values equal to one
                the model held within 8 cycles before the request and its
                response
Per-queue       each commit matches its access, its status is the model's,
                and the response follows the commit within 4 cycles
Walks           each walk ends within its entries plus 96 cycles of the walker
                becoming free
Streams         valid held with stable data until the transfer, no ready
                following its valid within the cycle, ``s_enq_tready``
                following no input
Initialization  no ready and no valid until the sweep ends, then all four
                ready outputs high in one cycle, with every request held
                through initialization taken in that cycle
=============== ================================================================

3 Reference model
=================

3.1 Cycle order
---------------

The model advances once per clock and applies the events of a cycle in the
order below, which is the order of the specification.

1. Global register writes whose response was given in the previous cycle.
2. The per-queue commit of the cycle, so a disable makes a pop of the same
   cycle stale.
3. The tree operation: the pop against the ideal PIFO and the queue's
   descriptors, then the insert, then the window registers.
4. The commit of the beat accepted five cycles earlier. Its cap check and
   rank count only pops decided before the cycle, while its head-arrival
   decision counts the pop of the same cycle.
5. Credit returns and debits.

3.2 Open store outcomes
-----------------------

A freed entry may be allocated from one to four cycles after its pop, so
STORE_FULL and ACCEPT can both be right for a commit close to a full store.
The model then assumes ACCEPT and keeps a copy of itself from before the
commit. A response of STORE_FULL restores the copy and replays every later
event with the other outcome.

A reset that arrives before the response leaves the outcome open for good,
and the interface specification (section 11) then requires one outcome per
beat that agrees with everything the block showed before the reset. When the
model found no error after the oldest open outcome, its branch stands.
Otherwise it replays the events from that outcome again, trying ACCEPT and
then STORE_FULL at every open commit it meets, and keeps the first branch
that finds no error (``open_outcome_at_reset_store_full``). When no branch
agrees, the test fails with the errors of the branch that accepted every
beat, and it also fails when the search needs more than 4,096 branches.
Every transfer before and after the reset is therefore checked. In
``rand_mix`` at seeds 1, 2 and 3 (commit 4540c7a) a reset met an open
outcome 5, 4 and 4 times, and 2, 1 and 0 of those needed a STORE_FULL
branch.

3.3 Readings of the specification
---------------------------------

Where the specification leaves a choice, the model takes the readings below.

=============================== ===============================================
Point                           Reading
=============================== ===============================================
SRPT backlog at a REPLACE       descriptors whose commit with ACCEPT came
                                before the pop cycle
QUEUE_COUNT of the small build  reset value and ceiling of 8
Global write effect             the cycle after ``s_axil_bvalid`` first rises
Waiting head arrival            certainly waiting from two cycles after its
                                commit
Credit debit                    any of zero to two cycles after the pop,
                                whichever matches the block throughout
CNT_POPS and QPOPS              transfers on the dequeue stream in
                                ``reg_pop_counters``, anything from transfers
                                to pop decisions elsewhere
SP round outside both edges     a round both below ``rh[k] - 4095`` and above
                                ``rb[k] + 4095`` is clamped to the low edge,
                                as the global window tests the low edge
                                first. It needs a round about 2^28 away and
                                is not driven.
=============================== ===============================================

4 Tests
=======

Every test below checks everything in section 2.3 and, in addition, the
point given in the table. Test names in ``make test`` are
``top_<test>_<build>_s<seed>``. The small build runs every test at seed 1
unless stated, and the random tests at seeds 1 to 3.

4.1 Corner cases of the requirements
------------------------------------

The corner cases named by the requirements are driven by the tests below.

=========================== ====== =============================================
Test                        Build  Point
=========================== ====== =============================================
corner_enq_last_pop         small  A second beat of a queue follows its lone
                                   first beat after every gap from 0 to 15
                                   cycles, so its commit sweeps across the pop
                                   of the first. Needs ``enq_meets_last_pop``
                                   at least 4 times.
corner_push_replace         small  Pushes and replaces back to back at full
                                   rate with keys near the minimum.
corner_push_replace_full    full   The same on 3,000 queues, so pushes descend
                                   the RAM levels. Fails when the tree never
                                   holds more than the 84 entries of its
                                   flip-flop levels.
corner_key_wrap             small  Host ranks around 0xFFF0 on both sides of
                                   the wrap, at and past both window edges, and
                                   EDF keys across the wrap of
                                   ``time_ns[21:6]``. Fails when no EDF key
                                   enters across the wrap (``key_wrap``).
corner_flush_root           small  A disable of the queue at the root commits
                                   from two cycles before to three cycles
                                   after its pop decision.
corner_all_queues           full   Every queue backlogged with two descriptors
                                   under each policy, with a pop in every
                                   cycle of 16,000.
=========================== ====== =============================================

The push that descends through a node which a replace is refilling cannot be
seen at the observation interfaces, so it is reached by stimulus and judged by
the pop order and keys only.

The key window is also driven where it moved in the cycle before a key
enters, so a clamp that leaves out the entry of the previous cycle, or takes
in a pop that the window in force does not yet hold, gives a different key.
Each case reads CNT_CLAMPS, and each test compares the model's clamp with its
own reading of the interface specification, section 7. A test fails when the
block did not put the moving insert and the entering key in consecutive
cycles, because the case then loses its point. ``rv1_window_lag_global``
drives the lag of the window in force behind the root.

=========================== ====== =============================================
Test                        Build  Point
=========================== ====== =============================================
tr1_window_far_key          small  The tree holds one key, a head arrival
                                   lowers the base or raises the high edge,
                                   and a key about 2^31 away enters in the
                                   next cycle. EDF ranks come from ``time_ns``
                                   jumps, 235 keys across the far band edges
                                   and the near edges on three anchors. WFQ
                                   finish tags of one queue reach 18 keys
                                   around the far edges as the REPLACE that
                                   follows the mover's push.
tr2_window_move_push        small  A head arrival raises the high edge to
                                   0x8FFF over 0x1000 (or lowers the base to
                                   0x0800), and the next head arrival enters
                                   in the next cycle by a PUSH, by the REPLACE
                                   of a stale pop or by the REPLACE of a pop
                                   of a last descriptor, with four keys on
                                   both sides of the moved edge. The credit
                                   return is swept until the pop falls in
                                   that cycle.
tr3_clamp_low_other_bits    small  Under EDF, live keys at 0x7F00 and 0x8100,
                                   at 0x7F00 and 0xFEFF, and across the 2^31
                                   and 2^32 wraps of the wide rank, then a key
                                   far below or far above. A key clamped LOW
                                   pops first and one clamped HIGH pops last,
                                   with equal keys in either order.
rv1_window_lag_global       small  Under EDF, six queues hold heads 1,000
                                   ticks apart and second descriptors 500
                                   ticks above the ceiling of the head two
                                   queues down, and pop one per cycle as
                                   REPLACEs, four times, once across the
                                   16-bit wrap. Needs ``clamp_by_lag`` (a
                                   clamp that a window which had taken in the
                                   pop of the previous cycle would not make)
                                   at least 8 times.
rv2_host_empty_window       both   Under HOST with CREDIT_LIMIT at 1, one
                                   descriptor (host rank 0) is popped and the
                                   tree is empty. A beat of queue 1 (host rank
                                   32,000) is accepted, and one of queue 2
                                   (33,000) follows 1, 2 or 3 cycles later,
                                   while the window is empty in force. Queue 1
                                   must leave first with key 32,000, then
                                   queue 2 with key 33,000, and CNT_CLAMPS must
                                   hold. Fails when the first PUSH falls
                                   before the cycle ahead of the second commit.
rv2_host_window_control     both   The same with the second beat 4 cycles
                                   behind, after the first PUSH has set the
                                   window in force.
rv3_host_burst_backlog      both   Under HOST with pops held as in
                                   rv2_host_empty_window, queue 1 commits host
                                   ranks 0x0000, 0x6000 and 0xC000 and queue 2
                                   a head arrival at 0x2000 in consecutive
                                   cycles. The beats must leave as queue 1
                                   0x0000, queue 2 0x2000, queue 1 0x6000 and
                                   queue 1 0xE001 (0xFFFF_C000 clamped LOW),
                                   with one clamp counted. Then head arrivals
                                   of queues 1 to 4 at 0x0000, 0x7000, 0xE000
                                   and 0x1000 must leave as queue 3 0xF001
                                   (0xFFFF_E000 clamped LOW), queue 1 0x0000,
                                   queue 4 0x1000 and queue 2 0x7000, with one
                                   clamp counted.
rv4_host_refused_beat       both   With pops held and the tree empty, queue 1
                                   is accepted at 0x0000, queue 5 (QCAP 0) is
                                   refused QUEUE_FULL at 0x9000 and queue 2
                                   follows at 0x7000 in consecutive cycles.
                                   Queue 1 must leave with 0x0000 and then
                                   queue 2 with 0x7000, and CNT_CLAMPS must
                                   hold.
rv5_host_after_last_pop     both   Queue 1 holds the only entry (0x0000), and
                                   one credit lets its pop fall in cycle *p*.
                                   Five resets. With queue 2 at 0x7FF0
                                   committed in *p* + 1, queue 3 at 0x8010 in
                                   *p* + 2 must leave first as 0xFFF1 with one
                                   clamp, queue 3 at 0x8010 in *p* + 3 must
                                   leave last unclamped, and queue 2 at 0x9000
                                   in *p* + 2 with queue 3 at 0x1000 in *p* +
                                   3 must leave as queue 3 0x1000, queue 2
                                   0x7FF0 and queue 2 0xFFF1 with one clamp.
                                   Queues 2, 3 and 4 at 0x0000, 0x7000 and
                                   0xE000 in *p* + 1, *p* + 3 and *p* + 4 must
                                   leave as queue 4 0xF001, queue 2 and queue
                                   3 with one clamp. Queue 1 at 0x7000 in *p*
                                   and queue 2 at 0xE000 in *p* + 3 must leave
                                   in that order unclamped. Fails when the pop
                                   or a commit misses its planned cycle.
=========================== ====== =============================================

The class windows of SP are not driven at rounds 2^28 away. A round of a
beat is at most one above the largest of ``rb``, ``rh``, the rounds in the
tree and ``last_round`` of every queue, and all of them start at zero, so a
round 2^28 away from a class window needs about 2^28 accepted beats. At the
small build's 50,000 cycles per second that is about 90 minutes of
simulation, far beyond a test's 300 seconds.

``sp_class_change`` (small build) moves a queue to another SP class after
about 6,000 rounds in its first one. Its next round then lies far above the
window of the new class and is clamped to the ceiling, which the test needs
to reach as ``sp_clamp_high``.

4.2 Design review findings
--------------------------

Each finding of the first review that can be shown at the ports has the test
below. Findings 9 (replace path timing) and 15 (storage table) cannot.

=== =========================== ====== =========================================
#   Test                        Build  Point
=== =========================== ====== =========================================
1   corner_enq_last_pop         small  as in section 4.1
2   rate_new_queue              full   every beat opens a new queue, at least
                                       0.5 pops per cycle
3   dr03_window_restart         small  EDF keys after reset with
                                       ``time_ns[21:6]`` at 40,000 are not
                                       clamped, and small SRPT jobs after a
                                       deep queue drained leave in size order
4   dr04_young_skip             small  pops that skip a young smaller entry,
                                       mixed with keys at the top window edge
5   dr05_store_full_skew        small  a full store with pops from one queue
                                       at a time
6   dr06_disable_race           small  disables, re-enables and cancels under
                                       traffic, then a full store and every
                                       walk ended
7   dr07_push_then_pop          small  a pop in the cycle after a push, at
                                       least 100 times
8   dr08_walker_progress        both   disable of a deep low-class queue under
                                       full-rate pops, walk time printed
10  rate_same_path              both   rate on minima that refill from one path
11  dr11_srpt_saturation        full   200 descriptors of 256 units, then small
                                       jobs leave first
12  dr12_wfq_idle_return        small  a WFQ queue returns after the others
                                       moved tags far ahead and is served
                                       within three of their packets
13  dr13_free_accounting        small  FREE_COUNT plus queued descriptors equals
                                       the store size, also after a flush
14  dr14_reg_under_traffic      small  per-queue accesses under saturating
                                       traffic answer within 24 cycles
=== =========================== ====== =========================================

4.3 Second review cases
-----------------------

The six cases of the second review have the tests below.

=== =========================== ====== =========================================
#   Test                        Build  Point
=== =========================== ====== =========================================
1   sr1_host_order              small  ranks 100, 50 and 20 held by credits
                                       leave as C, B, A
2   sr2_wfq_alternate           full   1,000 packets of A, then B at equal
                                       weight: no run of A longer than 3 in
                                       the 500 pops after the first pop of B,
                                       and a pop of A after them, so A was
                                       backlogged throughout
3   sr3_sp_idle_return          small  an SP queue back after 6,000 rounds is
                                       served within 8 rounds of the current
4   sr4_srpt_remaining          small  five packets of B finish before ten of A
5   sr5_sp_subtree_rate         full   eight class-0 queues under one subtree,
                                       a pop in every cycle of a 600-cycle
                                       window
6   sr6_sp_disable_reclaim      both   a disabled class-7 queue behind busy
                                       class-0 queues: entries return, the
                                       re-enable answers within 24 cycles and
                                       reads PENDING until the walk ends
=== =========================== ====== =========================================

4.4 Registers, reset and enqueue flow
-------------------------------------

The register, reset and enqueue flow tests are listed below.

=========================== ====== =============================================
Test                        Build  Point
=========================== ====== =============================================
reg_reset_values            both   every global register after reset, and
                                   every per-queue register of every queue
                                   (small) or of eight queues (full)
reg_read_write              small  every RW register with all-ones and
                                   patterns, field masks, QUEUE_COUNT ceiling,
                                   writes to read-only registers answered OKAY
reg_slverr                  both   partial strobes, unmapped offsets, QSEL at
                                   and beyond the queues
reg_w1c_enable_refused      small  ERROR bits set by a refused POLICY write
                                   and by enables refused at 3 stale entries
                                   and at the block stale limit, cleared one
                                   bit at a time, failing when the stale
                                   entries have not reached the limit before
                                   the last enable
reg_enable_cancel           both   a held enable cancelled before the walk
                                   ends leaves the queue disabled, and
                                   ``enable_cancelled`` is reached in both
                                   builds. QCTRL read during the walk is
                                   checked at full size only, because the
                                   walk of the small build ends first
reg_drain_policy            small  POLICY refused without DRAINED and for
                                   values above 4, DRAINED timing, a change
                                   through every policy
reg_drained_response_held   small  DRAINED reads 0 while a DISABLED response
                                   is held by ``m_rsp_tready`` and 1 once it
                                   has left
reg_counters                small  each status counter, QDROPS, QPOPS and
                                   QDEPTH against a known pattern
reg_pop_counters            small  CNT_POPS and QPOPS count beats sent while
                                   the dequeue stream is held
reg_concurrent              small  reads and writes issued in the same cycle
reset_first_cycle           both   three resets with requests held on every
                                   port through initialization
reset_mid_traffic           small  eight resets at random points of traffic
enq_reject_flow             small  beats to a disabled queue and to a full
                                   queue, mixed with others, with a beat
                                   accepted in every cycle
=========================== ====== =============================================

4.5 Random regressions
----------------------

The random tests send beats to a few hot queues and to the others, with
lengths from 0 to 16,383, reserved bits and bad queue numbers now and then,
per-queue writes of every field, disables and re-enables, register reads,
QUEUE_COUNT changes, credit starvation and resets. They are listed below.

=========================== ====== ======= ====================================
Test                        Build  Seeds   Point
=========================== ====== ======= ====================================
rand_host                   small  1 to 3  host rank, 150,000 cycles
rand_sp                     small  1 to 3  SP with random classes
rand_wfq                    small  1 to 3  WFQ with random costs and shift
rand_edf                    small  1 to 3  EDF across a key wrap
rand_srpt                   small  1 to 3  SRPT
rand_mix                    small  1 to 3  300,000 cycles with policy changes
rand_full                   full   1, 2    64 queues (seed 1) or 4,000 (seed 2),
                                           policy from the seed, 200,000 cycles
=========================== ====== ======= ====================================

``make top-long`` runs the six small random tests at seeds 4 to 23 for
2,000,000 cycles each. It is not part of continuous integration.

4.6 Figures
-----------

The tests below measure the figures of section 6 and fail when a figure
misses its target.

=========================== ====== =============================================
Test                        Build  Point
=========================== ====== =============================================
rate_q4                     full   4 queues of 600 descriptors under each
                                   policy, a pop in every cycle of 2,000
rate_q64                    full   64 queues of 40 descriptors, the same
rate_new_queue              full   12,000 beats at full rate, each to a queue
                                   with nothing queued, under each policy
rate_lone                   full   one queue of 2,000 descriptors under each
                                   policy
rate_same_path              both   200 single-descriptor queues pushed at the
                                   end of every 64 pushes behind larger filler
                                   keys, so the minima refill from one path.
                                   Fails on any cycle of the 150-cycle window
                                   without a pop and when fewer than 9 in 10
                                   pops of the window follow the path of the
                                   pop before them. The small build has 4
                                   queues of 7 descriptors, every other one
                                   behind a filler, and fails on any cycle of
                                   its 18-cycle window without a pop
                                   (section 4.6.2)
latency_idle                both   one beat at a time on an idle port, 20
                                   beats under each policy
rate_every_cycle            full   4 queues of 640 and 64 queues of 40
                                   descriptors under each policy, a pop in
                                   every cycle of 2,000
rate_every_cycle_all        full   every queue with two descriptors under each
                                   policy, a pop in every cycle of 16,000
rate_lone_every_third       full   rate_lone, with no two pops more than 3
                                   cycles apart
rate_new_queue_every_second full   rate_new_queue, with no two pops more than
                                   2 cycles apart
visibility_two_cycles       both   40 single probes and 10 bursts of three
                                   under each policy, section 4.6.1
fidelity_sp                 full   the fidelity workload under SP, counting
                                   pops whose class is above the best class
                                   visible in the tree. Fails on any such
                                   pop, and when no pop had an entry of
                                   another class visible
fidelity_edf                full   the fidelity workload under EDF against the
                                   ideal-EDF model of section 6.1, with the
                                   model variants of section 6.2
=========================== ====== =============================================

The fidelity workload is ``dv/tests/cases/fidelity_10q_1000p.txt``, written by
``dv/top/gen_fidelity.py`` with its default arguments. Its ten queues have
classes 0 to 7 and EDF budgets of 16 to 200 ticks, and 1,000 packets of 64 to
1,500 bytes arrive in bursts at 1.43 times the line rate, the load at which
the ideal-EDF model misses 7.5 percent of deadlines. The MAC model drains
25 bytes per nanosecond, and CREDIT_LIMIT is 64 units, a 4 KB transmit FIFO.
``+workload=<file>`` runs either fidelity test on another workload file.

The rate and latency targets of the requirements are mapped to their tests in
the table below. Every rate test runs under each of the five policies. It
counts pop decisions from the first pop after a held dequeue stream is
released (or from the 2,000th beat of the new-queue stream) and ends before
the backlog or the stream runs out, so filling and draining are left out. A
window without a pop fails each test. The values were measured through the
result targets of ``make test`` (``make build/results/<test>.result``) at
commit d413f51, and hold for every policy. ``rate_q4``, ``rate_q64`` and
``corner_all_queues`` were measured again at commit 1dd4f5b, where they first
required a pop in every cycle.

==================================== =========================== ====================================== ===================
Target                               Test                        Fails when                             Measured
==================================== =========================== ====================================== ===================
one pop per cycle, 4 queues          rate_q4                     any of 2,000 cycles without a pop      2,000 of 2,000
one pop per cycle, 64 queues         rate_q64                    as rate_q4                             2,000 of 2,000
one pop per cycle, 4 and 64 queues   rate_every_cycle            any of 2,000 cycles without a pop      2,000 of 2,000
one pop per cycle, 16,384 queues     corner_all_queues           any of 16,000 cycles without a pop,    16,000 of 16,000
                                                                 or TREE_COUNT below 16,384
one pop per cycle, 16,384 queues     rate_every_cycle_all        any of 16,000 cycles without a pop     16,000 of 16,000
a pop every 2 cycles, new queues     rate_new_queue              below 0.5 over beats 2,000 to 11,800   1.000
a pop every 2 cycles, new queues     rate_new_queue_every_second the same, or two pops more than 2      9,800 of 9,800,
                                                                 cycles apart                           gap 1
a lone queue popped every 3rd cycle  rate_lone                   below 1/3 over 1,500 cycles            0.500
a lone queue popped every 3rd cycle  rate_lone_every_third       the same, or two pops more than 3      750 of 1,500, gap 2
                                                                 cycles apart
a push visible 2 cycles after insert every top-level test        a pop takes an entry before its        no error
                                                                 insert cycle + 2 or passes a smaller
                                                                 visible key, or two pops in a row
                                                                 pass a waiting head arrival
a push visible 2 cycles after insert visibility_two_cycles       a probe not taken exactly 2 cycles     200 of 200, both
                                                                 after its insert                       builds
16 cycles, enqueue to dequeue, idle  latency_idle                a beat more than 16 cycles from        11 cycles, both
                                                                 acceptance to its first valid cycle,   builds
                                                                 or any of its 100 beats not popped
==================================== =========================== ====================================== ===================

A descriptor linked behind a backlogged queue is seen by every pop decided
after its commit cycle (interface specification, section 8.1). The model
fails a pop that then leaves the queue without a REPLACE, and
``corner_enq_last_pop`` moves the commit across that pop. The rate tests run
on the full build only, because the 32 descriptors of the small build cannot
hold a backlog through a window of thousands of cycles. ``rate_same_path`` is
the exception (section 4.6.2).

4.6.1 Visibility probes
~~~~~~~~~~~~~~~~~~~~~~~

``visibility_two_cycles`` keeps four background queues backlogged and pops
them in every cycle, feeding each new beat to the queue with the fewest
descriptors, because SRPT would otherwise drain the shortest. A probe is a
beat of length 0 to an empty queue whose key is below every background key
(rank 20,000 against 30,000 under HOST, class 0 against class 7 under SP, the
window base under WFQ with the background tags kept apart, budget 0 against
4,000 ticks under EDF, and 0 against 24 or more units under SRPT). The pop two
cycles after the probe's insert must take it, and the model counts each such
pop as ``pop_at_visibility`` when no other visible key is as small. Before
every probe the dequeue stream is held until the model counts 20 queued
descriptors (small build) or 60 (full build). Each policy also sends 10 bursts
of three probes, so that a push waits behind a pop and the turn rule of
section 2.3 decides. The burst probes are not counted as probes, because a
push may take the cycle in which the probe before it becomes visible, so each
build counts 200 probes. Both builds measured 7 cycles from acceptance to
insert and 9 to the pop under every policy. The test fails when a probe is not
taken two cycles after its insert, when fewer ``pop_at_visibility`` pops than
probes are counted, or when a policy reaches ``push_after_pop_turn`` fewer
times than it sent bursts.

4.6.2 Same-path pattern in the small build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The small build of ``rate_same_path`` pushes four single-descriptor fillers
and four hot queues in turn, then six more descriptors to each hot queue, 32
descriptors in all, with every hot key below every filler key. Eight hot
descriptors are popped into the output FIFO while the dequeue stream is held,
and the first pop after the release starts the window. Its 18 cycles
therefore end one pop before the hot descriptors run out, with 5 or more of
the 8 queues backlogged, and a missed pop in any of them fails the test. The same-path
share is printed but not required in this build, because the flip-flop
levels hold 6 entries and the tree never holds more than the 8 queues, so
pops refill from the RAM level only now and then (none of the 18 did).
Earlier, the small build measured one cycle and was not part of
``make test``.

4.7 PIFO tree testbench
-----------------------

The tree has a testbench of its own in ``dv/tree``, which ``make test`` runs
as ``tree_full``, ``tree_small`` and ``tree_small4`` (the small build with a
fourth level, section 11.1) with a time-out of 300 seconds each. It
drives ``jf_tree`` alone and checks its outputs in every cycle against an
ideal PIFO with the two-cycle visibility rule (``dv/tree/jf_tree_model.h``),
so the expected pop order comes from that model. Both tree checkers
(``jf_tree_inv_chk`` and ``jf_tree_chk``) are bound in, with assertions on.
Each stream starts from a reset and ends with a drain. The streams are
listed below.

=================== ============================================================
Stream              Point
=================== ============================================================
random              push, pop and replace in segments of random weights and
                    occupancy caps, one op in every cycle (also under SP)
random_gaps         the same with idle cycles
reset               resets under traffic, with a push offered in the first
                    cycle after, which the tree must refuse, and offered
                    again in the second cycle, which the tree must take and
                    the model then checks like every other entry
wrap                keys at the window edges carried across the 2^16 wrap
fill_*              fills to capacity in several key orders, replaces at
                    capacity, drains
near_full           within a few entries of capacity, keys at the minimum
same_path           pairs of a pop and a push on one path, section 4.7.2
young               a push or replace of a new minimum or a key next to it,
                    then a pop or replace in the next cycle that must skip it,
                    at occupancies on both sides of the level boundaries (also
                    under SP)
mode_switch         policy changes on a drained tree without a reset
pop_burst           runs of 5 to 12 pops on a preorder fill, each followed by
                    as many pushes
replace             runs of 8 to 40 replaces on a preorder fill
push_first          a push, then four pops or four replaces on its path
biased              random push, pop and replace in runs of one to four, all
                    below the path that the preorder fill walks
=================== ============================================================

``tree_op_ready`` must be low in the first cycle after every reset and high
in every cycle after it. The reset and sp_reset streams print how many pushes
were taken in the second cycle after a reset, and fail when none was. Each
stream prints its cycles, the ops offered and accepted, the peak occupancy,
the pops that skipped a young head (``young skips``) and the ops issued in
the cycle after an insert (``meets``), all counted over the whole stream. About three in four ops of
the young and sp_young streams follow an insert (0.67 to 0.75 measured on the
current tests). A young stream fails when fewer than half of its own ops
follow an insert or when none of them skipped a young head, both counted
without its fills and its final drain.

4.7.1 Forwarding chains
~~~~~~~~~~~~~~~~~~~~~~~

A forwarding chain of depth *d* is a cycle in which a POP or REPLACE at the
last flip-flop level refills from the first RAM level while that level
computes the same node (depth 1), and each of the next *d* - 1 RAM levels
runs a POP or REPLACE that refills from the child which the level below it
computes in that same cycle. Depth 4 runs from level 6 to level 2 in the
full build, and the small build has depth 1 only. The deepest level of a
chain may run any op, so a PUSH that a pop follows down its path ends a
chain.

Random stimulus rarely builds these chains, because consecutive pops must take
their minima from one path. The chain streams therefore fill the empty tree in
preorder. The testbench plans where every push lands by the push rule of the
tree document (Jarafuel-PIFO tree, section 2.2) and gives each slot a key
above its whole left neighbour subtree and below its own child subtree. Pops
then walk the tree in preorder, and every new key is above every key in the
tree, so pushes and replaces follow the holes that the pops leave on the same
path. Every op is issued in the cycle after the one before, so the pairs also
meet in the bypasses of the writes in flight.

``jf_tree_chk`` counts each chain by its depth, by the op at the flip-flop
level and by the op at the deepest level, and counts each bypass of a write
in flight at every RAM level: node word or child head taken from the write
stage or from the previous write. The testbench reads the counts through the
DPI-C function ``jf_tree_cover_count``, prints them per stream and as
``COVER`` lines at the end, and fails when any of the following is zero:

- a chain of every depth with a POP at the flip-flop level, with a REPLACE
  there, and ending at a PUSH, over the whole run;
- the same per stream for its own pattern (POP in pop_burst, REPLACE in
  replace, PUSH in push_first), and 100 chains of every depth in biased;
- every bypass at every RAM level that has it.

The chains counted by ``tree_full`` (``make build/results/tree_full.result``)
at commit 01e24f3 are listed below. The four chain streams took 371,000
cycles with their fills and drains. The other streams apart from same_path,
2.47 million cycles of random and corner stimulus, reached depth 3 three
times and depth 4 never. ``tree_small`` counted 106,943 chains of depth 1 in
2.15 million cycles.

===== ================ ========== ============== ============== ========
Depth Levels           POP at     REPLACE at     Ending at      All
                       level 2    level 2        a PUSH
===== ================ ========== ============== ============== ========
1     3 to 2           29,915     16,125         24,230         46,040
2     4 to 2           23,804     10,947         9,995          34,751
3     5 to 2           53,969     17,016         8,040          70,985
4     6 to 2           53,633     29,503         3,130          83,136
===== ================ ========== ============== ============== ========

Every bypass was reached at least 30,000 times at every RAM level. The run
took 83 seconds on a loaded 8-core machine (60 seconds without the chain
streams, 26 seconds before ``jf_tree_chk`` was bound in), and the build about
2.5 minutes.

4.7.2 Same-path pairs
~~~~~~~~~~~~~~~~~~~~~

The same_path stream fills the tree in preorder with a gap of keys above the
leftmost column (one head per level and the leftmost leaf), then runs 4,000
pairs of a pop and a push of the next key in the gap. Each pop takes the head
of the column and leaves its hole in the leaf below it, each push follows that
hole and settles at the bottom of the column, and each pop refills the last
flip-flop level from the node that the push before it is writing. The stream
fails when fewer than 9 in 10 pops of the measured pairs meet their push in a
forwarding chain. The share is printed as ``tree_<build>_same_path_share``
and the op rate of the pairs, their ops over the cycles they take, as
``tree_<build>_op_rate_same_path``. The testbench fails when the rate is
below one op per cycle.

4.8 Unit testbenches
--------------------

Besides the tree, the queue manager, the rank engine, the walker, the
register block and the RAM wrappers have testbenches of their own, each
with the unit's bound checker and assertions on. Their tests in
``make test`` are listed below.

================== ====== ============= ==========================================
Test               Build  Run           Point
================== ====== ============= ==========================================
qm_full            full   seeds 1 to 4, ``jf_qm`` with stand-ins for the tracker,
                          1,000,000     the rank engine and the walker, against
                          cycles        the queue manager model
                                        (``dv/qm/jf_qm_model.h``), with random
                                        beats, pops, register operations,
                                        disables and resets
qm_small           small  seeds 1 to    the same
                          20, 300,000
                          cycles
qm_stale_order     small  seeds 101 to  the same, on seeds that once found a
                          104           stale entry whose generation had come
                                        round again
rank_full          full   seed 1, 24    ``jf_rank``, ``jf_rank_window`` and
                          phases        ``jf_rank_clamp`` against a C++ model of
                                        the rank functions, the window
                                        registers, the window in force and the
                                        clamp, every policy in turn. Needs
                                        global and SP clamps that only the lag
                                        of the window makes, an SP clamp
                                        against a class that the previous pop
                                        emptied, and clamps that leave the
                                        16-bit key or the 13-bit round unchanged
rank_small         small  seed 2        the same
reclaim_full       full   seed 1        ``jf_reclaim`` against a model of the
                                        store, the head table and the push FIFO,
                                        with backpressure, a reset under
                                        traffic, deep lists and the walk rate.
                                        Every cycle of a walk is checked
                                        against the return order and the read
                                        schedule of both chains, and the free
                                        list must hand out the entries in that
                                        order
reclaim_small      small  seed 2        the same
regs_full          full   seed 1, 3     ``jf_regs`` against the register model
                          episodes      (``dv/regs/jf_regs_model.h``), with
                                        reset values, read-back, the drain
                                        handshake, resets with transactions
                                        in flight, and at least 100 updates
                                        of one counter word each 1, 2 and 3
                                        cycles after another
regs_small_a       small  seed 2, 4     the same
                          episodes
regs_small_b       small  seed 3, 4     the same
                          episodes
ram_array          array  40,000 cycles 24 shapes of both RAM wrappers against
                                        reference arrays, behavioral RAMs
ram_macro          macro  40,000 cycles the same, tiled onto the macro models,
                                        8 shapes packed 2 or 4 entries to a row
================== ====== ============= ==========================================

The RAM testbench compares ``rd_data`` with its reference array in every
cycle after a read of a written entry, so a cycle without ``rd_en`` must hold
the entry last read. Random reads and writes cluster on a few neighbouring
addresses, and short phases write consecutive addresses while reads trail a
few addresses behind. Each shape that the macro build packs must meet each
of the events below at least 200 times, in both builds, counted by rows of its
lane count. In the macro build every shape must also be tiled with the lanes
and the macro count that its table entry gives, which were worked out from
the Liberty areas.

============================ =================================================
Event                        Cycle
============================ =================================================
row collision                a read and a write of two entries of one row
row write pair               a write to another entry of the row written in
                             the cycle before
write under a held read      a write to the row of the entry last read, in a
                             cycle without ``rd_en``
============================ =================================================

4.9 Pop path cases
------------------

The pop path takes the SRPT key of a refill from a per-queue mark of the
head's cumulative enqueued units, and reads the enqueue counts of a pop from
a copy written at the enqueue commits. The tests below place an enqueue
commit in each cycle around a pop of its queue, where those copies are
written and read. The directed tests sweep their offset over seven or eight
cycles and print the offsets that they measured, and every test fails when
its case is never reached. The key of each live pop of an SRPT queue is also
worked out without the model, from the acceptance cycles of the beats and the
pop cycles. A descriptor committed before the pop of the one ahead of it
carries the backlog left by that pop, saturated at 32,767, and any other
carries its own units. Every accepted descriptor must leave, except those of
a flushed queue.

The tests are listed below.

=========================== ====== =============================================
Test                        Build  Point
=========================== ====== =============================================
pp1_srpt_link_before_pop    both   The target holds one descriptor C under
                                   SRPT. D commits from five cycles before to
                                   two after the pop of C, E follows 1, 2 or 4
                                   cycles behind D, and 0 to 2 zero-unit pops
                                   run ahead of C. Fails when D never commits
                                   exactly one cycle before the pop of C for
                                   one of the nine lead and gap pairs, and when
                                   E leaves after the last packet of the two
                                   deeper queues.
pp2_enq_beside_other_pop    small  Under each policy the target holds C, D
                                   commits from three cycles before to three
                                   after the pop of a lower-key queue X, and a
                                   queue Y pops between X and C. Fails when no
                                   run of a policy has D commit in the pop
                                   cycle of X with C popped two cycles later,
                                   and when TREE_COUNT or FREE_COUNT differ
                                   from an empty block after each run.
pp3_srpt_same_queue_pops    both   A hot queue of 0 to 320 bytes, kept at up
                                   to four descriptors, against 5 (small) or
                                   300 (full) queues of 1,000 to 4,000 bytes
                                   for 30,000 or 40,000 cycles, with phases of
                                   dequeue backpressure. Needs 300 (small) or
                                   1,000 (full) refills of the hot queue popped
                                   two cycles after the pop ahead with a pop of
                                   another queue between, 4 keys among them,
                                   and at full size more than the 84 entries of
                                   the flip-flop levels.
pp4_srpt_stale_replace      small  The lowest-key entry, of the target, is made
                                   stale by a disable while credits are held,
                                   and the target is enabled again after its
                                   walk. Head arrivals of the
                                   target, of another queue or of both then
                                   commit, and the credit return places the
                                   stale pop from one cycle before to five
                                   after the commit of the first arrival. Fails
                                   when a variant never has the stale pop take
                                   the waiting arrival as a REPLACE.
pp5_srpt_flush_root         small  A disable of the target at the root commits
                                   from three cycles before to three after its
                                   pop, with descriptors of 1, 5 and 10 units
                                   queued. After the walk three new beats must
                                   be keyed as in an empty queue. Fails without
                                   a disable one cycle before, in the cycle of,
                                   and one and two cycles after the pop.
pp6_srpt_policy_change      small  56 changes through the drain handshake
                                   between SRPT and each other policy, each
                                   followed by a burst whose first beat is
                                   presented 0 to 6 cycles after the write
                                   response that clears DRAIN. Fails when that
                                   beat is not taken at once, and when
                                   CNT_CLAMPS moves during an SRPT burst.
=========================== ====== =============================================

4.10 Clamp on the refill path
-----------------------------

The next descriptor of a popped queue enters the tree with the REPLACE of the
pop and is clamped against the window of its own SP class or against the
global window (interface specification, section 7). The tests below build
each window position from known rounds and ranks, hold the credits so that
the pop falls in a planned cycle, and fail when a case misses its plan. A
case plans the round or rank of the refill and its clamp outcome, and where
it names one, the PUSH or REPLACE that moves the window exactly one cycle
before the refill, or the commit of the next descriptor exactly 1, 2 or 3
cycles before the pop. Every case reads CNT_CLAMPS with the block idle and
compares it with the model's count.

Under SP a runner queue first takes class 1 about 4,400 rounds ahead of the
other classes, so a queue whose head commits in class 1 carries a far round
into the class it moves to. A round below a class window needs the window to
move up after the descriptor commits, which the refill of another queue with
a far round into the empty class does. Because class 0 is served first, its
window holds an entry at a refill of another class only when that entry is
young, so the class 0 cases move the window in the cycle before the refill.

The tests are listed below.

=================== ====== ====================================================
Test                Build  Point
=================== ====== ====================================================
cl1_sp_class_refill both   29 cases. The target's head is in class 1 or 2 and
                           its next descriptor in class 0, 3 or 7 (4 and 6
                           for an empty class), committed long before the
                           pop, with a third descriptor of class 5 behind it.
                           Rounds below, inside and above the class window,
                           on each edge and one round past it, and into an
                           empty class. The window is set long before, by a
                           PUSH in the cycle before the refill, or by another
                           queue's REPLACE in the cycle before.
cl2_sp_late_link    both   45 cases. The target holds one descriptor, and the
                           next one commits 1, 2 or 3 cycles before the pop,
                           with rounds below, inside, above, on and past the
                           edges of classes 0, 3 and 7.
cl3_refill_key_wrap both   80 EDF refills at most 2 ranks from the high edge
                           (base + 32,767) and the low edge (high - 32,767)
                           where the edge lies at the 2^16 wrap of the key
                           (low bits 0xFFFE to 0x0001, also across 2^32), and
                           ranks 2^16 past the high edge and 30,000 below the
                           low edge. 24 WFQ refills 32,765 to 32,769 and
                           65,540 above a head placed at the window base with
                           base + 32,767 at the wrap. At full size, SRPT
                           queues with 32,766 to 40,000 units behind the head,
                           every refill keyed by the units behind it
                           saturated at 32,767, and none clamped.
cl4_clamp_counter   both   1,500 random beats under EDF (budget changes and
                           ``time_ns`` jumps), WFQ (costs up to 65,535), SP
                           and SRPT, with CNT_CLAMPS read every 40 beats under
                           traffic and exactly after each policy. Under SP
                           three queues stay in classes 3 to 5, and every 25
                           beats another queue commits three descriptors in
                           the runner's class and two in one of classes 3 to
                           5. Fails when EDF clamps fewer than 3 refills at
                           either edge, WFQ fewer than 3, SP fewer than 10,
                           or the counter moves under SRPT.
=================== ====== ====================================================

The SRPT cases run at full size only, because the 32 descriptors of the
small build hold at most 8,192 units. At commit a0e1969, which carries the
clamp logic of commit 790e11f, every case of the four tests reached its plan
in both builds (``make build/results/top_<test>_<build>_s1.result``), with 7
cycles from acceptance to PUSH and 1 cycle from a credit return to its pop.

5 Cover points
==============

The model counts the events below, ``make test`` prints their totals per
test as ``COVER`` lines, and a test that needs one fails when it is not
reached.

=========================== ======================================= ===================
Cover point                 Event                                   Needed by
=========================== ======================================= ===================
enq_meets_last_pop          a commit meets the pop of the last      corner_enq_last_pop
                            descriptor of its queue
op_push_after_replace       a PUSH in the cycle after a REPLACE     corner_push_replace
op_replace_after_push       a REPLACE in the cycle after a PUSH     corner_push_replace
op_replace_arrival          a REPLACE that inserts a head arrival   corner_push_replace
op_pop_after_push           a pop in the cycle after a PUSH         dr07_push_then_pop
pop_skips_young             a pop while a young smaller entry       dr04_young_skip
                            waits
key_wrap                    an entering key whose wide rank lies    corner_key_wrap
                            in another 2^16 span than the base
clamp_low, clamp_high       the global clamp changes a key          corner_key_wrap
sp_clamp_high               a class window clamp lowers a round     sp_class_change
clamp_by_lag                the window in force clamps a key that a rv1_window_lag_global
                            window which had taken in the op of the
                            cycle before would not
disable_root                a disable of the queue at the root      corner_flush_root
disable_pop_in_flight       a disable within three cycles after a   corner_flush_root
                            live pop of its queue
pop_in_disable_cycle        a stale pop in the cycle of its         corner_flush_root
                            queue's disable
enable_held                 a re-enable held during a walk          dr06_disable_race
enable_after_walk           a held enable applied at the walk end   sr6_sp_disable_reclaim
enable_cancelled            a held enable cancelled                 reg_enable_cancel
enable_refused              an enable refused at once               reg_w1c_enable_refused
enable_refused_after_walk   a held enable refused at the walk end   reg_w1c_enable_refused
status_store_full           a beat answered STORE_FULL              dr05_store_full_skew
disable_flush               a disable with descriptors queued       dr06_disable_race
recheck                     a walk ends                             dr08_walker_progress
pop_at_visibility           a pop takes an entry in its first       visibility_two_cycles
                            visible cycle, below every other
                            visible key
push_after_pop_turn         a head arrival enters after a pop that  visibility_two_cycles
                            passed it
=========================== ======================================= ===================

The model also counts every tree operation kind, every status code, stale
pops, open store outcomes, policy changes and refusals, SLVERR answers and
resets, without a test that needs them. One event, ``sp_clamp_low``, is never
reached. Rounds are given at commit from the class base or above, so an
entering round can fall below the class floor only when the class empties no
sooner than a lower round enters, which no test arranges.

The tree checker counts the forwarding chains and the bypasses of writes in
flight, which the tree testbench needs (section 4.7.1).

6 Measured figures
==================

``make test`` prints every figure as a ``METRIC`` line after the top-level
tests, with the largest enqueue-to-dequeue latency over all of them. The
figures below were measured with ``make test`` at commit 10e45e2, where 68 of
the 70 top-level tests of that commit passed (``reg_pop_counters`` and
``fidelity_edf`` failed, section 7). The notes below the table name the later
runs of some rows. The decision rates, the lone-queue rate and the idle
latency were measured again at commit d413f51 with the same values (section
4.6). Where the requirements give no figure, the target column gives the
limit of the test.

========================================== =========== ========= =====================
Figure                                     Target      Measured  Test
========================================== =========== ========= =====================
pops per cycle, 4 backlogged queues        1           1.000     rate_q4
pops per cycle, 64 backlogged queues       1           1.000     rate_q64
pops per cycle, 16,384 backlogged queues   1           1.000     corner_all_queues
pops per cycle, every beat a new queue     0.5         1.000     rate_new_queue
pops per cycle, lone queue                 1/3         0.500     rate_lone
pops per cycle, same-path pattern (1)      1           1.000     rate_same_path
share of pops on the path of the pop       0.9         1.000     rate_same_path
before, same-path pattern (1)
pops per cycle, 8 class-0 queues under     1           1.000     sr5_sp_subtree_rate
one subtree (1)
share of pops on the path of the pop       0.9         1.000     sr5_sp_subtree_rate
before, 8 class-0 queues (1)
ops per cycle, tree alone, same-path       1           1.000     tree_full
pairs (2)
share of pops that meet their push in a    0.9         1.000     tree_full
forwarding chain, tree alone (2)
latency on an idle port, cycles            16          11        latency_idle
largest latency over all top-level tests   none        34,374    every test
SP priority inversions, fidelity workload  0           0         fidelity_sp
EDF miss rate above the ideal-EDF model,   0.5         2.3       fidelity_edf
points
EDF miss rate above a work-conserving EDF  none        2.4       fidelity_edf
wire, points
longest run of WFQ queue A against B       3           1         sr2_wfq_alternate
walk of 1,988 entries at 0.999 pops per    none        1,998     dr08_walker_progress
cycle, cycles
per-queue access under full traffic,       24          10        dr14_reg_under_traffic
cycles
========================================== =========== ========= =====================

The decision rates hold for each of the five policies, which ``make test``
prints on separate lines. Every rate test with a target of one pop per cycle
requires a pop in every cycle of its window (section 4.6). The largest
latency comes from ``corner_all_queues``, where 32,768 descriptors wait
behind a held dequeue stream.

Rows marked (1) were measured at commit faf123b with
``make build/results/top_rate_same_path_full_s1.result`` and
``make build/results/top_sr5_sp_subtree_rate_full_s1.result``. A pop follows
the path of the pop before it when the tree monitor (``jf_tree_mon``) reports
that both refilled from the same node of the first RAM level, level 3. A pop
whose refill ends in the flip-flop levels follows no path. Both tests fail
when fewer than 9 in 10 pops of the measured window follow the path, or when
a cycle of the window has no pop, and print the share as a
``same_path_share`` ``METRIC`` line. At commit faf123b they failed only below
0.995 pops per cycle. Rows marked (2) were measured at commit 01e24f3 by the
tree testbench (``make build/results/tree_full.result``), section 4.7.2.
The walk row was measured again at commit 21d4c6b, where the walker follows
each list from both ends, with ``make test``.

The ``sp_priority_inversions`` line of ``fidelity_sp`` also gives the pops
that had an entry of another class visible (``pops_with_other_classes``).
That count was added after commit 10e45e2, and on the current tests it is
883 of the 1,000 pops.

The EDF figures were measured by ``fidelity_edf`` at commit 73503fb, run
alone through its result target of ``make test``, and are explained in
section 6.1. The model variants of section 6.2 and the workloads of section
6.3 were run on the same RTL and testbench.

6.1 EDF fidelity
----------------

The EDF target is set against the ideal-EDF model. The model takes the place
of the block in the same harness, and ``fidelity_edf`` runs it as a replay of
the block's run. Every accepted packet of the workload is logged with its
acceptance cycle, queue and length, and the log is fed through the MAC model
class of the harness and the credit rule of the reference model, so the wire,
the credit strobe, the balance and CREDIT_LIMIT are the same code as in the
block's run. The model differs from the block in the rules below.

* A packet can be taken from its acceptance cycle on.
* In every cycle in which the credit rule grants a pop (balance above zero,
  interface specification, section 4.2), the model takes the packet with the
  earliest exact deadline among all packets accepted and not yet taken. Ties
  go to the earlier acceptance. The order within a queue does not restrict it.
* The packet enters the transmit FIFO and its units are debited in the
  decision cycle.

The deadline of a packet is ``time_ns`` of its acceptance cycle plus 64 ns
times the budget of its queue. A packet misses its deadline when the cycle in
which its last byte leaves the wire starts after the deadline. The block and
every model are judged against these exact deadlines. The work-conserving EDF
wire is printed as a second figure. It sends the packet with the earliest
exact deadline the moment the wire frees, in continuous time, with no
transmit FIFO and no decision lag.

The figures on the fidelity workload are listed below.

================================ ================= ===========================
Scheduler                        Missed, percent   Block above it, points
================================ ================= ===========================
block                            9.8               none
ideal-EDF model                  7.5               2.3
work-conserving EDF wire         7.4               2.4
================================ ================= ===========================

Against the deadlines of the 64 ns tick keys (``key`` times 64 ns), the
criterion of the earlier comparison with the wire, the block misses 10.8
percent and the ideal-EDF model 9.2 percent. The target is missed either way.

6.2 Causes of the EDF gap
-------------------------

``fidelity_edf`` measures the block's timing in its own run and prints one
``edf_model_variant`` line for each variant of the model below. A head
arrival became visible 9 to 10 cycles after its acceptance (9 is used), every
popped beat was transferred 2 cycles after its pop decision, every debit delay
from 0 to 2 cycles matched the block's credit checks (2 is used), and no key
was clamped, so the clamp is not a cause on this workload. Each step adds one
rule of the block to the step before it.

===== =========================================== ========= ========= =========
Step  Rule added                                  Workload  Mean 1.43 Mean 1.6
===== =========================================== ========= ========= =========
0     ideal-EDF model                             7.5       5.93      29.81
1     order by 64 ns tick keys, ties to the       8.2       5.98      29.88
      earlier acceptance
2     visible 9 cycles after acceptance           9.1       6.33      30.15
3     one entry per queue, the next one visible   9.1       6.33      30.15
      1 cycle after the pop
4     the next one visible 2 cycles after the     8.9       6.37      30.29
      pop (pops decided while a better head is
      young)
5     pop decision to the transmit FIFO 2 cycles  8.9       6.46      30.35
6     debit 2 cycles after the pop                8.9       6.43      30.31
7     equal keys to the later acceptance          9.8       6.46      30.30
block the block itself                            9.8       6.49      30.32
===== =========================================== ========= ========= =========

The columns give the missed deadlines in percent on the fidelity workload and
their means over the ten workloads of section 6.3 at each load. Over those
twenty workloads step 7 comes within 0.03 points of the block on average, so
the steps account for the gap. Step 7 is a bound of the equal-key rule, which
the specification leaves free. The block took a later-accepted packet in 146
of its pops while a visible packet of the same key was accepted earlier, and
the earlier one in 97 pops where only later ones waited.

The steps on the fidelity workload are one to nine packets each and depend
on the order in which they are added. Each rule alone, added to
the ideal-EDF model, moves the miss rate as listed below.

=========================================== ========= ========= =========
Rule alone                                  Workload  Mean 1.43 Mean 1.6
=========================================== ========= ========= =========
64 ns tick keys                             +0.7      +0.05     +0.07
visible 9 cycles after acceptance           +1.6      +0.43     +0.28
one entry per queue, refill visible after   0.0       0.00      0.00
1 cycle
the same, refill visible after 2 cycles     0.0       +0.02     +0.10
pop decision to the transmit FIFO 2 cycles  +0.2      +0.09     +0.04
debit 2 cycles after the pop                0.0       0.00      0.00
equal keys to the later acceptance, with    -0.4      -0.02     -0.10
tick keys (against step 1)
=========================================== ========= ========= =========

On average the visibility latency is the largest cause at both loads. On the
fidelity workload the tick keys alone cost 0.7 points with ties to the
earlier acceptance and 0.3 points with ties to the later one, so the
specification's 64 ns keys leave at most two packets there for every other
rule of the block.

6.3 Sensitivity
---------------

``make fidelity-sweep`` generates workloads with ``gen_fidelity.py`` for seeds
1 to 10 at loads 1.2, 1.3, 1.43 and 1.6 (``FIDELITY_SEEDS`` and
``FIDELITY_LOADS``), runs ``fidelity_edf`` on each and prints every figure and
its mean per load. It runs outside continuous integration, in under a minute.
No workload at 1.2 or 1.3 missed a deadline, under the block or under any
model. The results at the two higher loads are listed below. Seed 7 at 1.43
is the fidelity workload.

==== ========================== ==========================
Seed Load 1.43: block, model,   Load 1.6: block, model,
     points above               points above
==== ========================== ==========================
1    20.1, 19.9, 0.2            36.0, 35.6, 0.4
2    13.5, 13.1, 0.4            36.4, 35.2, 1.2
3    0.0, 0.0, 0.0              17.4, 17.2, 0.2
4    0.0, 0.0, 0.0              18.3, 17.8, 0.5
5    1.3, 1.0, 0.3              36.1, 35.8, 0.3
6    3.4, 1.5, 1.9              37.4, 36.9, 0.5
7    9.8, 7.5, 2.3              33.1, 32.6, 0.5
8    16.3, 15.9, 0.4            36.1, 36.0, 0.1
9    0.4, 0.4, 0.0              25.9, 25.1, 0.8
10   0.1, 0.0, 0.1              26.5, 25.9, 0.6
mean 6.49, 5.93, 0.56           30.32, 29.81, 0.51
==== ========================== ==========================

The gap moves between 0.0 and 2.3 points with the seed, and the fidelity
workload gives the largest gap of the twenty. One packet is 0.1 point, and the
work-conserving wire stays within 0.1 point of the ideal-EDF model on every
workload.

7 Failures found
================

The top-level tests found the failures below. Each is kept as a test. A
known failure is listed in ``dv/known_failures.txt``, runs as XFAIL and stays
in the known-issues list of the README until the RTL or the specification
changes.

=============================== ================================================ ======
Test                            Failure                                          State
=============================== ================================================ ======
reset_first_cycle               ``s_enq_tready`` rose one cycle after the        fixed
                                AXI4-Lite ready signals
rand_srpt, seed 1               QCTRL counted a stale entry that had already     fixed
                                left the tree
sr5_sp_subtree_rate             0.572 pops per cycle with 8 class-0 queues       fixed
                                under one subtree
reg_pop_counters                CNT_POPS and QPOPS count pop decisions, not      fixed
                                beats sent on the dequeue stream (the
                                specification now counts at the decision)
fidelity_edf                    miss rate 2.3 points above the ideal-EDF model   known
corner_push_replace_full        bound assertion ``child_heads_current`` of       fixed
                                the tree checker failed
sr5_sp_subtree_rate             0.75 of the pops on the path of the pop          fixed
                                before: the first hot queue was pushed into
                                the empty tree and stayed in the root, outside
                                the subtree (the test now pushes the hot
                                queues at the end of every 64 pushes)
=============================== ================================================ ======

8 Limits
========

The observation interfaces show tree operations, not tree nodes, so the
internal hazards of the tree (a push crossing a node that a replace refills,
the level-3 head mirror) are reached by stimulus and judged by the pop order
only, together with the bound checkers of the tree. The same-path pattern is
built from the push order, and the tree monitor confirms it from the refill
path of each pop. The forwarding chains are counted by the tree testbench
alone (section 4.7.1), and the top-level tests do not read the counts. The
chain streams plan the preorder fill from the push rule of the tree
document, so a tree that placed entries otherwise would reach fewer
chains and fail on the counts, not on the pop order. The fidelity figures come
from one workload of 1,000 packets, on which one packet is 0.1 point, and the
EDF gap moves by up to 2.3 points with the workload seed (section 6.3). The
model variants of section 6.2 are reproductions in the mean, not cycle for
cycle, and the block's debit delay is not observed. ``make top-long`` was run
for seeds 4 to 11 only, on the RTL of commit 38c89f5, and passed. Credit
returns during initialization cannot be seen at the ports, because the balance
already sits at the limit after reset. Coverage of RTL lines and branches is
given in section 9.

9 Code coverage
===============

``make coverage`` measures the line and branch coverage of the RTL below
``rtl/``. It builds the testbenches again with Verilator ``--coverage-line``
and ``--coverage-user``, runs the tests of section 9.1 with the commands and
seeds of ``make test``, merges the data files with ``verilator_coverage`` and
prints the figures per file, per unit and in total. The target fails when the
lines or the branches fall below 90 percent, when a cover point of section 5
is not reached, when a run fails, crashes or leaves no data file (unless the
test is listed as a known failure), or when a report line cannot be read. Its
rules, report script and exclusion list are kept in ``dv/coverage/``. The
per-file data, the uncovered points and the annotated sources are written to
``build/coverage/report/``. With ``JOBS=2`` the target took 7 to 14 minutes
on a loaded 8-core machine, most of it in the builds. With ``JOBS=4
VERILATOR_JOBS=2`` at commit 16aef3d it took 9 min 36 s at a load average of
9 to 18.

``COV_EXCLUSIONS=files`` applies only the exclusions that name a whole file,
which are the macro models, and writes its report to
``build/coverage/report_files/``. The runs are shared with the full report, so
after ``make coverage`` the second report takes seconds. The same checks
apply to it.

9.1 Runs
--------

The tests below are run with coverage.

=========== ====================================================================
Build       Tests
=========== ====================================================================
top, small  every small-build top-level test of section 4 at seed 1, and
            the random tests at seeds 1 and 2
top, full   ``corner_all_queues``, ``corner_push_replace_full`` and
            ``rate_same_path``, which fill the RAM levels of the tree
units       ``qm_small``, ``regs_small_a``, ``rank_small``, ``tree_small`` and
            ``ram_macro``
=========== ====================================================================

9.2 Counting
------------

A module bound to the top of every coverage build
(``dv/coverage/jf_cov_dump.sv``) writes the data file when the final blocks
of the model run. It clears the counts at the first reset, because the logic
runs on random register values before it and would count code that no reset
state reaches. The queue manager testbench never calls ``final()``, so its
data is written every 500 cycles instead, and up to 500 cycles at the end of
each of its seeds go uncounted.

Points are merged across instances, parameter sets and builds, so code counts
as covered when any testbench reaches it. A line is a source line to which the
lcov output of ``verilator_coverage`` gives a count. A branch is an arm of an
``if``, an else-if chain, a ``case`` or a ``?:`` operator, continuous
assignments included. Toggle coverage is not measured. ``jf_pifo_top.v`` and
``jf_qm_store.v`` hold instances only and carry no point.

9.3 Results
-----------

The figures below were measured with ``make coverage JOBS=4
VERILATOR_JOBS=2`` at commit 16aef3d, on which every run passed. The first
pair of columns counts every exclusion of section 9.4 out. The second pair
leaves out only the macro models and comes from
``make coverage COV_EXCLUSIONS=files`` on the same runs.

======== ============== ============== ================ ================
\        Every exclusion               Macro models only
-------- ----------------------------- ---------------------------------
Unit     Lines          Branches       Lines            Branches
======== ============== ============== ================ ================
qm       386 of 386     156 of 156     386 of 389       156 of 159
rank     158 of 158     111 of 111     158 of 158       111 of 111
aft      100 of 100     72 of 72       100 of 100       72 of 72
tree     347 of 347     177 of 177     347 of 392       177 of 182
deq      49 of 49       20 of 20       49 of 49         20 of 20
reclaim  104 of 104     42 of 42       104 of 104       42 of 42
regs     368 of 368     164 of 164     368 of 369       164 of 165
lib      35 of 35       26 of 26       35 of 123        26 of 64
total    1,547 (100%)   768 (100%)     1,547 of 1,684   768 of 815
                                       (91.9%)          (94.2%)
======== ============== ============== ================ ================

The points between the two pairs are the constant functions, the unreachable
defaults, the leaf push arm and the start-only blocks of section 9.4, and none
of them was hit. On the earlier RTL of commit 648f001 the second pair gave
92.3 percent of 1,623 lines and 94.2 percent of 772 branches. Every cover
point of section 5 was reached. In the ``.ci/run`` of commit aa342ac the
first pair gave 1,540 of 1,540 lines and 766 of 766 branches, and every cover
point was reached again. The second pair was not measured there.
With the two-ended walker, ``make coverage JOBS=2 VERILATOR_JOBS=2`` at
commit bd260e3 gave 1,553 of 1,553 lines and 772 of 772 branches for the first
pair, 117 lines and 48 branches of them in the reclaim unit and 386 lines and
156 branches in the queue manager, and every cover point was reached. The
second pair was not measured there.

A few points are reached by unit tests only. The register testbench holds a
per-queue read while a per-queue write takes the port, and the other way
round (``jf_regs_axil``), which no top-level test does. The rank testbench reaches
the carry of an SP round that wraps below its class base
(``jf_rank_window``). The tiled RAM
wrappers run only in ``ram_macro``, because the top-level builds use
behavioral RAMs.

9.4 Exclusions
--------------

``dv/coverage/exclusions.txt`` lists the code left out of the figures with a
reason for each entry. An entry names a whole file, a function, or one line by
its text, and a line is found as a mutant row finds it (section 10). An entry
whose text is found on no line or on more than one line fails the report, and
so does an entry that matches no point. The entries are summarized below.

===================== ==========================================================
Exclusion             Code and reason
===================== ==========================================================
macro models          ``rtl/lib/asap7/*.v``, simulation models of the ASAP7
                      macros, which layout replaces with the macros
constant functions    functions of the RAM wrappers, ``jf_tree``,
                      ``jf_tree_ff`` and ``jf_tree_level`` that are evaluated
                      only while parameters are elaborated
status default        the empty ``default`` of the status counters in
                      ``jf_regs``, because the queue manager drives only the
                      five response codes
field defaults        the empty ``default`` of the field cases in
                      ``jf_qm_pipe`` and ``jf_qm_commit``, because per-queue
                      writes carry only CTRL, COST, BUDGET and CAP (QDEPTH is
                      never written and a recheck is not a write)
leaf push arm         the leaf arm of ``next_kind`` in ``jf_tree_level``,
                      because a push never meets a full leaf node when it
                      follows a subtree with room
start-only blocks     the ``new_node`` blocks of ``jf_tree_level`` and the
                      ``g_key_only`` loop of ``jf_tree_ahead``, which
                      Verilator counts once at model start, before the
                      counts are cleared
===================== ==========================================================

The three defaults and the leaf arm cannot be reached in this block.
``build/coverage/report/excluded.txt`` gives the count of every excluded
point, so a hit on one of them shows there.

10 Mutants
==========

``make mutants`` applies each of the one-line RTL faults of
``dv/mutants/mutants.tsv`` to a scratch copy of the repository and runs the
test that the table names against it. These are deliberate test bugs, never
switches in the product. The lines were drawn once with ``shuf`` by
``dv/mutants/draw.py``, 15 in control logic and 15 in datapath logic across
the units, and each fault was picked from a fixed list of operators.

A row finds its line by text, not by number. The line's text, stripped of
surrounding white space, must equal the row's old text. Where the same text
stands on several lines, the row also gives the nearest non-blank lines above
its own, as many as are needed to tell them apart, and these must match too.
Exactly one line of the named file must match, or the row fails the target
before any test runs (``run.py --check`` makes only this search). When code
is moved or renamed, the row's file and text follow it and its fault stays the
same. A row leaves the run only when its line is gone or its mutant does not
build, and a new row is then drawn for the same unit and class. A row is
killed when its test fails, including by the testbench's cycle watchdog. A
build error or a wall-clock time-out is not a kill and fails the target, and
so does a survivor that is not waived.

A replacement row is drawn by the same script with ``--unit`` and
``--class`` set to the unit and class of the row it replaces, ``--count`` to
the number of rows replaced, and a seed not used before. The script picks
the line and the operator, and the row's note names the row that it
replaces.

Lines are drawn from the files of the seven units in ``rtl/`` and from the
two RAM wrappers of ``rtl/lib`` (``jf_ram_1r1w`` and ``jf_ram_1rw``), which
the script counts as one more unit. A wrapper row runs against
``ram_macro`` when its line lies under ``ifdef JF_ASAP7_MACROS``, because
only that build compiles the macro tiling and the lane packing, and against
``ram_array`` otherwise. The flip-flop FIFO ``jf_fifo`` carries no rows,
because neither RAM test builds it.

After the merge of the head mark and the moved enqueue replica (16aef3d),
every run row still found its text, and 15 of them stood on other lines. Only
their line column was changed (f945f03), so no row's text or fault differs
from its draw. When the SP mode copies of the tree moved into
``jf_tree_mode_copy`` and the one-hot OR muxes of the RAM wrappers into
``jf_or_mux``, the rows on the moved lines were changed in the same way. The
table now holds the rows counted below.

When the window update of the rank engine moved a cycle later (commit
24f5261), the register pairs of the SP class windows went away and with them
the line of M35, which leaves the run. Row M44 was drawn in its place with
seed 7 from the datapath lines of the rank engine, ``jf_rank_clamp`` left out
as before, and swaps the arms of the young-skip select of the taken round in
``jf_rank_window``. The rows of ``jf_aft``, ``jf_rank`` and
``jf_rank_window`` moved with their lines (commit ac40b55). The table now
holds the rows counted below.

=========== ==== ==================================================
State       Rows Ids
=========== ==== ==================================================
live        37   M01 to M04, M06 to M14, M16 to M24, M28 to M34,
                 M36, M38 to M44
waived      2    M05, M37
line-gone   5    M15, M25, M26, M27, M35 (not run)
no-build    0
total       44
=========== ==== ==================================================

``make coverage`` at commit 0d9b9ae gave 100.0 % of lines and branches in
every unit, ``jf_aft`` (115 lines, 79 branches) and the rank engine (170
lines, 122 branches) included, with the exclusions unchanged, and reached
``clamp_by_lag`` 874 times. ``make test`` at the same commit gave 112 passed,
0 failed and the one known failure.

``dv/mutants/run.py --only`` on the rows of the rank engine and the tracker
(M01 to M03, M13, M14, M16, M36 and M44), on the RTL of commit 2a5b7b5 with
the table of commit ac40b55, killed all eight after both clean runs passed
(21 min 8 s with two jobs on a loaded machine).

``make mutants MUTANT_JOBS=3`` at commit f945f03, before rows M36 to M43 were
drawn, gave the outcomes below for the 31 rows run then.

=========== ==== ==================================================
Outcome     Rows Ids
=========== ==== ==================================================
killed      30   M01 to M04, M06 to M14, M16 to M24, M28 to M35
waived      1    M05 (survives its test)
survived    0
=========== ==== ==================================================

Every killed row failed its own test at a testbench check against the
reference model or a bound assertion, and none by the cycle watchdog. With
``MUTANT_JOBS=3`` the run took 17 minutes on a loaded 8-core machine. Row M05
(the turn bit between register operations and rechecks in ``jf_qm``)
survives and is waived, because a requester that has just been granted does
not request in the next cycle, so the two sources alternate without the bit
and the ports leave their order free.

Row M35 replaces M15, whose line in ``jf_rank_clamp`` was removed when the
clamp tests became sign bits of sums over the window register pairs. It was
drawn with seed 4 on commit c78aa9b from the datapath lines of the rank
engine. The script picked the update of ``round_base_old`` in
``jf_rank_window``, which holds the popped round for the SP class base, and
swapped its mux arms, so its operator differs from the subtraction of M15.
``rank_small`` kills it at cycle 4,181 of seed 2, where the class round base
differs from the reference model.

Row M34 was drawn in place of M33 while the line of M33 could not be found.
The line was later found again under its new text, so both rows stay in the
run.

A later draw adds rows for lines written after the previous one. The script
option ``--from`` limits the pool to the lines that ``git diff`` shows as
added or changed since a commit, or to every line of a named file, and can be
given several times. ``--exclude`` leaves a file out. Rows M36 to M43 were
drawn on commit f961464 (the RTL of 16aef3d). The pool held the lines changed
since c78aa9b, the commit of the previous draw, and every line of both RAM
wrappers. ``jf_rank_clamp`` was left out, because its lines were being
changed when the draw was made. The command was::

   python3 dv/mutants/draw.py --seed 5 --count 8 --from c78aa9b \
       --from rtl/lib/jf_ram_1r1w.v --from rtl/lib/jf_ram_1rw.v \
       --exclude rtl/jf_rank_clamp.v

The changed lines lie in the tracker (the head mark and the two-cycle
forwarding of the enqueue replica), the queue manager, the reclaim FIFO's
read-ahead buffer and the walker's registered flags, and the flip-flop levels
of the tree. The script split the eight rows by the unit shares of the pool
and then half control, half datapath, as for the first draw. The rows are
listed below.

=== ========================= ======== ========== ===================== =======
Id  Line                      Class    Operator   Test                  Outcome
=== ========================= ======== ========== ===================== =======
M36 ``jf_aft.v`` 622          datapath mux_swap   top_rand_mix_small_s1 killed
M37 ``jf_qm_free.v`` 154      control  add_sub    qm_small              waived
M38 ``jf_reclaim.v`` 160      control  eq_ne      reclaim_small         killed
M39 ``jf_reclaim_fifo.v`` 137 datapath mux_swap   reclaim_small         killed
M40 ``jf_tree_ff.v`` 549      datapath mux_swap   tree_small            killed
M41 ``lib/jf_ram_1r1w.v`` 134 control  invert     ram_array             killed
M42 ``lib/jf_ram_1r1w.v`` 196 control  invert     ram_macro             killed
M43 ``lib/jf_ram_1r1w.v`` 238 datapath const_flip ram_macro             killed
=== ========================= ======== ========== ===================== =======

The table was committed at eb72b05 before any of these rows ran, and ``run.py
--only M36 M37 M38 M39 M40 M41 M42 M43 --jobs 2`` then ran them on that
commit. M36 fails the look-ahead assertion of ``jf_aft_chk``
(``a_enq_lookahead_current``), because the replica write goes to the last
swept queue. M38 fails the passed-record flag assertion of ``jf_reclaim_chk``
and M39 the output-valid assertion of the reclaim FIFO checker. M40 fails the
tree testbench at cycle 6 of its first random stream, where the first push
into the empty tree leaves no valid entry, and the node occupancy assertion
of ``jf_tree_chk`` fires in the same cycle. M41 to M43 fail the compares of
``jf_ram_check`` against its reference arrays (M43 on shape 5 alone, the only
1R1W shape whose address is narrower than its macro's). None was stopped by
the watchdog or by a time limit.

M37 survives ``qm_small`` and is waived. In a cycle that takes the prefetch
head it loads slot 3 of the prefetch from beyond the array, where the design
keeps the old value. Slot 3 is counted after such a cycle only when the list
read or the bypass writes it in the same cycle, and these later assignments
win. A slot that is not counted is always written before it is counted again,
and only slot 0 is ever read, so the allocated indices are unchanged. The
count never exceeds 4, which ``jf_qm_chk`` asserts.

The table holds 39 rows that are run (37 in state live, M05 and M37 waived),
19 in control and 20 in datapath logic. Both waivers that the table allows
are taken, so a later survivor must get a new test or a stronger check. The
run of the eight new rows alone took 7 minutes 17 seconds with two jobs on a
loaded machine, including the six clean runs. The whole target ran in the
``.ci/run`` of commit aa342ac, after the one-hot muxes of the RAM wrappers
and the SP mode copies of the tree had moved into modules of their own: all
39 rows found their lines, 37 were killed and 2 waived, in 13 minutes 27
seconds.

When the walker came to follow each list from both ends, the walk counter of
M17 moved into a wider column, so its old and new text gained two spaces and
its fault stayed the same. Seven other rows of the queue manager and the walker
moved to other lines. ``run.py --only`` with the 13 rows of ``jf_qm`` and
``jf_reclaim`` at commit bd260e3 found every line, and 11 were killed and
M05 and M37 survived as waived, in 23 minutes with one job on a loaded
machine.

11 Formal proofs
================

``make formal`` runs bounded SymbiYosys proofs of the tree alone and of the
whole block at small sizes. Each job runs one task of one ``.sby`` file of
``formal/`` on a copy of the shipped RTL and passes only when SymbiYosys
reports PASS, so a failed assertion, an error, an unreached cover and a
time-out (600 seconds per job) all fail the target. A job also fails when its
``.sby`` file gives no depth, or when ``abc bmc3`` reports fewer frames than
the depth, because bmc3 ends with PASS after a resource limit too. The target prints the
depth of every job as it starts and ends with the line
``formal: N of N jobs passed``. At most four jobs run at once, or ``JOBS``
if it is smaller, longest first, and no job starts while the machine is
loaded (section 11.3).

11.1 Configurations
-------------------

The proofs use the two tree configurations below. Both keep the small sizes
of the other units (8 queues, 32 descriptors, 5-bit indices).

========================================== ==== ====== ========== ========== =======
Defines                                    Ways Levels Flip-flops RAM levels Entries
========================================== ==== ====== ========== ========== =======
``JF_CFG_SMALL``                           2    3      0, 1       2          14
``JF_CFG_SMALL`` and ``JF_CFG_SMALL_DEEP`` 2    4      0, 1       2, 3       30
========================================== ==== ====== ========== ========== =======

The second configuration is the smallest in which one RAM level refills from
another. Only there does ``jf_tree_ahead`` forward a head from one RAM level
to the level above it in the cycle in which it is computed, and only there is
a head array read (level 3) bypassed by a write of its own level still in
flight. It is proved for the tree alone. The tree unit test runs the same
configuration as ``tree_small4``, with ``jf_tree_inv_chk`` bound.

11.2 Harnesses
--------------

The harness files are listed below.

================================== ============================================
File                               Content
================================== ============================================
``formal/jf_tree_fv.sv``           tree alone: legal operation stream, ideal
                                   PIFO with the two-cycle visibility rule,
                                   output and internal properties, covers
``formal/jf_pifo_fv.sv``           whole block, ``JF_CFG_SMALL`` only, with
                                   host ranks and the registers at their reset
                                   values
``formal/jf_tree_fv_shape.sv``     structure of every tree node, any small
                                   geometry
``formal/jf_tree_fv_geometry.svh`` node layout of the configured tree
``formal/jf_tree_fv_taps.svh``     node registers, node arrays, head arrays,
                                   writes in flight and the head mirror
================================== ============================================

The tree harness may offer an operation in any cycle, within the tree's
input rules. Keys of live entries lie within half a window above an anchor,
which is one of two values (one puts the 2^16 wrap inside the window) and
moves only while the tree is empty. Inserted keys lie within 7 of either
window edge, clamped keys sit at the edge they name, indices are below 16,
and the queue and generation fields follow from the index, so a mixed-up
entry shows. Reset may fall in any cycle after the first. Array contents are
never initialized, as in the design.

A job with ``PRELOAD`` set starts with that many pushes of fixed keys at both
window edges, one per cycle from the first cycle the tree is ready, and the
operations after them are free. With ``LAST_LOW`` the last of them carries
the anchor key clamped LOW, a new minimum, which moves one entry down every
level of its path and leaves level 3 occupied. The deep jobs use 15 such
pushes, which take steps 2 to 16, so their operations are free from step 17.

The block harness holds reset low in the first step only. Its enqueue stream
holds a beat until it is taken, and every beat names one of the eight queues
or a bad queue, with a length below 256, handle zero and any host rank. With
``PRELOAD`` set, the first beats are fixed and every stream is ready until
they are taken. The harness drives the reset from its first-step flag, where
it used to assume it. It also drives the fixed beats, a held beat and the
fixed fields of a beat, and it keeps the assumptions that force them. A
driven value is exactly the one that the assumptions force, so the set of
traces is the same as with the assumptions alone. Driven this way, every
register with a reset is a constant of the unrolled model from the second
step on, where the reset used to reach it only through a constraint. In
pifo_preload_window the last step then has 175,000 SAT variables in place
of 1,370,000, and ``abc bmc3`` decides it in 33 s in place of 183 s. As a
check, keys_within_half_window narrowed to keys within 100 of the base
fails first at step 25 of pifo_preload_window with the harness of either
kind.

11.3 Jobs
---------

Each harness places its assertions in groups, and a job checks one group,
selected by a macro that its task defines. A harness read without a group
macro checks every group, except the two queue groups of the block harness,
as the cover jobs do. The groups of one harness and start state share one
depth, except the two queue groups of the block, which are one step
shallower. The groups are listed below.

======= ===================== ================================================
Harness Macro                 Properties
======= ===================== ================================================
block   ``JF_FV_ACCOUNTING``  entries_accounted, walker_list_held,
                              tree_counters_match, tree_count_matches_root
block   ``JF_FV_NODES``       tree_nodes_sorted, tree_tags_distinct,
                              tree_head_mirror
block   ``JF_FV_HEAP``        tree_heap_order
block   ``JF_FV_WINDOW``      keys_within_half_window
block   ``JF_FV_QUEUES``      one_live_entry_per_backlogged_queue
block   ``JF_FV_GENERATIONS`` one_entry_per_queue_generation
tree    ``JF_FV_OUTPUTS``     count_matches, pop_takes_live_entry,
                              pop_not_young, pop_matches_candidate,
                              first_valid_right
tree    ``JF_FV_ORDER``       pop_takes_minimum, first_is_minimum,
                              second_is_next_minimum
tree    ``JF_FV_FF_NODES``    ff_nodes_sorted, ff_tags_distinct,
                              ff_counters_match, ff_heap_order,
                              tree_count_matches_root
tree    ``JF_FV_RAM_NODES``   ram_nodes_sorted, ram_tags_distinct,
                              ram_counters_match, ram_heap_order,
                              ram_head_mirror, ram_head_copy_match,
                              held_entries_live
======= ===================== ================================================

``JF_FV_NODES`` of the tree harness selects both node groups, the twelve
internal properties of section 11.4.

A bounded check spends most of its time in its last step, and there a
check of every property at once costs far more than the checks of its
groups one by one. The groups keep the slow properties apart
(keys_within_half_window, tree_heap_order and the queue properties in the
block, and the two halves of the tree node group in the deep tree jobs).
The small tree jobs, which check all their properties in one job, are fast
enough whole. A group that holds a single property gains little from a
further split. keys_within_half_window checked on the root entries alone,
or on the level 1 entries alone, took as long as the whole property.

The block jobs are listed below with their depth (steps from reset, the
first being step 0) and their wall time. A block job is named
``pifo_<group>`` when it starts from reset and ``pifo_preload_<group>`` when
it starts after 6 fixed beats. Every job passed.

=========== ============ ========== ============ ==========
Group       Depth, reset Time (s)   Depth, beats Time (s)
=========== ============ ========== ============ ==========
window      24           90         28           108
heap        24           83         28           103
generations 23           64         27           68
nodes       24           75         28           84
queues      23           74         27           86
accounting  24           69         28           75
cover       24           40         28           38
=========== ============ ========== ============ ==========

The tree jobs are listed below in the same way. Every tree job runs twice,
in host order (``_host``) and in SP order (``_sp``), and the deep bounded
jobs run once for each tree group (for example ``tree_deep_sp_order``).

===================== =========== ========= ===== ============ ======== ========
Jobs                  Harness     Start     Depth Engine       Host (s) SP (s)
===================== =========== ========= ===== ============ ======== ========
tree_deep_*_ram_nodes tree, deep  15 pushes 22    abc bmc3     114      136
tree_deep_*_ff_nodes  tree, deep  15 pushes 22    abc bmc3     90       77
tree_deep_*_order     tree, deep  15 pushes 22    abc bmc3     99       107
tree_deep_*_outputs   tree, deep  15 pushes 22    abc bmc3     42       47
tree_*                tree, small reset     7     abc bmc3 -c  80       73
tree_preload_*        tree, small 10 pushes 16    abc bmc3     101      137
tree_deep_cover_*     tree, deep  15 pushes 23    smtbmc yices 143      122
tree_cover_*          tree, small 10 pushes 16    smtbmc yices 15       16
===================== =========== ========= ===== ============ ======== ========

The bounded block jobs use ``abc bmc3``, and the block cover jobs
``smtbmc bitwuzla``. ``abc bmc3 -c`` is the same bounded check with CaDiCaL
as its SAT solver. It decides the last step of ``tree_sp`` about ten times
sooner than the default solver, but it is slower on the deeper jobs.
Bitwuzla reaches the block covers at the same steps as Yices did, several
times sooner. It is slow to return the values of a trace, so the block
cover jobs write their traces by simulation (``vcd_sim``). An engine that
ends without a result fails its job. On pifo_preload_window, before the block
harness drove its reset, no other engine was faster than ``abc bmc3``.
Glucose (``bmc3 -g``) took 248 s for the bounded check against 199 s.
CaDiCaL (``bmc3 -c``) and ABC's ``dc2`` rewriting ahead of bmc3 were several
times slower by step 25, and ``smtbmc bitwuzla`` took about 19 s per step
from step 3 to step 7, so these three runs were stopped early.

The fourteen block jobs passed again after the window update of the rank
engine moved a cycle later and the push FIFO head moved into a register
(RTL of commit 2a5b7b5, ``make formal JOBS=2`` with the block jobs only,
the first ten on a working tree that differed from it in white space and
formatting comments only). The tree
jobs were not rerun, because they do not build the rank engine or the
tracker.

The times are the wall times of one ``make formal JOBS=4`` run at commit
16aef3d, on an 8-core machine that carried two place-and-route runs and
other builds throughout, at a load average of 11 to 15. The load limit below
kept the jobs to one at a time, except twice, when a small tree job ran
beside a deep one. Every job passed, the whole target took 39 min 17 s, and
the longest jobs were tree_deep_cover_host (143 s) and tree_preload_sp
(137 s), a quarter of the 600-second limit. An earlier
``make formal JOBS=1`` run at commit fca3304, one job at a time at a load
average of 7 to 12, took 40 min 12 s, with the same two jobs longest (144 s
each). In the ``.ci/run`` of commit aa342ac, which runs ``make formal
JOBS=8`` under the same load limit, beside one place-and-route run, two
syntheses and a gate-level run, every job passed, the target took 20 min
15 s, and the longest jobs were tree_deep_cover_host (149 s) and
tree_preload_sp (139 s).
With the two-ended walker, ``make formal JOBS=2`` at commit bd260e3 passed
all 30 jobs beside two place-and-route runs, coverage and the mutants of the
two units, at a load average of 12 to 22.

The time limit is wall time, so a job that shares its core with other
processes reaches it sooner. In one ``make formal JOBS=4`` run at commit
5f6fd30, beside two place-and-route runs and other builds, the load average
of the 8 cores rose from 5 to about 22. Every job passed, the target took
20 min 56 s, and the wall time of a job was 1.3 to 3.6 times its process
time (the CPU time that SymbiYosys reports for its tools), more as the load
rose. The jobs with the longest process or wall time are listed below.

======================== ============ ========
Job                      Process (s)  Wall (s)
======================== ============ ========
tree_deep_cover_host     134          227
tree_preload_sp          120          223
pifo_preload_window      117          194
tree_deep_sp_ram_nodes   106          192
pifo_queues              93           269
tree_deep_host_order     83           278
======================== ============ ========

Two jobs had reached the limit in an earlier run of the continuous
integration script with ``JOBS=8`` on a loaded machine. The target therefore
runs at most four jobs at once whatever ``JOBS`` is (``FORMAL_PARALLEL``),
and it passes ``-l`` with the number of cores (``FORMAL_LOAD``) to make,
which then starts no job while that many processes are runnable on the
machine. A loaded machine takes the jobs one at a time, so the target takes
longer but no job has to share its core with the others. The jobs start in
order of their process time in the run above, longest first, so the short
ones fill in at the end. The longest process time leaves the limit 4.5 times
its length for load that arrives after a job has started. The schedule was
checked with a stand-in for SymbiYosys that sleeps for 2 s. It ran four jobs
at a time with ``JOBS=8 FORMAL_LOAD=100``, and one at a time with ``JOBS=8``
while the load average was about 20. In the run at 16aef3d, the first whole
run with this schedule, make started the second and third jobs of the
order (tree_preload_sp and pifo_preload_window) last, after the shortest
ones. The others started in their order.

The slowest jobs from before the block harness drove its reset and before
the deep tree node group was split are compared below with the run at
fca3304. Their earlier times were measured with
``make build/formal/<job>.pass``, one job at a time (some beside one other
SymbiYosys run), on the same machine at a load average of 2 to 17.

==================== ========== ================================
Job                  Before (s) After (s)
==================== ========== ================================
pifo_window          291        94
pifo_preload_window  274        119
pifo_queues          233        78
pifo_preload_heap    226        113
tree_deep_host_nodes 202        68 and 101 (ff_nodes, ram_nodes)
tree_deep_sp_nodes   191        85 and 117 (ff_nodes, ram_nodes)
==================== ========== ================================

11.4 Properties
---------------

The tree properties below hold in every step of every tree job that checks
their group. Each also runs as a concurrent assertion in Verilator: in
``jf_tree_inv_chk``, bound to ``jf_tree`` in the tree unit tests and in the
top-level builds, or in ``jf_tree_chk``, bound in the top-level builds. The relations to the ideal
PIFO are checked in simulation by the reference models of the tree and
top-level testbenches.

=============================== =============================================== ================================
Property                        Rule                                            Verilator assertion
=============================== =============================================== ================================
count_matches                   ``tree_count`` equals the live entries,         count_step, empty_flag,
                                ``tree_empty`` that they are none               first_valid_right
pop_takes_live_entry            a POP or REPLACE takes a live entry             pop_takes_candidate
pop_not_young                   and never the entry inserted one cycle before   pop_not_young, pop_skips_young
pop_takes_minimum               whose key is the smallest visible key           pop_takes_visible_minimum
pop_matches_candidate           and equals the entry shown one cycle before     pop_takes_candidate
first_valid_right               first and second valid for one and two entries  first_valid_right
first_is_minimum                the first entry is live and the smallest,       first_is_root_head, young_flag
                                flagged young when inserted one cycle before
second_is_next_minimum          the second entry is the next smallest           second_is_next_minimum
ff_nodes_sorted,                slots of every node sorted with a valid         top_nodes_sorted,
ram_nodes_sorted                prefix                                          all_nodes_sorted (small)
ff_tags_distinct,               tags of every node distinct                     all_tags_distinct (small)
ram_tags_distinct
ff_counters_match,              every counter equals the entries of its child   root_counters_match,
ram_counters_match,             node and below, a free slot heads an empty      all_counters_match (small),
tree_count_matches_root         child, and the root counters add up to          count_matches_root
                                ``tree_count``
ff_heap_order, ram_heap_order   no entry below a slot is smaller than the slot  top_heap_order,
                                                                                all_heap_order (small)
ram_head_mirror,                the head mirror of the first RAM level and the  head_copies_match (small)
ram_head_copy_match             head arrays below it equal slot 0 of their
                                nodes
held_entries_live               every held entry is live and held once, and     entries_counted (small), with
                                the held entries are as many as the live ones   the entries left to the models
=============================== =============================================== ================================

A node write still in flight is taken over the array contents, and a RAM
node under a zero parent counter reads as empty. A RAM node is checked while
no wave is computed at its level or at a RAM level above it, because until
the level above has written its node, a node may still hold what the array
held before it was used. The held entries are compared while every RAM level
is idle. Assertions marked small check every node in every cycle and are
built where the tree holds at most 64 entries, that is in the small
configurations. The block jobs prove the same tree rules in host order
together with the entry accounting, one live entry per backlogged queue, one
entry per queue and generation, and the key window, which ``jf_pifo_inv_chk``
checks in Verilator.

11.5 Reachability and limits
----------------------------

The deep cover jobs reach the events below, at the first step given for host
and SP order, in ``make formal`` at commit 16aef3d as at earlier commits.
Each event names the cycle in which it happens at a RAM level.

=============================== ========================================== ==== ====
Cover                           Event                                      Host SP
=============================== ========================================== ==== ====
reach_ram_forward_pop           level 2 pops and refills from the head     19   19
                                that level 3 computes in the same cycle
reach_ram_forward_replace       the same for a REPLACE whose entry goes    19   19
                                down
reach_ram_forward_under_push    the same while level 3 computes a push     19   19
reach_head_bypass_new           a level 3 head read bypassed by the write  20   20
                                computed one cycle before
reach_node_bypass_new           a level 3 node read bypassed in the same   20   20
                                way
reach_head_bypass_old           a level 3 head read bypassed by the write  21   21
                                computed two cycles before
reach_node_bypass_old           a level 3 node read bypassed in the same   21   21
                                way
reach_forward_chain             the last flip-flop level refills from a    22   19
                                level 2 head that itself comes from
                                level 3
=============================== ========================================== ==== ====

The deep proofs reach step 21, so every event above falls within them,
except the chain in host order. The forwarding events are followed by two
more checked steps, the bypasses of the older write by none. In host order
the chain is first reached at step 22, one step past the bound, so there it
is checked in simulation only. Five free operations fit within the deep bound (steps 17 to 21) and
the deep jobs start from one fixed state. Before the properties were
grouped, step 21 alone took about three minutes of solver time, so a bound
of 23 would not have fit the 600 seconds allowed per job. A deeper bound
has not been tried with the groups. The proofs are bounded, so a fault that needs
more operations than the bound, or another start state, is not excluded.
The full geometry (4 ways, 7 levels, RAM levels 3 to 6) is not proved, so
the three- and four-deep forwarding chains across RAM levels are left to
simulation. The block jobs run on the single-RAM-level configuration only.

12 Gate-level simulation
========================

``make gls`` checks the synthesized netlist of the small build. It reads
``rtl/jf_pifo_small.f`` with ``JF_CFG_SMALL`` and ``JF_ASAP7_MACROS``, the
file list and defines of ``make pnr``, and synthesizes it with
``syn/synth.tcl``, the script of ``make synth``, onto the ASAP7 RVT cells at
the slow corner. The netlist is written to ``build/gls/synth/jf_pifo_top.v``
and made again when a source under ``rtl/`` changes. Every array of the small
build is below the macro size, so the netlist holds standard cells only. The
macro models of ``rtl/lib/asap7`` are compiled in for any macro that a tiled
array brings in.

``SYNTH_FLATTEN`` selects the mapping, with the values of ``make synth``. The
default (``none``) keeps every module. With ``SYNTH_FLATTEN=units`` each unit
is flattened into one module and the unit boundaries are kept, which is how
the layout flow maps the one unit that it lays out. ``SYNTH_FLATTEN=tree`` is
accepted too but has not been run. Each mapping has its own folder
(``build/gls/`` and ``build/gls_units/``), so the netlists, builds and
results of the two never mix. Note that ``make pnr`` synthesizes through the
OpenROAD flow's own script, so even the flattened netlist has the same
sources, cells and flattening as the layout but not its exact gates.

The cell models come from ``$FLOW_HOME/platforms/asap7/verilog/stdcell`` and
are used where they lie. Icarus reads ``*RVT*.v`` and ``empty.v``. Verilator
reads the combinational files among them and the platform's ``dff.v``, and
takes the two flip-flops that the netlist uses (``DFFHQx4`` and
``DFFASRHQNx1``) from ``dv/gls/jf_gls_cells.v``, written from their Liberty
functions. The platform's model of ``DFFASRHQNx1`` is a sequential UDP that
Verilator 5.052 evaluates without non-blocking semantics, so a chain of two
such flip-flops shifts through in one clock. A first run with it lost every
AXI4-Lite ready after reset, while the same netlist passed in Icarus.

The target fails when any step fails. ``GLS_TESTS`` and ``GLS_SEED`` select
other tests, ``GLS_JOBS`` runs the steps in parallel, and the results and logs
are written to the ``results/`` folder of the mapping.

12.1 Top-level tests on the netlist
-----------------------------------

The tests are run by the harness and reference model of section 2, built
against the netlist with the flags of the RTL builds and run with
``+verilator+rand+reset+2``, so every flip-flop starts from a value drawn from
the seed. The generated C++ of the netlist is compiled at ``-O1``, because at
``-O2`` gcc had not finished after more than half an hour. The cells are
simulated with two-state values in Verilator, so unknown values are checked
by the Icarus step of section 12.2 only.

Both mappings keep the ports of every unit, and both name each unit module
after its instance (``jf_tree$jf_pifo_top.u_tree``), so
``dv/gls/jf_gls_bind.sv`` binds the monitors to the netlist modules under
those names in either netlist. A bind whose module is missing is dropped by
Verilator without a message, so the build fails unless every bound instance
is found in the model. A bind port that names a signal missing from the
netlist would become an undriven implicit net, also without a message, so
the build fails on Verilator's IMPLICIT warning as well. The refill path that
the tree monitor reports for the same-path figures is internal to
``jf_tree``, so the netlist bind ties it off and those figures are not
measured on the netlist. The checks that run on either netlist are listed
below.

=========================== ==== ==========================================
Check                       Runs Reason
=========================== ==== ==========================================
harness and model checks of yes  the tree operation and per-queue commit
section 2.3                      monitors read ports of ``jf_tree`` and
                                 ``jf_qm``, which both netlists keep
assertions of the two       yes  they read the same ports
monitors
``jf_regs_chk``             yes  reads ports of ``jf_regs`` only
``jf_tree_chk``             no   reads the node registers of the
                                 flip-flop levels and the stage registers
                                 of the RAM levels inside ``jf_tree``
``jf_tree_inv_chk``         no   reads the same registers
``jf_qm_chk``               no   reads the free list, the pipeline slots
                                 and the response FIFO inside ``jf_qm``
``jf_aft_chk``              no   reads the push FIFO and candidate
                                 registers inside ``jf_aft``, and
                                 instantiates the RTL ``jf_rank_clamp``,
                                 which neither netlist holds as a module
``jf_deq_chk``              no   reads the FIFO read strobe inside
                                 ``jf_deq``, and with units flattened also
                                 its pop register and FIFO level
``jf_rank_chk``             no   reads the stage-4 valid (``valid_e4``)
                                 inside ``jf_rank``
``jf_reclaim_chk``          no   reads the walker and record registers
                                 inside ``jf_reclaim``
``jf_pifo_inv_chk``         no   finds the nets between the units in the
                                 top module, but also reads the push FIFO
                                 of ``jf_aft`` and the flip-flop levels of
                                 ``jf_tree``
=========================== ==== ==========================================

Each checker marked no was tried by hand against both netlists at commit
6b7de11, in a Verilator lint run with its bind renamed to the netlist module
and IMPLICIT warnings on. Every one failed on the signals given in the
table, either as a missing name or as an implicit net. The three that run
passed the same lint with no IMPLICIT warning. These lint runs are not part
of the target.

The invariants of the requirements are therefore checked on the netlist only
as far as the model sees them from the ports and monitors (one live entry per
backlogged queue, the free count read back at the end of
``reset_mid_traffic``, pop order and keys). Heap order and the subtree
counters inside the tree are not checked on the netlist.

12.2 Reset from unknown state
-----------------------------

``dv/gls/jf_gls_reset_tb.v`` runs the netlist in Icarus Verilog, with four
states and the same cell models, so every flip-flop and memory bit starts
unknown. The testbench holds every input at a known idle value and clocks the
netlist for four cycles before reset, which must leave the control outputs
unknown, so the run shows that it starts from unknown state. It then asserts
``rst_n`` between clock edges for four cycles, releases it, and checks in
every cycle from the assertion on that each of the eight control outputs
(``s_enq_tready``, ``m_rsp_tvalid``, ``m_deq_tvalid``, ``s_axil_awready``,
``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready`` and
``s_axil_rvalid``) is 0 or 1. In reset all eight must be 0, and during
initialization no ready output may rise before the other three. After the
four ready outputs rise together, a read of STATUS must return OKAY with
INIT_DONE set, and 64 idle cycles follow. Data outputs are not checked,
because they may stay unknown while their valid is low.

12.3 Results
------------

Both mappings were run at commit 6b7de11, each from an empty build directory
and one after the other, on the shared 8-core machine while two layout runs
of four threads each were using it. The table below gives each netlist and
the time of each step of the target.

============================= ============= ================================
Figure                        ``make gls``  ``make gls SYNTH_FLATTEN=units``
============================= ============= ================================
cells                         92,094        86,432
flip-flops with async reset   4,194         4,178
flip-flops without reset      9,981         8,869
cell area                     12,578 um2    11,585 um2
synthesis                     3 min 56 s    4 min 56 s
Verilator build, two cores    5 min 46 s    4 min 35 s
``reset_mid_traffic``         0 s           0 s
``rand_mix``                  49 s          43 s
Icarus build and run          33 s          26 s
whole target                  11 min 7 s    10 min 39 s
============================= ============= ================================

Every step passed on both netlists, and the two printed the same INFO, METRIC
and COVER lines for each test. The counts are given below.

========================== ======== =========================================
Step                       Seed     Run
========================== ======== =========================================
``reset_mid_traffic``      1        3,876 cycles, 9 resets, 2,215 pops,
                                    185 rollbacks
``rand_mix``               1        325,234 cycles, 74 resets, 86,065 pops,
                                    6,666 rollbacks, 148 policy changes
reset from unknown state   none     ready outputs rise 10 cycles after
                                    reset, 82 cycles checked, STATUS read
========================== ======== =========================================

At commit 7bed2eb, which adds the IMPLICIT check, the Verilator and Icarus
steps were run again on the same two netlists and passed with the same
counts (6 min 17 s and 6 min 28 s for the flattened and the
hierarchy-kept netlist). The RTL build of the same tests and seeds, run at
the same commit, printed the same lines as both netlists. This comparison
was made by hand and is not part of the target. Earlier runs of the
hierarchy-kept netlist passed on commits a486e8b (85,713 cells), edcc3a5
(86,101 cells) and 09c9d17 (92,094 cells).

Both mappings passed again at commit aa342ac, the release RTL, one after the
other from empty build directories beside one place-and-route run and two
syntheses. The hierarchy-kept netlist had 109,297 cells and its target took
16 min, and the flattened one 101,064 cells and 14 min. On both netlists
``reset_mid_traffic`` ran 4,616 cycles with 9 resets, 2,652 pops and 322
rollbacks, ``rand_mix`` ran 319,355 cycles with 66 resets, 86,369 pops and
6,725 rollbacks, and the ready outputs rose 10 cycles after reset from
unknown state, with 82 cycles checked. The counts differ from those above
because the RTL and the tests changed in between.

Two gates were changed by hand in copies of the netlist of commit a486e8b, to
see that the runs can fail. An XOR2 made XNOR2 in a key comparator of the root node failed
``reset_mid_traffic`` with pop-order errors, and ``rand_mix`` did not end
within 10 minutes. An AND2 made OR2 elsewhere in ``jf_tree`` passed both
tests, so the two tests do not reach every gate of the netlist.

In a copy of the flattened netlist of commit 6b7de11, an XOR2 that takes
bit 13 of the push key in ``jf_tree`` was made XNOR2 by hand.
``reset_mid_traffic`` passed, and ``rand_mix`` failed with a pop-order
error at cycle 12,768 and then timed out waiting for the drain before a
policy change. Both simulators run the cells with zero delay. The netlists that ``make pnr``
places and routes, with their buffers and clock tree, have not been
simulated.

13 Layout
=========

``make pnr PNR_TOP=<unit>`` runs the OpenROAD flow from synthesis to the
final report on one unit, because the whole block is far above the 40,000
cells that route in reasonable time and memory on this machine (459,855
cells at full size in ``make synth`` at commit aa342ac). ``PNR_SIZE=small``, the default, reads
``rtl/jf_pifo_small.f`` and ``PNR_SIZE=full`` reads ``rtl/jf_pifo.f``. Both
define ``JF_ASAP7_MACROS``, so an array above 4,096 bits is tiled onto
fakeregfile macros, which the flow's macro placer places. Every unit is laid
out from the same config (``syn/config.mk``) and SDC (``syn/jf_pifo.sdc``)
with a 2,778 ps clock. The ports of the block keep a budget of 30 percent of
the period (maximum delay) and 5 percent (minimum). A net between two units
is given a boundary time *s*, the time after the clock edge at which it is
due at the boundary. The unit that drives it gets an output delay of the
period less *s* and the unit that receives it an input delay of *s*, so the
two sides of every crossing add up to exactly one period, and a unit that
passes a net through keeps the time between the boundary times of its input
and its output. A path through two or three units is thereby held to one
period in all, as in the whole block. The minimum delay is 0 on both sides
of a crossing, so the driving unit need only launch after the clock edge and
the receiving unit holds against a signal that changes at the edge. The
ports take the names of the nets of the top level, except three inputs
whose nets the SDC names (``tree_sp_mode``, ``qm_tick_e0``,
``tree_first_key``). Outputs that no unit reads keep the block's budget.

The boundary times come from OpenSTA at the WC corner, with an ideal clock,
zero port delays and the fan-out buffering of ``make synth``: on the flow's
synthesis of each unit at the small size, and on the units of the full-size
``make synth`` netlist, both at commit 403bd4e. For every port it gives the
worst path from a register to an output, from an input to a register and
from an input to an output. The slack of a path that crosses units is shared
evenly among the units it passes. A net is due at 30 percent of the period,
or at 70 percent where its driving side is the longer, unless that would
leave a unit less than this share, and the SDC lists every other net with
the figures behind it. Where the two sizes differ, a second time applies at
full size (``PNR_SIZE``). The paths named in the table below cross three
units each: the refill clamp from the next word (``qm_la_next`` to
``tree_op_refill_clamp``), the push clamp from the window registers
(``rank_sp_rh_q`` to ``tree_op_push_clamp``) and the read address of the
candidate select (``tree_second_entry`` to ``aft_la_index``). Each figure is
the need of a unit and its budget (ps).

===================================== ===== ============ ============== ============
Path (units in order)                 Size  Driving      Feed-through   Receiving
===================================== ===== ============ ============== ============
refill clamp (jf_qm, jf_aft, jf_tree) small 99 of 415    1,075 of 1,375 744 of 988
\                                     full  471 of 550   1,089 of 1,160 989 of 1,068
push clamp (jf_rank, jf_aft, jf_tree) small 160 of 390   1,082 of 1,315 844 of 1,073
\                                     full  160 of 390   930 of 1,170   1,015 of 1,218
read address (jf_tree, jf_aft, jf_qm) small 897 of 1,375 88 of 570      498 of 833
\                                     full  972 of 1,375 57 of 570      326 of 833
===================================== ===== ============ ============== ============

The worst setup slack of each unit before placement is listed below (ps),
from the same OpenSTA run with the earlier SDC, which gave every port 30
percent of the period, and with the boundary times. The full-size figures
are those of the units of the ``make synth`` netlist. With the boundary
times no unit misses the clock before placement. The earlier SDC left
``jf_aft`` short at both sizes and ``jf_rank`` at full size, because it gave
a feed-through 1,112 ps and a receiving unit 1,945 ps whatever the path
needed, and it passed paths across units of up to 1.8 periods.

============== ============== ======= ============= =======
Unit           Small, earlier Small   Full, earlier Full
============== ============== ======= ============= =======
``jf_qm``      +920.4         +243.8  +1,111.2      +79.4
``jf_aft``     -111.2         +233.0  -105.0        +71.4
``jf_tree``    +957.8         +228.9  +419.7        +79.0
``jf_rank``    +23.0          +230.4  -173.4        +230.4
``jf_deq``     +785.3         +300.9  +867.9        +300.9
``jf_regs``    +1,499.7       +421.8  +1,435.1      +421.8
``jf_reclaim`` +1,392.1       +371.3  +958.2        +312.9
============== ============== ======= ============= =======

The port delays are given against a virtual clock (``clk_chip``) whose
source latency stands for the insertion delay of the chip's clock tree at
the registers beside the unit, and the real clock carries the same figure as
ideal latency until the flow propagates its own tree. ``syn/config.mk`` sets
it to 850 ps at full size, within the 730 to 1,040 ps that the full-size
``jf_rank`` tree reached at commit ffc27e7, and to 0 at the small size, whose
units have short trees and were signed off with the clock at the port. One
SDC serves both corners, and OpenSTA's ``set_clock_latency`` takes no
corner, so the setup checks use the slow-corner figure and every hold check
is moved to the fast-corner figure, 400 ps at full size (0.47 of 850 ps, the ratio of FF to
SS delay on the worst paths of three units). The SDC lowers every input
minimum delay and raises every output minimum delay by the 450 ps
difference. At full size the input hold checks at the slow corner are thus
about 450 ps stricter than the chip's tree would make them, which the flow
meets with hold buffers on short input paths. The config is the same for
every unit of a size, and the SDC sets no timing exception.

``syn/pnr_check.tcl`` runs at the end of ``make pnr`` and writes
``jf_signoff.rpt`` in the unit's report folder, one line per figure, ending
in ``PASS`` or in a ``FAIL`` line that names every figure out of its limit.
``make pnr_check`` runs it alone on the layout that an earlier ``make pnr``
left in the build folder. It implements no check of its own. It reads the
router's violation count from the flow's metrics and runs the stock
OpenROAD and OpenSTA commands on the final layout (``6_final.odb``), with the
SDC that the flow wrote beside it and the parasitics that the flow extracted
(``6_final.spef``), with propagated clocks. A figure that is missing or is
not a number fails like one out of its limit, and a file that cannot be read
stops the check with a ``FAIL`` line. The report is opened before anything
is read, so a check that stops early never leaves an older ``PASS``. The
figures and their limits are listed below.

===================== ================================================ ========
Figure                Source                                           Limit
===================== ================================================ ========
router DRC violations ``detailedroute__route__drc_errors`` in the      0
                      flow's ``5_2_route.json``, after the last
                      iteration
design_is_routed      ``design_is_routed``, every signal net routed    1
check_placement       ``check_placement``, every instance placed and   1
                      legal
check_setup warnings  ``check_setup``: ports without a delay,          0
                      unclocked registers, unconstrained endpoints,
                      loops and generated clocks
check_setup passed    its return value                                 1
setup slack           ``report_check_types -max_delay -recovery`` at   0 or more
                      WC and at BC, smallest over the path groups
hold slack            ``report_check_types -min_delay -removal`` at    0 or more
                      WC and at BC, smallest over the path groups
===================== ================================================ ========

The SDC gives the port delays against the virtual clock ``clk_chip``, so
``check_setup`` counts every data port as constrained and the port paths
form their own path group. Slew, capacitance and fan-out limits are not
checked. The router's violation count is the only DRC of the sign-off, and
no check traces the routed shapes of a net for opens.

The stand-alone checker of the router (``drt::check_drc``) is not part of the
check, because its markers on a routed layout are false. It checks the layout
in tiles of seven global-routing cells (3.99 um) and loads only the wiring
within 4 um of each tile, yet it also reports what it finds at the edge of
that window. A wire that starts just beyond the edge is left out while the
vias on it are loaded, because their enclosures reach 5 nm further. The
checker then sees two via enclosures of one net with a gap between them, or a
line end where the wire runs on. It was run by hand with two threads on the
routed layouts (``5_2_route.odb``) in the table below, where the router's
report lists no violation.

======= ===== ======= ======= ========= ===== ======
Unit    Build Commit  Markers Layers    Time  Memory
======= ===== ======= ======= ========= ===== ======
jf_regs small 70f693a 49      M2, M3    178 s 9.1 GB
jf_deq  full  d4bda8b 55      M2, M3    75 s  3.6 GB
jf_tree small bb3fbb3 84      M2 to M4  126 s 6.8 GB
======= ===== ======= ======= ========= ===== ======

Every marker lies within 20 nm of a window edge, and each of the 34
metal-spacing gaps that it flags is covered by metal in the final GDS. The
final ``jf_regs`` layout gives the same 49 markers as the routed one. Checked
with ``-box``, the ``jf_regs`` marker at x = 8.0 um appears only when the box
takes in the tile at x = 0 to 3.99 um, whose window ends at 7.99 um.

13.1 Results
------------

Every unit was laid out again at the small size with the boundary times of
section 13 (``make pnr PNR_TOP=<unit> PNR_CORES=2``, jf_qm resumed with
``PNR_CORES=3`` from its global routing after its first detailed routing was
killed when the machine ran out of memory). The runs shared an 8-core machine
with 24 GB. Slack is in picoseconds, cells are those of the detailed
placement (tap cells counted, fill cells not), and the area is the
standard-cell area of the final layout (``6_report.json``). Every row was
checked with ``make pnr_check`` against the SDC at commit bfd482e, which
moved the boundary times of ``tree_op_refill_clamp`` (1,790 to 1,830 ps) and
``aft_dec_valid`` (833 to 900 ps) after the runs. Before that move the check
failed on jf_aft by 7.27 ps (``tree_op_refill_clamp[0]``) and 4.07 ps
(``aft_dec_valid``) at the WC corner, and every other unit gave the figures
below. The RTL of each unit at the commit of its run equals the current RTL.

========== ===== ======= ====== ======== ======== ======= ======== ======= === ======
Unit       Build Commit  Cells  Area um2 WC setup WC hold BC setup BC hold DRC Result
========== ===== ======= ====== ======== ======== ======= ======== ======= === ======
jf_tree    small ec1a139 8,303  1,032.0  +147.6   +38.6   +299.2   +17.6   0   pass
jf_deq     small 3cf2be0 3,772  509.1    +106.3   +17.8   +253.9   +8.9    0   pass
jf_reclaim small 3cf2be0 4,584  647.7    +220.9   +16.2   +544.6   +12.4   0   pass
jf_regs    small dd38fc2 11,908 1,767.0  +183.1   +38.6   +356.4   +25.1   0   pass
jf_rank    small b5f70d7 18,449 2,415.7  +19.5    +56.1   +202.1   +20.9   0   pass
jf_aft     small b5f70d7 27,056 3,521.5  +9.6     +0.0    +274.3   +0.0    0   pass
jf_qm      small ec1a139 30,713 4,633.1  +11.5    +52.6   +208.8   +21.8   0   pass
========== ===== ======= ====== ======== ======== ======= ======== ======= === ======

The hold slack of jf_aft is exactly 0 at both corners on a port that the
unit passes straight through, whose minimum delays are 0 on both sides. The
hold check of such a net belongs to the registers of the receiving unit. The
earlier layouts of these units, with every port at 30 percent of the period,
passed at commits 2aadb9f (jf_tree, jf_reclaim), 5f6fd30 (jf_deq), 67c3739
(jf_regs, jf_rank) and 16aef3d (jf_qm), and jf_aft did not finish.

The current check was run on a new ``jf_deq`` layout of the small build at
commit 5f6fd30 (``make pnr PNR_TOP=jf_deq PNR_CORES=2``, 29 min in all, of
which detailed routing took 19 min, on the shared machine). The flow
placed 3,889 cells (tap cells counted, fill cells not). The report it gave
is listed below and ends in ``PASS``.

===================== ========
Figure                Value
===================== ========
router DRC violations 0
design_is_routed      1
check_placement       1
check_setup warnings  0
check_setup passed    1
WC setup slack (ps)   891.02
WC hold slack (ps)    9.10
BC setup slack (ps)   1470.45
BC hold slack (ps)    51.37
===================== ========

The flow's own final report (``6_finish.rpt``) gives 891.02 ps as the worst
setup slack over both corners.


13.2 Runs on faulty layouts
---------------------------

The check was run with ``make pnr_check BUILD=<copy>`` on copies of the
``jf_deq`` layout of the earlier section 13.1 table (commit 5f6fd30), each
with the fault given below, when the check still read the flow's
``6_final.sdc``. Every run failed with the figures shown, and the unchanged
copy passed. The check now reads the SDC of the repository, and the two SDC
faults were run again on a copy of the ``jf_deq`` layout of commit 3cf2be0
with a faulty copy of the repository (last two rows).

=================================================== ==============================
Fault                                               Failing figures
=================================================== ==============================
router count in ``5_2_route.json`` set to 1         router DRC violations (1)
router count deleted from ``5_2_route.json``        router DRC violations (-)
``set_output_delay`` lines deleted from the flow's  check_setup warnings (2: 72
``6_final.sdc``                                     outputs without a delay, 72
                                                    unconstrained endpoints),
                                                    check_setup passed (0)
clock period of 1,000 ps in ``6_final.sdc``         WC setup slack (-886.98), BC
                                                    setup slack (-307.55)
global-route database copied as ``6_final.odb``     design_is_routed (0)
one flip-flop set unplaced in ``6_final.odb``       check_placement (0)
``6_final.spef`` deleted                            check stopped, the SPEF cannot
                                                    be read
``set_output_delay`` lines deleted from             check_setup warnings (2: 72
``syn/jf_pifo.sdc``                                 outputs without a delay, 72
                                                    unconstrained endpoints),
                                                    check_setup passed (0)
``clk_period`` of 1,000 ps in ``syn/jf_pifo.sdc``   WC setup slack (-1,390.95), WC
                                                    hold slack (-71.15), BC setup
                                                    slack (-1,139.06), BC hold
                                                    slack (-12.08)
=================================================== ==============================

The clock fault in the flow's SDC left hold slack unchanged, because that
copy gives the port delays in picoseconds. In the repository's SDC the
block's port delays are fractions of the period, so the same fault moves
hold slack too.

13.3 Full size
--------------

The full-size netlist of ``make synth`` at commit aa342ac gives the unit
sizes below, with fan-out buffers counted as cells and the macros counted
apart. Every macro is a ``fakeregfile_128x64`` (8.36 by 33.6 um) except ten
``fakeregfile_32x46`` in the tree. A unit of about 40,000 cells or fewer can
be laid out at full size on this machine.

=========== ======== ======= ==============================================
Unit        Cells    Macros  Full-size layout
=========== ======== ======= ==============================================
jf_deq      4,274    0       pass (section 13.1)
jf_reclaim  22,041   128     meets the clock after the clock tree, global
                             routing not finished
jf_rank     30,864   128     misses the clock after the clock tree
jf_regs     31,425   256     misses the clock after the clock tree
jf_aft      73,841   480     too large, not run
jf_qm       90,596   768     too large, not run
jf_tree     206,036  186     too large, not run
=========== ======== ======= ==============================================

``jf_deq``, which has no macros, was laid out with the settings of the small
build (2 um macro halo, 40 % utilization), before the full-size settings
(3.5 um side halo, 30 % utilization) were introduced. The units with macros
were run with ``make pnr PNR_SIZE=full`` as listed below. The first four
runs gave the port delays against the clock at the port. From commit 5f6fd30
on they are given against the virtual clock ``clk_chip`` with 850 ps of
source latency (section 13).

=========== ======= ================================================================
Run         Commit  Outcome
=========== ======= ================================================================
jf_reclaim  5ebd6c1 Failed in the power grid. Two macros placed 4.84 um apart left
                    a row channel of 0.8 um between their 2 um row halos, too
                    narrow for the grid's M5 straps, while channels of 2.3 um and
                    wider were repaired.
jf_regs     5ebd6c1 Stopped after 62 min in global placement, at an estimated
                    routing congestion of 2.4 with 46 % of the tiles over
                    capacity.
jf_reclaim  2dc7662 Full-size settings, 384 macros. Worst setup slack -1,212.9 ps
                    after resizing, -1,167.9 ps after detailed placement and
                    -1,323.8 ps when the run was stopped in the clock tree step
                    after 127 min. The worst path ran from the walker count
                    through the slot decision to the read enable of one of 384
                    record RAM banks.
jf_rank     ffc27e7 Worst setup slack -209.1 ps after detailed placement and
                    -417.6 ps after the clock tree, at the ``rank_sp_rh`` output,
                    because the clock tree's 0.73 to 1.04 ns of insertion delay
                    was charged to the outputs. Stopped in global routing after
                    100 min.
jf_regs     4e83661 Stopped after 41 min in global placement.
jf_reclaim  d3c38d9 Read-ahead RAM FIFOs and packed arrays, 128 macros. Worst
                    setup slack +206.2 ps after detailed placement and +166.1 ps
                    after the clock tree. Global routing had overflow on the read
                    data of the walker free list's banks, falling from about
                    1,990 congested tiles after 5 extra iterations to 281 after
                    15. The run was stopped at the 17th of 30 extra iterations,
                    2 h 12 min after the start, to free the machine.
jf_rank     5f6fd30 Worst setup slack -322.8 ps after detailed placement and
                    -59.7 ps after the clock tree. The worst path after placement
                    runs from the ``tree_first_entry`` input through the window
                    update to an SP round base register. Register to register
                    the worst slack was +617.7 ps after placement. Stopped in
                    global routing at the 4th extra iteration, 2 h 38 min after
                    the start.
jf_regs     5f6fd30 Worst setup slack -934.4 ps after detailed placement and
                    -808.7 ps after the clock tree. The worst path runs from a
                    bank of a counter copy through the bank select of its 64
                    macros to the AXI4-Lite read data register. Stopped in
                    global routing, 2 h 29 min after the start.
=========== ======= ================================================================

The figures are the flow's own reports at the WC corner
(``3_detailed_place.rpt`` and ``4_cts_final.rpt``). No run with macros
reached detailed routing. The RTL of ``jf_rank`` and ``jf_regs`` at commit
5f6fd30, and that of ``jf_reclaim`` at commit d3c38d9, equals the released
RTL in function (section 13.4).

The read-ahead FIFOs and the packing closed the walker's path in
``jf_reclaim``. The two misses left are both wires across a die that the
macros make several times larger than the small build's. In ``jf_regs`` the
address of a counter read fans out to 64 banks and the read data comes back
through their bank select in the same cycle, which a register on each side
of the banks would split. That register stage is now in the RTL
(microarchitecture document, section 7.4) and has not been laid out at full
size yet. In ``jf_rank`` the tree's head entry enters the window update from
the port, and the 30 percent input budget leaves too little for that update.

13.4 RTL changed after a layout
-------------------------------

Three changes reached the RTL after some of the layouts above were made, and
none of them changes the function of a module. The one-hot OR muxes of the
RAM wrappers became one module, ``jf_or_mux`` (commits 4fd75a2 and 8284840),
the SP mode copies of the tree became ``jf_tree_mode_copy`` (commit b77bd16),
and the SP class tests of ``jf_rank_clamp`` were moved ahead of the class
select (commits 790e11f and 2f41224). Each new module was compared with the
module it replaced by the runs listed below, none of which is a make target
or part of continuous integration. Each run was also made once against a
copy with a deliberate fault and failed there.

================== ============================================================
Module             Run
================== ============================================================
``jf_ram_1r1w``,   Yosys ``equiv_make``, ``equiv_simple -seq 2``,
``jf_ram_1rw``     ``equiv_induct -seq 2`` and ``equiv_status -assert`` after
                   ``memory -nomap`` and ``async2sync``, with the macros as
                   black boxes, for each of the 112 shapes that the two builds
                   and the RAM testbench use, with and without
                   ``JF_ASAP7_MACROS`` (commit 8284840 against commit 2f3510b)
``jf_tree`` and    the same steps on each module instance of both builds, with
its levels         and without ``JF_ASAP7_MACROS`` (commit b77bd16 against
                   commit 2f3510b)
``jf_rank_clamp``  a Yosys miter of the two modules, written as an AIG and
                   proved unsatisfiable by ABC ``iprove`` (commit 2f41224
                   against commit 16aef3d)
================== ============================================================

The layouts of section 13.1 made before these commits therefore stand for
the released RTL of their units. The flow's synthesis of the small
``jf_tree`` keeps 732 flip-flops before and after the mode copies moved, 5 of
them the kept copies.

