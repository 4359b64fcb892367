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

The figures below are printed by `make test` (lines starting `MEASURE`) and
by the other targets named in the table. Targets are those of the customer
requirements.

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Load-to-use, aligned DTLB and L1 hit, plain and SQ-forwarded, both pipes | 4 cycles | 4 cycles | `make test` (`top_latency`) |
| L1-resident stream, default sizes | at least 1.9 loads + 0.95 stores per cycle | 2.00 loads + 1.00 stores per cycle | `make test` (`top_tput_hit`) |
| Streaming miss kernel, L2 at 40 cycles | at least 0.3 line fills per cycle | 0.135 line fills per cycle (missed) | `make test` (`top_tput_miss`) |
| The MSHRs alone on a streaming miss pattern, L2 at 40 cycles | | 0.282 line fills per cycle | `make test` (`mshr_stream`) |
| L1-L2 message model, 3 caches, 1 line | no error | 114,566 states, no error | `make model` |
| Load, store-buffer and snoop pipeline model | no error | 166,032 states, no error | `make model` |
| Planted faults caught | 30 of 30, at most 2 waived | 30 of 30, none waived | `make mutants` |

`make synth` ran once, on a revision from before the last integration fixes,
and synthesized the default build to 603,415 cells and 94,360 um2 including
the 3 tag and 64 data macros, with no problem reported by the synthesis check.
Its timing step was stopped before it finished, so the timing budget of the
architecture document is still an estimate.

## Known issues

Each line is a missing feature, a missed target or a failing test, with its
reason. Work may land with these; a release may not.

- Streaming miss kernel reaches 0.135 line fills per cycle against 0.3
  (`top_tput_miss`, two 8-byte load streams and a store stream). On this kernel
  the load pipes and the LQ bind before the MSHRs. A counter probe bound to
  `tb_top` for one run of this test (the probe and a strided copy of the
  kernel are not in the repository) counted 2.65 pipe passes per load (its
  miss, a replay after the fill and bank or tag-port refusals while fills
  install), the LQ full in 69% of cycles with loads resident about 88 cycles,
  and 7 of 16 MSHRs busy on average. With one access per line per stream the
  same build reached 0.25, where the MSHRs bind. The MSHRs alone reach 0.282
  (`mshr_stream`). GNT carries three messages per fill and the coherence tag
  port takes three accesses per fill, each a ceiling of 0.33. The performance
  budget of the plan counted MSHR occupancy only.
- The load-load ordering search on snoops and evictions is not built, so
  `top_snoop_loadload` (a snoop invalidation between two same-address loads
  that executed out of order) fails and is listed in `dv/known_failures.txt`.
- Not built: the atomics unit (AMO, LR and SC never complete), the uncached and
  I/O path (an access whose PMA says I/O completes with an access fault and no
  uncached request is sent), the store-set predictor (no load waits on a
  predicted store), FENCE (never completes) and the non-interruptible flag
  (always 0). Their ports exist and are specified.
- Not built in verification: SymbiYosys proofs, the RVWMO axiom checker over
  four instances (its event log exists), litmus tests, trace replay against an
  instruction-set simulator (Spike is not packaged here; QEMU is the nearest
  and is not set up), coverage measurement and cover points.
- No timing figure exists: `make synth` ran once on an earlier revision and
  its timing step was stopped, and `make pnr` has not been run. At about
  600,000 cells the full design is far above the size one layout run takes.
- The streaming-miss, load-load and store-buffer planned tests of the test
  plan that are marked not yet written are not run.
- The store buffer may keep its line lock from one entry to the next entry of
  the same line, so a snoop could be retried across several entries. Found by
  reading; the planned test for it is not written.
- Snoops are handled one at a time by the MSHR snoop queue, about 5 to 6 cycles
  each.
- Some RTL files are not yet in Verible's format, and `tnl_pipe.sv` holds
  about 640 lines of logic, above the 600-line split guide.
- `make ci` took 13 to 16 minutes on 8 cores shared with other jobs, above the
  10-minute aim.
