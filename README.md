# Jarafuel-PIFO

Jarafuel-PIFO is a rank-ordered transmit scheduler for a 200GbE SmartNIC. It
sits between the doorbell and descriptor front end and the TX DMA engine,
holds up to 32,768 descriptors for 16,384 queues, and releases them in the
order of a 16-bit rank key chosen by one of five run-time policies. Every
enabled, backlogged queue owns exactly one entry in a 4-way, 7-level pipelined
PIFO tree of 21,844 entries. The RTL is Verilog-2005, targets ASAP7 at
360 MHz, and uses one clock and one active-low asynchronous reset.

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

This is version 1.0 of the block. The ID register reads 0x4A460100, and the
register header gives the same code and version (`JF_PIFO_ID_VALUE`,
`JF_PIFO_VERSION_MAJOR` 1 and `JF_PIFO_VERSION_MINOR` 0 in
`sw/jf_pifo_regs.h`). The release contains every unit and feature that the
requirements list, the documents below, the testbenches, proofs and mutant
table that the test command runs, and the scripts of `make synth`, `make pnr`
and `make gls`. `.ci/run` passed on a clean clone of commit aa342ac with an
empty HOME, in 49 min 23 s. That commit holds the RTL, tests and scripts of the
release, and the commits after it change the documents only. The measured
results and the known issues below are those of the released RTL, or of RTL
equal to it in function where the layout section says so. The release
misses the targets that the known issues list: the EDF fidelity, the clock
before placement with every unit mapped as one module, and the clock after
placement at full size, and the reduced-size jf_aft layout has not passed. No known issue corrupts data or
hangs the block.

## Documents

The documents below are kept in doc/.

| File | Title | Content |
| --- | --- | --- |
| doc/interface.rst | Jarafuel-PIFO interface specification | ports, registers, rank arithmetic, ordering rules, reset |
| doc/microarchitecture.rst | Jarafuel-PIFO microarchitecture | units, tables, internal interfaces, storage |
| doc/tree.rst | Jarafuel-PIFO tree | organization and timing of the PIFO tree |
| doc/design_review.rst | Jarafuel-PIFO design review | review findings and the tests that cover them |
| doc/verification.rst | Jarafuel-PIFO verification | testbenches, test plan, coverage, mutants, formal proofs, figures |

## Building and testing

The test command used by CI is:

```
make lint elab test coverage formal mutants
```

`.ci/run` installs what it needs and runs it. `make formal` runs bounded
SymbiYosys proofs at the small sizes, with one and with two RAM levels in the
tree, each stating its depth. `make synth` (full-size synthesis and timing)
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
with the make target that measured it and the commit of the run.

| Figure | Target | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| pops per cycle, 4, 64 and 16,384 backlogged queues, every policy | 1 | 1.000, a pop in every cycle of each window (2,000, 2,000 and 16,000 cycles) | `make test` | aa342ac |
| pops per cycle, every beat opens a new queue | 0.5 or more, no two pops more than 2 cycles apart | 1.000 (9,800 pops in 9,800 cycles), no two pops more than 1 cycle apart | `make test` | aa342ac |
| pops per cycle, same-path pattern and 8 SP queues under one subtree | 1 | 1.000 (150 of 150 cycles, and 18 of 18 in the small build) and 1.000 (600 of 600) | `make test` | aa342ac |
| share of those pops refilled on the level-3 node of the pop before | 0.9 or more, else the pattern was not reached | 1.000 (150 of 150) and 1.000 (600 of 600), full build | `make test` | aa342ac |
| tree head-forwarding chains of depth 1, 2, 3 and 4 in the tree testbench | each reached | 46,040, 34,751, 70,985 and 83,136 | `make test` | 01e24f3 |
| lone backlogged queue | one pop every 3 cycles or better | one every 2 cycles (750 pops in 1,500 cycles), never more than 2 apart | `make test` | aa342ac |
| push visible to pops 2 cycles after the tree accepts it, every policy | every probe taken then | 200 of 200 probes in each build (9 cycles from the enqueue beat to the pop) | `make test` | aa342ac |
| enqueue to dequeue, idle port | 16 cycles or fewer | 11 cycles | `make test` | aa342ac |
| largest enqueue-to-dequeue latency over all top-level tests | printed | 40,523 cycles (large packets held back by SRPT in `pp3_srpt_same_queue_pops`) | `make test` | aa342ac |
| every pop takes the minimum visible key | every pop | every pop checked, no error (111 tests passed) | `make test` | aa342ac |
| SP priority inversions, 10 queues and 1,000 packets | 0 | 0 (883 of the 1,000 pops had another class visible) | `make test` | aa342ac |
| EDF miss rate above the ideal-EDF model | 0.5 points or less | 2.3 points (missed), 9.8 % against 7.5 % | `make test` | aa342ac |
| EDF miss rate above a work-conserving EDF wire | printed | 2.4 points (the wire misses 7.4 %) | `make test` | aa342ac |
| RTL line and branch coverage | 90 % | 100 % of 1,540 lines and 766 branches after listed exclusions | `make coverage` | aa342ac |
| the same with only the macro models left out | printed | 91.9 % of lines and 94.2 % of branches | `make coverage COV_EXCLUSIONS=files` | 16aef3d |
| one-line mutants killed | 30, at most 2 waived | 37 killed and 2 waived (M05, M37) of the 39 rows run, 4 more rows lost their line, 13 min 27 s | `make mutants` | aa342ac |
| bounded proofs of the tree (one and two RAM levels) and the block, small sizes | every job | 30 of 30 passed in one run of 20 min 15 s with `JOBS=8` under the make load limit, longest job 149 s | `make formal` | aa342ac |
| worst setup slack, slow corner, 2,778 ps, before placement | 0 or more | +262.3 ps with every module mapped alone, and -129.7 ps (missed) with every unit mapped as one module. Aim of about +280 ps missed | `make synth`, `make synth SYNTH_FLATTEN=units` | aa342ac |
| cells and area, full size with ASAP7 macros | none | 459,855 cells, 604,863 um2, 1,946 macros | `make synth`, `make elab` | aa342ac |
| synthesized netlist of the reduced-size build, hierarchy kept (109,297 cells): `reset_mid_traffic` and `rand_mix` seed 1 against the model in Verilator | pass | pass, 16 min for the whole target from an empty build directory | `make gls` | aa342ac |
| same build with every unit flattened (101,064 cells), same tests | pass | pass, 14 min for the whole target from an empty build directory | `make gls SYNTH_FLATTEN=units` | aa342ac |
| both netlists from unknown state in Icarus: every control output known after reset | every cycle | 82 of 82 cycles, no unknown, on each | `make gls`, `make gls SYNTH_FLATTEN=units` | aa342ac |

## Timing

`make synth` maps the full-size block onto ASAP7 cells and macros and times
it at the slow corner with ideal wires. `SYNTH_FLATTEN=units` maps every unit
as one module, as the layout flow maps the unit it lays out, and the default
maps every module alone. The worst path ending in each unit, at commit
aa342ac, is listed below (slack in ps).

| Unit | Default | Units | Worst path ending in the unit (default mapping) |
| --- | --- | --- | --- |
| jf_rank | +262.3 | -129.7 | window register pair, window sums, live count of the window |
| jf_tree | +264.4 | +53.3 | index register of the popped entry in jf_aft, link forwarding compare, refill clamp, level-2 node register |
| jf_deq | +867.9 | +768.5 | `mac_credit_count` input, grant register |
| jf_regs | +1,082.8 | +1,192.5 | index register of the popped entry in jf_aft, clamp outcome, clamp counter event |
| jf_aft | +1,389.7 | +1,022.0 | payload macro read, dequeue replica write data |
| jf_qm | +1,392.2 | +1,055.9 | dequeue queue address register, occupancy of the commit stage |
| jf_reclaim | +1,447.7 | +1,373.3 | queue manager register, held entry count |
| outputs | +1,463.6 | +1,525.3 | FIFO read pointer, `m_rsp_tdata` or `m_deq_tdata` |

In the units mapping the worst path of jf_rank runs from the high pair
register of the window through the pick compare, the clamp of jf_aft and the
entering rank back into the live count of the window, and the worst path of
jf_tree starts at the same register. The tree document (Jarafuel-PIFO tree,
section 3.3) describes the paths.

## Layout

Each unit is laid out alone with `make pnr PNR_TOP=<unit>`, because the
whole block is far above the 40,000 cells that the flow routes in reasonable
time and memory on an 8-core machine with 24 GB. The sign-off needs every net
routed, no router DRC violation, and setup and hold slack of 0 or more at the
WC and BC corners, at 2,778 ps with the SDC's port delays. The port delays
are given against a virtual clock whose latency stands for the chip's clock
tree at the neighbouring registers, 850 ps at full size and 0 at the small
size (`syn/config.mk`). `syn/pnr_check.tcl` takes the router's violation
count from the flow's metrics and runs the stock OpenROAD commands on the
final layout with the flow's SDC and parasitics: `design_is_routed`,
`check_placement`, `check_setup` (every port delayed against the virtual
clock and every endpoint constrained) and `report_check_types` at each
corner. A figure that is missing or unreadable fails.

The reduced-size layouts (`PNR_SIZE=small`) are listed below (slack in ps).
The rows marked "current" passed this check. The jf_deq row of the full
build passed an earlier and larger version of the check, which also traced
every routed net for opens. The RTL of each unit at the commit of its layout
equals the released RTL in function: the later changes only moved the RAM
wrappers' one-hot muxes and the tree's SP mode copies into modules of their
own and reordered the clamp's SP class tests, and each changed module was
shown equal to the one before it by Yosys equivalence runs (verification
document, section 13.4).

| Unit | Build | Commit | Cells | WC setup | WC hold | BC setup | BC hold | DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| jf_tree | small | 2aadb9f | 7,743 | +617.7 | +26.5 | +1,321.1 | +36.3 | 0 | pass, current |
| jf_reclaim | small | 2aadb9f | 3,974 | +993.6 | +14.3 | +1,057.3 | +30.9 | 0 | pass, current |
| jf_deq | small | 5f6fd30 | 3,889 | +891.0 | +9.1 | +1,470.5 | +51.4 | 0 | pass, current |
| jf_regs | small | 67c3739 | 9,962 | +1,541.7 | +15.3 | +1,761.3 | +27.3 | 0 | pass, current |
| jf_rank | small | 67c3739 | 20,104 | +415.8 | +38.4 | +848.6 | +30.4 | 0 | pass, current |
| jf_qm | small | 16aef3d | 30,667 | +607.8 | +53.4 | +1,034.3 | +21.4 | 0 | pass, current |
| jf_aft | small | 2f41224 | 35,253 | -0.2 (global route) | - | - | - | - | not finished |
| jf_deq | full | d4bda8b | 4,070 | +820.6 | +11.4 | +1,442.8 | +51.4 | 0 | pass, earlier check |

At full size the units with macros were run as listed below (slack in ps at
the WC corner from the flow's reports after detailed placement and after the
clock tree, `make pnr PNR_SIZE=full`). No run reached detailed routing.

| Unit | Commit | Macros | Placed | Clock tree | Outcome |
| --- | --- | --- | --- | --- | --- |
| jf_reclaim | d3c38d9 | 128 | +206.2 | +166.1 | stopped in global routing at the 17th extra iteration, overflow falling |
| jf_rank | 5f6fd30 | 128 | -322.8 | -59.7 | misses on the `tree_first_entry` input through the window update, stopped in global routing |
| jf_regs | 5f6fd30 | 256 | -934.4 | -808.7 | misses on a counter read through the bank select of 64 macros, stopped in global routing |

The RTL of each run equals the released RTL of its unit in function. jf_aft
(73,841 cells and 480 macros in `make synth` at commit aa342ac), jf_qm and
jf_tree are too large to lay out here
at full size and were not run. The read-ahead FIFOs and the packed arrays
took jf_reclaim from -1,167.9 ps (commit 2dc7662, 384 macros) to +206.2 ps
after placement. The verification document (Jarafuel-PIFO verification,
section 13) gives the details and the earlier runs.

## Known issues

- The EDF deadline-miss rate on the fidelity workload is 9.8 % against 7.5 %
  for the ideal-EDF model, which replays the same arrivals through the same
  MAC model and credit rule, 2.3 points apart against a target of 0.5
  (`fidelity_edf` in `make test` at commit aa342ac, run as a known failure).
  By model variants the gap comes from the 64 ns tick keys (0.7 points), the 9
  cycles from acceptance to visibility (0.9) and the order among equal keys
  (0.9), less 0.2 from the other rules, and the clamp is not reached. Over 20
  generated workloads (`make fidelity-sweep` at commit 73503fb, not run on the released RTL) the gap moves
  between 0.0 and 2.3 points, 0.56 and 0.51 on average at loads 1.43 and 1.6,
  and the fidelity workload gives the largest. One packet is 0.1 point.
- Before placement the clock is met with every module mapped alone, +262.3
  ps (`make synth` at commit aa342ac), but missed by 129.7 ps with every unit
  mapped as one module as the layout flow maps it (`make synth
  SYNTH_FLATTEN=units`). The units mapping gave +105.7 ps at commit 16aef3d.
  Its worst path now runs from the high pair register of the rank window
  through the pick compare into the clamp of jf_aft, where the mapping chains
  the outcome through a row of and-or gates, and back through the entering
  rank into the live count of the window. Between the two runs the clamp's SP
  class tests were reordered and the RAM wrappers' one-hot muxes moved into a
  module, both equal in function to the RTL before them. The two were not timed apart.
  The aim of a 280 ps margin, a tenth of the period, is missed in both
  mappings. This is the third round of timing work on these paths.
- At full size the units with macros do not meet the clock after placement
  (see Layout). jf_rank misses by 59.7 ps after the clock tree, on the path
  from the `tree_first_entry` input through the window update to an SP round
  register, and jf_regs by 808.7 ps, on the read of a counter copy through
  the bank select of its 64 macros across the die to the AXI4-Lite read
  data register. Both are second attempts. The changes they need are not
  made: a register stage on the counter copies' addresses and read data
  (their reads can take the cycles), and a register on the tree's head
  entry ahead of the window update, which changes when the window follows
  the root. jf_aft (480 macros) was not laid out at full size, and jf_qm
  (768 macros) and jf_tree were not run to placement, so their full-size
  timing rests on `make synth`, and design review finding 3 of the tree's
  forwarding stays open. The look-ahead reads of the pop path (next word and
  payload in jf_qm, the queue tables of jf_aft) still take their address
  from the candidate select of the same cycle, and the walker still chases
  its list from one RAM's read data into another RAM's read address, which
  full-size placement of jf_qm and jf_aft would judge.
- The reduced-size layout of jf_aft on the released RTL (commit 2f41224,
  35,253 cells) did not finish detailed routing in the time available, so
  jf_aft has not passed the sign-off on it. The flow estimated +0.5 ps after
  the clock tree and -0.2 ps after global routing, on the path from the push
  FIFO's read pointer through the push clamp to the `aft_enter_wkey` output.
  The two runs before it missed after global routing on the path from the
  `qm_la_next` input through the refill clamp to an output, between the two
  30 % port budgets (-6.7 ps at commit 7db2d41 and -30.8 ps at commit
  790e11f). This is the third attempt, and the miss is listed here with its
  best figure. Registering the head of the push FIFO and forming the clamp
  outcome for the rank engine from fewer levels are the changes left.
- The sign-off check reads the stock flow's reports and runs its stock
  commands only. It no longer traces routed nets for opens, compares the DRC
  report with the router's markers or checks parasitic annotation, as an
  earlier version did. The stand-alone checker of the router
  (`drt::check_drc`) is left out because it reports false markers at the
  edges of its tile windows (verification document, section 13).
- Gate-level simulation covers the reduced-size build mapped with hierarchy
  kept (`make gls`) and with every unit flattened as the layout flow maps it
  (`make gls SYNTH_FLATTEN=units`), at zero delay, both run at commit
  aa342ac. The placed and routed netlists of `make pnr`, with their buffers
  and clock tree, have not been simulated, and only two top-level tests run.
  On either netlist only the register port checker (`jf_regs_chk`) and the
  two monitors (`jf_tree_mon`, `jf_qm_mon`) bind, because they read unit
  ports alone. The other checkers read signals inside the units that
  synthesis renames, merges or removes, so they cannot bind: `jf_tree_chk`
  and `jf_tree_inv_chk` (node and stage registers of the tree levels),
  `jf_qm_chk` (free list, pipeline slots and response FIFO), `jf_aft_chk`
  (push FIFO and candidate registers), `jf_deq_chk` (its FIFO read
  strobe), `jf_rank_chk` (the stage-4 valid), `jf_reclaim_chk` (walker and
  record registers) and `jf_pifo_inv_chk` (the push FIFO of jf_aft and the
  flip-flop levels of jf_tree). Heap order and the subtree counters are
  therefore not checked on a netlist (verification document, section 12.1).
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
- The flip-flop FIFO `jf_fifo` under `rtl/lib` carries no mutant row,
  because neither RAM test builds it.
- Mutants M05 (the turn bit between register operations and rechecks) and
  M37 (the last prefetch slot of the free list, loaded from beyond the array
  only while it is not counted) are waived as equivalent, which uses both
  waivers that the table allows.
