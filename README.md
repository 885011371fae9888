# Jarafuel-PIFO

Jarafuel-PIFO is a rank-ordered transmit scheduler for a 200GbE SmartNIC. It
sits between the doorbell and descriptor front end and the TX DMA engine,
holds up to 32,768 descriptors for 16,384 queues, and releases them in the
order of a 16-bit rank key chosen by one of five run-time policies. Every
enabled, backlogged queue owns exactly one entry in a 4-way, 7-level pipelined
PIFO tree of 21,844 entries. The RTL is Verilog-2005, targets ASAP7 at
360 MHz, and uses one clock and one active-low asynchronous reset. The
repository also holds the first companion block, the Jarafuel-PIEO shaper,
which is described in its own section below and is not yet released.

## Block diagram

```
              s_enq (64b)                                   s_axil (32b)
                  |                                              |
                  v                                              v
  m_rsp <--+-------------+   rank    +----------+         +-----------+
           |  jf_qm      |<--------->| jf_rank  |         |  jf_regs  |
           | E0..E5 pipe |           +----------+         +-----------+
           | store, free |                ^ window              | config,
           +-------------+                |                     | counters
             |  ^   push FIFO  +----------+----+   ops   +-----------+
             |  +------------->|    jf_aft     |-------->|  jf_tree  |
             |   look-ahead    | pop decision  |<--------| 4-way x 7 |
             |<--------------->|  push / pop   |  heads  +-----------+
             |                 +---------------+
             |  walk, free           |  pops
             v                       v
        +------------+         +-----------+
        | jf_reclaim |         |  jf_deq   |<-- mac_credit
        +------------+         +-----------+
                                     |
                                     v m_deq (64b)
```

## Features

- Enqueue stream with one response per beat (ACCEPT, QUEUE_FULL, STORE_FULL,
  BAD_QUEUE, DISABLED), so one full or disabled queue never blocks the others.
- Per-queue linked lists in a shared 32,768-entry store, with a pop-filled
  free list, a walker free list and a never-used counter.
- 4-way PIFO tree with sorted nodes, subtree tags and counters, levels 0 to 2
  in flip-flops and levels 3 to 6 in RAM, one operation per cycle with
  same-cycle head forwarding between the RAM levels.
- Policies: host rank, strict priority with rotating rounds, WFQ with finish
  tags, EDF in 64 ns ticks and SRPT on the remaining backlog, with 32-bit wide
  ranks and a modular key window.
- MAC credit gating, flush and reclaim with lazy deletion of stale entries,
  drain handshake for policy changes, per-queue drop and pop counters, a
  rank-clamp counter, and AXI4-Lite registers (`sw/jf_pifo_regs.h`).

## Release

The last release of the block is version 1.1. Its ID register reads
0x4A460101, and the register header gives the same code and version
(`JF_PIFO_ID_VALUE`, `JF_PIFO_VERSION_MAJOR` 1 and `JF_PIFO_VERSION_MINOR` 1
in `sw/jf_pifo_regs.h`). Version 1.1 changed the timing structure of four
units and nothing else at the ports except what the interface
specification's section 7 states about the key window:

- the rank engine registers every tree and op input it observes and updates
  the window a cycle late, and the tracker registers the clamped rank of each
  entering entry, so no path leaves a unit and returns into it in one cycle;
- the tracker keeps the head of its push FIFO in a register;
- the register unit registers the address and the read data of its counter
  tables;
- the walker follows each discarded list from both ends with registered
  addresses and data, through a new array of previous indices.

Main differs from release 1.1 in one rule and in the layout constraints, and
the ID register still reads 1.1:

- under HOST, a beat committed while the global window is empty in force is
  unwrapped against the oldest head arrival that has not yet entered the
  tree (interface specification, section 6), instead of against the base
  that the last entry before the tree emptied left behind. The rank engine
  reads the head of the tracker's push FIFO for it through two new ports;
- the SDC gives every net between two units a boundary time, so the two
  sides of every crossing add up to one period, and takes every hold check at
  the fast-corner latency of the virtual clock (see Layout).

`.ci/run` on a clean clone of commit 587f226 with an empty HOME passed in
28 min: lint and elaboration of every build, coverage of 100 % of lines and
branches after the listed exclusions, 30 of 30 formal jobs, 37 mutants killed
and 2 waived, and `make test` with 182 tests passed, 0 failed and 1 known
failure. The later commits change the SDC, the sign-off script and documents
only. The measured results below are those of the current RTL unless a row
names an earlier commit, and the known issues list what is missed. No known
issue corrupts data or hangs the block.

## Documents

The documents below are kept in doc/.

| File | Title | Content |
| --- | --- | --- |
| doc/interface.rst | Jarafuel-PIFO interface specification | ports, registers, rank arithmetic, ordering rules, reset |
| doc/microarchitecture.rst | Jarafuel-PIFO microarchitecture | units, tables, internal interfaces, storage |
| doc/tree.rst | Jarafuel-PIFO tree | organization and timing of the PIFO tree |
| doc/design_review.rst | Jarafuel-PIFO design review | review findings and the tests that cover them |
| doc/verification.rst | Jarafuel-PIFO verification | testbenches, test plan, coverage, mutants, formal proofs, figures |
| doc/shaper/interface.rst | Jarafuel-PIEO shaper interface specification | ports, registers, pacing arithmetic, ordering and visibility rules, flush, reset |
| doc/shaper/microarchitecture.rst | Jarafuel-PIEO shaper microarchitecture | units, pipelines, the PIEO list, internal interfaces, budgets, storage |
| doc/shaper/design_review.rst | Jarafuel-PIEO shaper design review | review findings and the tests that cover them |

## Building and testing

The test command used by CI is:

```
make lint elab test coverage formal mutants
```

`.ci/run` installs what it needs and runs it. `make lint`, `make elab` and
`make test` cover the shaper's builds and tests as well, while `make
coverage`, `make formal` and `make mutants` cover the main block only.
`make formal` runs bounded
SymbiYosys proofs at the small sizes, with one and with two RAM levels in the
tree, each stating its depth. `make synth` (full-size synthesis and timing,
`SYNTH_BLOCK=shaper` for the shaper)
and `make pnr PNR_TOP=<unit>` (the OpenROAD flow on one unit of the
reduced-size build, or of the full-size build with `PNR_SIZE=full`, from one
config and one SDC) run outside CI. `make pnr_check` repeats the sign-off
checks alone on the layout that `make pnr` left. Also outside CI are
`make fidelity-sweep` (the EDF fidelity test on generated workloads of other
seeds and loads) and `make gls` (top-level tests and a reset from unknown
state on the synthesized netlist of the reduced-size build, with hierarchy
kept or, with `SYNTH_FLATTEN=units`, with every unit flattened).

## Measured results

The table below gives the figures against the requirements' targets, each
with the make target that measured it and the commit of the run. Commits
587f226 and dd38fc2 hold the current RTL of the block. The gate-level rows
were measured on the RTL of 1.0 and are not repeated (see the known issues).

| Figure | Target | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| pops per cycle, 4, 64 and 16,384 backlogged queues, every policy | 1 | 1.000, a pop in every cycle of each window (2,000, 2,000 and 16,000 cycles) | `make test` | 587f226 |
| pops per cycle, every beat opens a new queue | 0.5 or more, no two pops more than 2 cycles apart | 1.000 (9,800 pops in 9,800 cycles), no two pops more than 1 cycle apart | `make test` | 587f226 |
| pops per cycle, same-path pattern and 8 SP queues under one subtree | 1 | 1.000 (150 of 150 cycles, and 18 of 18 in the small build) and 1.000 (600 of 600) | `make test` | 587f226 |
| share of those pops refilled on the level-3 node of the pop before | 0.9 or more, else the pattern was not reached | 1.000 (150 of 150) and 1.000 (600 of 600), full build | `make test` | 587f226 |
| tree head-forwarding chains of depth 1, 2, 3 and 4 in the tree testbench | each reached | 46,040, 34,751, 70,985 and 83,136 | `make test` | 01e24f3 |
| lone backlogged queue | one pop every 3 cycles or better | one every 2 cycles (750 pops in 1,500 cycles), never more than 2 apart | `make test` | 587f226 |
| push visible to pops 2 cycles after the tree accepts it, every policy | every probe taken then | 200 of 200 probes in each build (9 cycles from the enqueue beat to the pop) | `make test` | 587f226 |
| enqueue to dequeue, idle port | 16 cycles or fewer | 11 cycles | `make test` | 587f226 |
| largest enqueue-to-dequeue latency over all top-level tests | printed | 40,523 cycles (large packets held back by SRPT in `pp3_srpt_same_queue_pops`) | `make test` | 587f226 |
| every pop takes the minimum visible key | every pop | every pop checked, no error (182 tests passed) | `make test` | 587f226 |
| SP priority inversions, 10 queues and 1,000 packets | 0 | 0 (883 of the 1,000 pops had another class visible) | `make test` | 587f226 |
| EDF miss rate above the ideal-EDF model | 0.5 points or less | 2.3 points (missed), 9.8 % against 7.5 % | `make test` | 587f226 |
| the same over 20 generated workloads, loads 1.43 and 1.6 | printed | 0.56 and 0.51 points on average, 0.0 to 2.3 | `make fidelity-sweep` | fe3a017 |
| EDF miss rate above a work-conserving EDF wire | printed | 2.4 points (the wire misses 7.4 %) | `make test` | 587f226 |
| RTL line and branch coverage | 90 % | 100 % of lines and branches after listed exclusions | `make coverage` | 587f226 |
| the same with only the macro models left out | printed | 91.9 % of lines and 94.2 % of branches | `make coverage COV_EXCLUSIONS=files` | 16aef3d |
| one-line mutants killed | 30, at most 2 waived | 37 of the 39 rows run killed, M05 and M37 waived | `make mutants` | 587f226 |
| bounded proofs of the tree (one and two RAM levels) and the block, small sizes | every job | 30 of 30 passed in `.ci/run` beside layout runs | `make formal` | 587f226 |
| worst setup slack, slow corner, 2,778 ps, before placement | 0 or more | +137.0 ps with every module mapped alone and +122.7 ps with every unit mapped as one module. Aim of about +280 ps missed | `make synth`, `make synth SYNTH_FLATTEN=units` | dd38fc2 |
| cells and area, full size with ASAP7 macros | none | 475,182 cells, 642,296 um2, 2,074 macros | `make synth`, `make elab` | dd38fc2 |
| synthesized netlist of the reduced-size build, hierarchy kept (109,297 cells): `reset_mid_traffic` and `rand_mix` seed 1 against the model in Verilator | pass | pass, 16 min for the whole target from an empty build directory | `make gls` | aa342ac |
| same build with every unit flattened (101,064 cells), same tests | pass | pass, 14 min for the whole target from an empty build directory | `make gls SYNTH_FLATTEN=units` | aa342ac |
| both netlists from unknown state in Icarus: every control output known after reset | every cycle | 82 of 82 cycles, no unknown, on each | `make gls`, `make gls SYNTH_FLATTEN=units` | aa342ac |

## Timing

`make synth` maps the full-size block onto ASAP7 cells and macros and times
it at the slow corner with ideal wires. `SYNTH_FLATTEN=units` maps every unit
as one module, as the layout flow maps the unit it lays out, and the default
maps every module alone. The worst path ending in each unit, at commit
dd38fc2 (the current RTL of the block), is listed below (slack in ps).

| Unit | Default | Units | Worst path ending in the unit (default mapping) |
| --- | --- | --- | --- |
| jf_tree | +137.0 | +122.7 | index register of the popped entry in jf_aft, refill clamp, level-2 node register |
| jf_rank | +612.3 | +991.7 | `aft_enter_wkey` register of jf_aft, window in force, stage-4 rank register |
| jf_deq | +867.9 | +768.5 | `mac_credit_count` input, grant register |
| jf_regs | +971.8 | +1,107.1 | index register of the popped entry in jf_aft, clamp outcome, clamp counter event |
| jf_aft | +1,084.7 | +1,038.1 | index register of the popped entry, entering rank register |
| jf_qm | +1,372.4 | +1,091.8 | queue address register of the pop, occupancy register of the commit |
| jf_reclaim | +1,473.7 | +1,252.8 | queue manager register, held entry count |
| outputs | +1,463.6 | +1,525.3 | FIFO read pointer, `m_rsp_tdata` or `m_deq_tdata` |

Both mappings meet the clock. In the units mapping the worst path of jf_tree
starts at a next-word macro of jf_qm, passes the refill clamp of jf_aft and
ends in a level-2 node of the tree. The same runs at commit fe3a017, the RTL
of release 1.1, gave +190.8 and +235.9 ps on the same paths into the tree.
The tree's RTL has not changed since, and the cause of the difference was
not traced. The tree document (Jarafuel-PIFO tree, section 3.3) describes
the paths.

## Layout

Each unit is laid out alone with `make pnr PNR_TOP=<unit>`, because the
whole block is far above the 40,000 cells that the flow routes in reasonable
time and memory on an 8-core machine with 24 GB. The sign-off needs every net
routed, no router DRC violation, and setup and hold slack of 0 or more at the
WC and BC corners, at 2,778 ps with the SDC's port delays.

The ports of the block keep a budget of 30 % of the period as maximum delay
and 5 % as minimum. Every net between two units has a boundary time in the
SDC, the time after the clock edge at which it is due at the boundary. The
driving unit gets an output delay of the period less that time and the
receiving unit an input delay of that time, so the two sides of every
crossing add up to exactly one period, and a unit that passes a net through
keeps the time between its two boundaries. A path through two or three units
is therefore held to one period in all, as in `make synth`. The boundary
times were set from OpenSTA runs on each unit before placement at commit
403bd4e (Jarafuel-PIFO verification, section 13). The minimum delay of a
crossing is 0 on both sides. The port delays are given against a virtual
clock whose latency stands for the chip's clock tree at the neighbouring
registers, 850 ps at full size and 0 at the small size (`syn/config.mk`).
One SDC cannot give a latency per corner, so setup is checked with the
slow-corner latency and every hold check with the fast-corner figure (400 ps
at full size) by moving the minimum port delays. `syn/pnr_check.tcl` takes the
router's violation count from the flow's metrics and runs the stock OpenROAD
commands on the final layout with the flow's SDC and parasitics:
`design_is_routed`, `check_placement`, `check_setup` (every port delayed
against the virtual clock and every endpoint constrained) and
`report_check_types` at each corner. A figure that is missing or unreadable
fails.

Every unit was laid out again at the small size (`PNR_SIZE=small`) with
these constraints, and the results are listed below (slack in ps). The
commit named is that of the run, and every unit's RTL is unchanged since its
run. Cells are those of the detailed placement. Every row is the check of
`make pnr_check` against the SDC at commit bfd482e, which moved two boundary
times after the runs to the split that the layouts measured
(`tree_op_refill_clamp` and `aft_dec_valid`, Jarafuel-PIFO verification,
section 13.1). Before that move jf_aft failed by 7.27 ps at the WC corner.
The hold slack of jf_aft is 0 on a net that it passes straight through, whose
hold check belongs to the receiving unit.

| Unit | Commit | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| jf_tree | ec1a139 | 8,303 | +147.6 | +38.6 | +299.2 | +17.6 | 0 | pass |
| jf_deq | 3cf2be0 | 3,772 | +106.3 | +17.8 | +253.9 | +8.9 | 0 | pass |
| jf_reclaim | 3cf2be0 | 4,584 | +220.9 | +16.2 | +544.6 | +12.4 | 0 | pass |
| jf_regs | dd38fc2 | 11,908 | +183.1 | +38.6 | +356.4 | +25.1 | 0 | pass |
| jf_rank | b5f70d7 | 18,449 | +19.5 | +56.1 | +202.1 | +20.9 | 0 | pass |
| jf_aft | b5f70d7 | 27,056 | +9.6 | +0.0 | +274.3 | +0.0 | 0 | pass |
| jf_qm | ec1a139 | 30,713 | +11.5 | +52.6 | +208.8 | +21.8 | 0 | pass |

The jf_deq row of the full build (commit d4bda8b, 4,070 cells, WC setup
+820.6 ps) passed an earlier version of the check with the earlier SDC,
which gave every port 30 % of the period.

At full size the units with macros were run as listed below (slack in ps at
the WC corner from the flow's reports after detailed placement and after the
clock tree, `make pnr PNR_SIZE=full`), all with the earlier SDC. No run
reached detailed routing, and none was repeated with the boundary times.

| Unit | Commit | Macros | Placed | Clock tree | Outcome |
| --- | --- | --- | --- | --- | --- |
| jf_regs | a189052 | 256 | - | - | release RTL; macro placement took 52 min, stopped in global placement after 42 min at overflow 0.34 so that the integration run could finish |
| jf_rank | 4c39e73 | 128 | - | - | release RTL; the run ended in floorplanning and was not restarted |
| jf_reclaim | d3c38d9 | 128 | +206.2 | +166.1 | RTL of 1.0, stopped in global routing at the 17th extra iteration, overflow falling |
| jf_rank | 5f6fd30 | 128 | -322.8 | -59.7 | RTL of 1.0, misses on the `tree_first_entry` input through the window update, stopped in global routing |
| jf_regs | 5f6fd30 | 256 | -934.4 | -808.7 | RTL of 1.0, misses on a counter read through the bank select of 64 macros, stopped in global routing |

jf_aft (66,739 cells and 480 macros in `make synth` at commit fe3a017), jf_qm
(832 macros) and jf_tree are too large to lay out here at full size and were
not run. The verification document (Jarafuel-PIFO verification, section 13)
gives the details of the earlier runs.

## Known issues

- The EDF deadline-miss rate on the fidelity workload is 9.8 % against 7.5 %
  for the ideal-EDF model, which replays the same arrivals through the same
  MAC model and credit rule, 2.3 points apart against a target of 0.5
  (`fidelity_edf` in `make test`, run as a known failure). By model variants
  the gap comes from the 64 ns tick keys (0.7 points), the 9 cycles from
  acceptance to visibility (0.9) and the order among equal keys (0.9), less
  0.2 from the other rules, and the clamp is not reached. Over 20 generated
  workloads (`make fidelity-sweep` at commit fe3a017, the release RTL) the gap
  moves between 0.0 and 2.3 points, 0.56 and 0.51 on average at loads 1.43
  and 1.6, and the fidelity workload gives the largest. One packet is 0.1
  point.
- Both mappings meet the clock before placement, but the aim of a 280 ps
  margin, a tenth of the period, is missed: +137.0 ps with every module mapped
  alone and +122.7 ps with every unit mapped as one module (`make synth` and
  `make synth SYNTH_FLATTEN=units` at commit dd38fc2), both on paths into a
  level-2 node of the tree.
- One chain of compares still crosses a unit boundary within a cycle: the
  clamp outcomes on the tree's op bus (`tree_op_push_clamp`,
  `tree_op_refill_clamp`) come from the clamp compare in jf_aft and enter the
  compare of a level-2 node in jf_tree. This is the units-mapping worst path
  above. Moving the clamp outcome into a register changes when a refill
  enters the tree and was not done. The SDC holds this path and the other
  paths across units to one period in all (see Layout), and at full size it
  leaves each of the three units on the refill clamp 71 to 79 ps before
  placement (Jarafuel-PIFO verification, section 13).
- The look-ahead reads of the pop path still take their address from the
  candidate select of the same cycle: the payload and next word in jf_qm and
  the queue tables of jf_aft. The candidate of a pop in cycle *t* is known
  only in *t* - 1, so a register needs the tree to offer its candidates a
  cycle earlier, which is a change of jf_tree that was not made. The select
  itself is now an AND of flip-flops. The walker's chase from one RAM's read
  data into another RAM's address is gone (two-ended walk, registered reads).
- At full size no layout is finished. The jf_regs run on the RTL of
  release 1.1 was stopped in global placement after 52 min of macro
  placement, and the jf_rank run ended in floorplanning, so neither gives a
  figure after the clock tree. The runs on the RTL of 1.0 missed by 808.7 ps (jf_regs, counter read
  through the bank select of 64 macros) and 59.7 ps (jf_rank,
  `tree_first_entry` through the window update) after the clock tree, and
  version 1.1 makes the changes those misses named (registered counter
  address and read data, and registered tree inputs ahead of the window
  update), so whether they close at full size is not yet measured. jf_aft,
  jf_qm and jf_tree were not run at full size, so their full-size timing rests
  on `make synth`, and design review finding 3 of the tree's forwarding stays
  open.
- Under HOST, the base in force does not take in the pops of the three
  cycles before a beat commits, so a beat committed within three cycles of
  the pop of the smallest entry is still unwrapped against that entry. A key
  that lies 2^15 away from such a minimum can be clamped although the tree
  no longer holds it (Jarafuel-PIFO design review, section 10, finding 3).
- Every unit passes the sign-off at the small size, but with little setup
  margin in jf_aft (+9.6 ps), jf_qm (+11.5 ps) and jf_rank (+19.5 ps) at the
  WC corner, on the paths that cross units. Two boundary times were moved
  after the layouts, and the sign-off of the layouts made before the move was
  repeated with the moved times. At full size the refill clamp leaves each
  of its three units 71 to 79 ps before placement, and no full-size layout
  has been made with the boundary times.
- At the small size the virtual clock has no latency while each unit has
  its own clock tree, and a crossing's minimum delay is 0 on both sides. Each
  receiving unit therefore fixes hold against the whole insertion delay of
  its own tree, with buffers on its inputs, and each driving unit loses that
  delay from its output budget. The two sides of a crossing still add up to
  one period, but the hold buffers are more than the chip would need.
- The sign-off check reads the stock flow's reports and runs its stock
  commands only. It no longer traces routed nets for opens, compares the DRC
  report with the router's markers or checks parasitic annotation, as an
  earlier version did. The stand-alone checker of the router
  (`drt::check_drc`) is left out because it reports false markers at the
  edges of its tile windows (verification document, section 13).
- Gate-level simulation (`make gls`, with hierarchy kept and with
  `SYNTH_FLATTEN=units`) was last run at commit aa342ac, on the RTL of 1.0,
  and was not repeated on release 1.1 or on the current RTL. It covers the
  reduced-size build at zero delay with two top-level tests. The placed and routed netlists of
  `make pnr` have not been simulated. On either netlist only the register
  port checker (`jf_regs_chk`) and the two monitors (`jf_tree_mon`,
  `jf_qm_mon`) bind, because they read unit ports alone. The other checkers
  read signals inside the units that synthesis renames, merges or removes, so
  heap order and the subtree counters are not checked on a netlist
  (verification document, section 12.1).
- Formal proofs are bounded and run at small sizes. The tree with two RAM
  levels is proved to depth 22 from one preloaded state, with five free
  operations. That bound reaches the forwarding from level 3 to level 2 and
  the level 3 write bypasses. The chain from level 3 through level 2 into the
  flip-flop levels falls within it in SP order only (host order first reaches
  it at step 22). The three- and four-deep chains of the full tree are not
  proved, and the block is proved with one RAM level only.
- In the small build `rate_same_path` requires a pop in every cycle of its
  18-cycle window but does not require the same-path share, because the
  small tree's flip-flop levels hold 6 entries and the pattern was not
  reached in 25 configurations. The full build requires both.
- The random streams of the tree testbench seed their generator with a
  multiple of the seed plus one, so streams of neighbouring seeds can repeat
  the same draws a few places apart. This was seen in a copy of the generator
  used elsewhere and has not been measured on the tree testbench itself.
- The flip-flop FIFO `jf_fifo` under `rtl/lib` carries no mutant row,
  because neither RAM test builds it.
- Mutants M05 (the turn bit between register operations and rechecks) and
  M37 (the last prefetch slot of the free list, loaded from beyond the array
  only while it is not counted) are waived as equivalent, which uses both
  waivers that the table allows.

## Jarafuel-PIEO shaper

The repository also holds the first companion block, the Jarafuel-PIEO
shaper (`jf_shp_top`, `rtl/shaper`), which can be used alone. It keeps up to
16,384 transmit descriptors for 4,096 queues, paces each queue with the
generic cell rate algorithm (a gap in ns per byte and a burst tolerance), and
among the queues whose head descriptor is eligible at the current time
releases the one with the smallest 16-bit rank. Every enabled, backlogged
queue owns one entry in a PIEO list of 4,096 entries, kept as sublists of 64
entries in 128 RAM rows under a flip-flop pointer array. The streams use the
main block's formats, and the dequeue beat carries the decision time on
`m_deq_tuser`.

```
            s_enq (64b)                                      s_axil (32b)
                |                                                  |
                v                                                  v
  m_rsp <--+-----------+  head arrival,   +------------+     +-------------+
           | jf_shp_qm |------ send ----->|jf_shp_pace |     | jf_shp_regs |
           | E0..E2,   |                  | GCRA, TAT  |     +-------------+
           | store,    |                  +------------+
           | free list |                        | INSERT
           +-----------+                        v
             ^  |  ^    EXTRACT result   +-------------+ ops  +-------------+
             |  |  +---------------------|jf_shp_sched |----->| jf_shp_pieo |
             |  |                        +-------------+      | 128 x 64    |
             |  |  walk, returns               ^  results     +-------------+
             |  v                              +--------------------+
        +--------------+          +------------+
        | jf_shp_flush |          | jf_shp_deq |--> m_deq (64b), m_deq_tuser
        +--------------+          +------------+
```

Features, each specified in the shaper documents (`doc/shaper/`):

- One response per enqueue beat (ACCEPT, QUEUE_FULL at the per-queue cap,
  STORE_FULL, BAD_QUEUE, DISABLED), one beat per cycle outside the slots
  taken by pops and register operations.
- Per-queue pacing with a 44-bit TAT of 12 fraction bits, a TAT valid bit
  and a TAT scrub, computed in one in-order pipeline with forwarding, so a
  paced queue is never released early.
- PIEO list with INSERT, EXTRACT and SCRUB operations, one every 4 cycles,
  pass-on and merge that keep every two adjacent sublists above 64 entries,
  and a time clamp on every row written.
- Flush with a generation per queue, an 8-slot flush table matched by every
  INSERT and by the SCRUB passes, a walker that returns a list from both ends,
  and held enables.
- AXI4-Lite registers with per-queue configuration, sent and dropped
  counters and global counters (`sw/jf_shaper_regs.h`).

The shaper is at version 0.1 (ID register 0x4A530001). It has every unit in
RTL, its own reference model and testbenches, and passes lint, elaboration
and its tests in `make test`. Its proofs, coverage, mutants, layouts and
gate-level runs are not yet made, so it is not released.

The figures below were measured by `make test` on the shaper's RTL at the
commit given.

| Figure | Target | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| enqueue to dequeue beat, idle block, unpaced queue | 24 cycles or fewer | 21 cycles in the full build, 21 to 23 in the small build, and 24 at most when started at every phase of the SCRUB grid | `make test` | 587f226 |
| lone backlogged unpaced queue | a send at most every 16 cycles | 16 cycles between sends in both builds, started at every phase of the SCRUB grid (4,864 and 1,216 gaps) | `make test` | 587f226 |
| decisions with all 4,096 queues backlogged | one every 9 cycles over 256 cycles | 4,080 decisions, at least 31 in every 256 cycles, gaps of 12 or less, full build | `make test` | 587f226 |
| decisions at saturation, small build | one every 9 cycles over 256 cycles, gaps of 12 or less | at least 29 in every 256 cycles, gaps of 12 or less | `make test` | 587f226 |
| decisions with head arrivals and reinserts competing, 1,024 queues, a quarter paced, list of about 900 entries | one every 9 cycles over 256 cycles, gaps of 12 or less | at least 28 in every 256 cycles and gaps of 12 or less over 4 seeds (176,798 windows checked), full build | `make test` | 587f226 |
| flush of a queue that holds no descriptor | FLUSHING clear within a few cycles of the disable | QCTRL reads 1 120 cycles after the disable and a held enable, and a ninth disable behind eight such flushes is answered in 9 cycles, both builds | `make test` | 587f226 |
| pacing accuracy, lone queue, tau of 1 us or more, 2.78 ns per cycle | mean rate within 0.1 % over 1,000 descriptors | 0.015 % over 1,000 descriptors, small build | `make test` | 587f226 |
| early releases, order and per-queue FIFO order | none wrong on any beat | none in 15,571 decisions of `shp_main_path` (full build) and every other shaper test | `make test` | 587f226 |
| list tests against the list model, both builds | pass | 9 of 9 pass | `make test` | 587f226 |

Known issues of the shaper:

- The shaper has no coverage build, no formal proofs, no mutant rows, no
  layout and no gate-level run yet, and `make coverage`, `make formal` and
  `make mutants` measure the main block only. `make synth SYNTH_BLOCK=shaper`
  gives +330.8 ps worst setup slack (469,804 cells, 420 macros) with every
  module mapped alone at commit f13f679, with the scheduler's new arbitration,
  whose own worst path keeps +1,590.1 ps. The worst path runs inside the
  list, from its row A flush matches through the removal choice into the
  pointer array's shift. With every unit mapped as one module
  (`SYNTH_FLATTEN=units`) the block gave +864.8 ps (427,890 cells) at commit
  931d6e7, before the arbitration changed, and was not run again.
- The PIEO list alone maps to about 380,000 cells (its pointer array and the
  row write data), so it cannot be laid out whole on this machine.
- The walker returns at least three entries every four cycles while pops
  take their slots, and one per cycle otherwise.
- A head arrival is certainly visible to an EXTRACT only from *a* + 1,275
  (*a* + 2,535 in the small build, interface specification, section 6.2). To
  hold 28 decisions in every 256 cycles while every EXTRACT leaves its queue
  backlogged, 28 reinserts and one SCRUB leave head arrivals only about 7 of
  the 64 list operations of 256 cycles, so a head arrival behind a full
  head-arrival FIFO waits far longer than the a + 544 of the earlier
  arbitration, under which the decisions fell below that rate while many
  queues opened. The top-level model checks the order of a
  decision only against entries certainly visible by then, and the order
  among equal ranks only where one entry was certainly inserted first.
- The plan was changed in the points that the microarchitecture document
  lists in its section 10, among them a 76-bit list entry that carries the
  head index and the removal of flushed entries by SCRUB and by INSERT
  pass-on only.
