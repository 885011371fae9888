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
           | E0..E4 pipe |           +----------+         +-----------+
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

## Documents

| Document | Content |
| --- | --- |
| doc/interface.rst | ports, registers, rank arithmetic, ordering rules, reset |
| doc/microarchitecture.rst | units, tables, internal interfaces, storage |
| doc/tree.rst | organization and timing of the PIFO tree |
| doc/design_review.rst | review findings and the tests that cover them |
| doc/verification.rst | testbenches, test plan, coverage, mutants, figures |

## Building and testing

The test command used by CI is:

```
make lint elab test coverage formal mutants
```

`.ci/run` installs what it needs and runs it. `make formal` runs bounded
SymbiYosys proofs at the small size, each stating its depth. `make synth`
(full-size synthesis and timing) and `make pnr PNR_TOP=<unit>` (the OpenROAD
flow on one unit of the reduced-size build, from one config and one SDC) run
outside CI.

## Measured results

The table below gives the figures against the requirements' targets, each
with the make target that measured it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| pops per cycle, 4, 64 and 16,384 backlogged queues, every policy | 1 | 1.000 | `make test` |
| pops per cycle, every beat opens a new queue | 0.5 or more | 1.000 | `make test` |
| lone backlogged queue | one pop every 3 cycles or better | one every 2 cycles | `make test` |
| enqueue to dequeue, idle port | 16 cycles or fewer | 11 cycles | `make test` |
| largest enqueue-to-dequeue latency over all top-level tests | printed | 34,374 cycles (held dequeue stream) | `make test` |
| every pop takes the minimum visible key | every pop | every pop checked, no error | `make test` |
| SP priority inversions, 10 queues and 1,000 packets | 0 | 0 | `make test` |
| EDF miss rate above the ideal-EDF model | 0.5 points or less | 1.5 points (missed) | `make test` |
| RTL line and branch coverage | 90 % | 100 % after listed exclusions (93.0 % and 94.3 % with only the macro models left out) | `make coverage` |
| one-line mutants killed | 30, at most 2 waived | 29 killed, 1 waived | `make mutants` |
| bounded proofs of the tree and the block, small size | every job | 12 of 12 passed | `make formal` |
| worst setup slack, slow corner, 2,778 ps, before placement | 0 or more | +182.8 ps | `make synth` |
| cells and area, full size with ASAP7 macros | none | 424,466 cells, 825,341 um2 | `make synth` |

## Known issues

- The EDF deadline-miss rate on the fidelity workload is 10.8 % against
  9.3 % for an ideal EDF wire, 1.5 points apart against a target of 0.5
  (`fidelity_edf`, run as a known failure). The gap moves between 0.0 and 2.1
  points with the offered load, one packet being 0.1 point.
- The clock is met before placement with +182.8 ps (`make synth`), short of
  the margin of about 280 ps, a tenth of the period, that wires are expected
  to take. The worst path runs from the payload read of the pop candidate
  through the SRPT backlog of the refill to a level-2 register of the tree.
  The worst path of the rank engine (+224.9 ps) runs from the window
  registers through the refill's clamped rank to the SP class counts.
- The full-size design has not been placed and routed. The reduced-size
  build synthesizes to 77,875 cells, too large to route on this machine, so
  `make pnr` lays it out unit by unit. jf_tree, jf_deq and jf_reclaim route
  with no DRC violation and positive setup and hold slack at both corners.
  jf_qm, jf_rank, jf_aft and jf_regs have not been laid out, and no gate-level
  test of the synthesized netlist has run.
- The four-deep head-forwarding chain of the tree (level 5 to level 2) was not
  reached by any test, and the three-deep chain only 5 times in 2.4 million
  cycles, so the deepest forwarding is verified by reading and by the bound
  checker's rules only.
- The same-path figure of the tree and top-level tests does not confirm that
  the pattern was reached. The tree is ready in every cycle, so the figure
  cannot fail and is reported as a measurement only.
- Formal proofs run at the small size, whose tree has a single RAM level, so
  forwarding between RAM levels is not covered by them.
- Mutant M05 (the turn bit between register operations and rechecks) is
  waived: the two sources alternate without it, and their order is free at
  the ports.
