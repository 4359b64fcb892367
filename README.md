# Tonbridge-LSU

Tonbridge-LSU is the load-store unit and 32 KiB L1 data cache of a 64-bit
RISC-V out-of-order core, written in SystemVerilog for ASAP7 at 400 MHz. Loads
execute speculatively and out of order on up to three load pipes, stores wait
in a store queue until commit, and committed stores drain through a
line-combining store buffer into a write-back, VIPT, MESI-coherent cache that
talks to the L2 over four valid/ready channels.

```
 dispatch x4 --> tnl_alloc --> tnl_lq <------------------- snoop/evict events
                    |   '----> tnl_sq --commit--> tnl_sb --drain--.
                    |             ^ forward        ^ forward      v
 issue load x P --> tnl_pipe[P] --+----------------+------> tnl_dcache
 issue sta -------> tnl_pipe[sta] --> SQ write, LQ search     ^     |
 issue std -------> tnl_sq           tnl_dtlb <--> walker     fill  coherence ops
 wakeup/wb x P <--- tnl_pipe[P]      (PMP, PMA)               |     v
                                                        tnl_mshr (+WBB) <--> L2 REQ/RSP/SNP/GNT
```

## Features

The units below are built, connected in `tnl_top` and run by the top-level
testbench.

| Unit | What it does |
|---|---|
| `tnl_alloc` | Four-wide LQ and SQ allocation with wrap bits, registered free counts, two-cycle flush recovery, trap kill |
| `tnl_pipe` | Address add, 8-byte-crossing split, DTLB and tag lookup in parallel, SQ/SB/cache byte merge, sign, zero and NaN-box extension, wakeup at t+3 and writeback or cancel at t+4 |
| `tnl_dtlb` | Fully associative DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs, up to four walks, PMP and PMA checks, sfence.vma, D bit set only for the oldest store |
| `tnl_lq` | Wait reasons and replay of the oldest ready load per pipe, store-address CAM with the oldest-source violation rule |
| `tnl_sq` | Byte-masked, age-priority forwarding merged from several stores, blocking-store wait, completion held until the LQ search is done |
| `tnl_sb` | Line write-combining, in-order drain of up to one word per bank per cycle, early ownership requests, forwarding |
| `tnl_dcache` | 4 banks split into 8 one-read one-write halves, tag copy per load pipe plus a coherence copy, MESI, PLRU, coherence pipe |
| `tnl_mshr` | MSHRs with load merging, victim write-back buffer, early-grant slots, snoop races, L2 channels |

Every size is a top-level parameter of `tnl_top`; the ranges and the default
build are in the interface specification, section 1.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, timing, the L2 channel protocol, requests that meet, errors |
| `doc/architecture.rst` | Units, pipelines, arrays, timing and performance budgets |
| `doc/design_review.rst` | Review findings, fixes and the test or run that covers each |
| `doc/test_plan.rst` | Testbenches, tests and planned tests |

No register is visible to software, so the block has no register header.

## Build and test

The test command is `make ci`, which runs the three targets below. `.ci/run`
installs the packages it needs and calls it.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and on the `make pnr` build; waivers with reasons in `rtl/lint.vlt` |
| `make test` | Unit testbenches at the ends of their ranges and the top-level tests on three builds, with assertions on; prints `N passed, N failed` |
| `make elab` | Yosys `read_slang` of the whole design: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The 30 planted faults of `dv/mutants/mutants.tsv` against their unit tests |
| `make model` | rumur on the two Murphi models in `model/` (outside CI; needs the Debian package `rumur`) |
| `make synth` | OpenROAD flow synthesis and floorplan of the default build (outside CI) |
| `make pnr` | OpenROAD flow layout of the smallest shipped build (outside CI) |

## Measured results

MEASURED_RESULTS

## Known issues

KNOWN_ISSUES
