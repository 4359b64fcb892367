# Tonbridge-LSU

Tonbridge-LSU is the load-store unit and 32 KiB L1 data cache of a 64-bit
RISC-V out-of-order core, written in SystemVerilog for ASAP7 at 400 MHz. Loads
execute speculatively and out of order on up to three load pipes, stores wait
in a store queue until commit, and committed stores drain through a
line-combining store buffer into a write-back, VIPT, MESI-coherent cache.
Atomics, fences and uncached accesses execute at the head of the reorder
buffer. The block talks to the L2 over four valid/ready channels and two
always-accepted acknowledgment channels.

```
 dispatch x4 --> tnl_alloc --> tnl_lq <------------------- snoop/evict events
            \       |   '----> tnl_sq --commit--> tnl_sb --drain--.
          tnl_mdp   |             ^ forward        ^ forward      v
 issue load x P --> tnl_pipe[P] --+----------------+------> tnl_dcache
 issue sta -------> tnl_pipe[sta] --> SQ write, LQ search     ^     |
 issue std -------> tnl_sq           tnl_dtlb <--> walker     fill  coherence ops
 wakeup/wb x P <--- tnl_pipe[P]      (PMP, PMA)               |     v
                    ROB head: tnl_amo, tnl_io ----------> tnl_mshr (+WBB, victims)
                                                             <--> L2 REQ/RSP/SNP/GNT, ACK out/in
```

## Features

The units below are built, connected in `tnl_top` and run by the top-level
testbench.

| Unit | What it does |
|---|---|
| `tnl_alloc` | Four-wide LQ and SQ allocation with wrap bits, registered free counts, two-cycle flush recovery, trap kill |
| `tnl_pipe` | Address add, 8-byte-crossing split, DTLB and tag lookup in parallel, SQ/SB/cache byte merge, sign, zero and NaN-box extension, wakeup at t+3 and writeback or cancel at t+4, head-op results through a load slot, barrier check |
| `tnl_dtlb` | Fully associative DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs, up to four walks, PMP and PMA checks, sfence.vma, D bit set only for the oldest store |
| `tnl_lq` | Wait reasons and replay of the oldest ready load per pipe, store-address CAM with the oldest-source violation rule, FENCE and aq barriers, same-line load-load search on snoops and evictions, store-set waits |
| `tnl_sq` | Byte-masked, age-priority forwarding merged from several stores, blocking-store wait, predicted-store block, AMO and SC entries |
| `tnl_mdp` | Store-set predictor: 1,024-entry SSIT in four replicated RAMs, 64-entry LFST, training on every ordering violation, periodic clear |
| `tnl_sb` | Line write-combining, in-order drain of up to one word per bank per cycle, early ownership requests, forwarding, atomic read-modify-write, in-order I/O stores |
| `tnl_dcache` | 4 banks split into 8 one-read one-write halves, tag copy per load pipe plus a coherence copy, MESI, PLRU, coherence pipe, line locks |
| `tnl_mshr` | MSHRs with load merging, victim entries with their own IDs, write-back buffer, early-grant slots, snoop races, uncached requests, L2 channels |
| `tnl_amo` | AMO (all RV64A operations, .w and .d), LR and SC with a bounded reservation hold, FENCE, the non-interruptible flag |
| `tnl_io` | Uncached loads at the ROB head, sent exactly once, and uncached stores from the store-buffer head in program order |

Every size is a top-level parameter of `tnl_top`. The ranges and the default
build are in the interface specification, section 1.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, timing, the L2 channel protocol, atomics, uncached accesses, requests that meet, errors |
| `doc/architecture.rst` | Units, pipelines, arrays, timing and performance budgets |
| `doc/design_review.rst` | Review findings, fixes and the test or run that covers each |
| `doc/test_plan.rst` | Testbenches, tests and planned tests |

No register is visible to software, so the block has no register header.

## Build and test

The test command is `make ci`, which runs the targets below that are marked
CI. `.ci/run` installs the packages it needs and calls it.

| Target | What it runs |
|---|---|
| `make lint` (CI) | Verilator `-Wall` and slang on the default, layout (`make pnr`), smallest, largest and non-power-of-two builds, waivers with reasons in `rtl/lint.vlt` |
| `make test` (CI) | Unit testbenches at the ends of their ranges, the top-level tests on the default, smallest, largest and non-power-of-two builds, the four-hart runs with the RVWMO checker and the litmus tests, and trace replay, all with assertions on. Prints `N passed, N failed` |
| `make elab` (CI) | Yosys `read_slang` of the whole design on the same five builds: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` (CI) | The planted faults of `dv/mutants/mutants.tsv` against their unit tests |
| `make mp-checker-bugs` | Deliberate test bugs of `dv/mp/checker_bugs.tsv` against the four-hart runs (outside CI) |
| `make traces` | Rebuilds the committed traces of `dv/tests/cases/traces` (outside CI; needs `gcc-riscv64-unknown-elf` and the PyPI package `unicorn`) |
| `make model` | rumur on the two Murphi models in `model/` (outside CI; needs the Debian package `rumur`) |
| `make synth` | OpenROAD flow synthesis and pre-placement timing of the default build (outside CI); `make synth-small` the same for the layout build |
| `make synth-unit UNIT=tnl_lq` | The same for one unit alone at its default sizes, with 30 % of the period on each of its ports (outside CI) |
| `make pnr` | OpenROAD flow layout of the smallest shipped build (outside CI) |

Trace replay uses QEMU's RISC-V CPU through the PyPI package unicorn in place
of Spike, which is not packaged here. The programs are built with Debian's
`gcc-riscv64-unknown-elf`.

## Measured results

The figures below are printed by `make test` (lines starting `MEASURE`) and
by the other targets named in the table. Targets are those of the customer
requirements.

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Load-to-use, aligned DTLB and L1 hit, plain and SQ-forwarded, both pipes | 4 cycles | 4 cycles | `make test` (`top_latency`) |
| L1-resident stream, default sizes | at least 1.9 loads + 0.95 stores per cycle | 2.00 loads + 1.00 stores per cycle | `make test` (`top_tput_hit`) |
| Streaming miss kernel, L2 at 40 cycles | at least 0.3 line fills per cycle | 0.297 line fills per cycle (missed) | `make test` (`top_tput_miss`) |
| Dense streaming kernel (8-byte accesses to every word), L2 at 40 cycles | none (bound in the architecture specification) | 0.139 line fills per cycle | `make test` (`top_tput_dense`) |
| The MSHRs alone on a streaming miss pattern, L2 at 40 cycles | | 0.319 line fills per cycle | `make test` (`mshr_stream`) |
| RVWMO axiom checker over four harts, random runs on the default, smallest and largest builds, and shared counters by AMO and by LR/SC | no violation | no violation; counters reach 100 of 100 | `make test` (`mp_random*`, `mp_counter_*`) |
| Litmus tests, four harts, random latencies | no forbidden outcome | none seen in 17 tests of 60 iterations each | `make test` (`mp_litmus_*`) |
| Trace replay against the instruction-set simulator | no mismatch | 0 mismatches over 9 programs | `make test` (`trace_*`) |
| L1-L2 message model with split acknowledgment channels, 3 caches, 1 line | no error | 120,836 states, no error | `make model` |
| Load, store-buffer and snoop pipeline model | no error | 166,032 states, no error | `make model` |
| Planted faults caught (deliberate test bugs of `dv/mutants/mutants.tsv`) | every row, at most 2 waived | 37 of 39 caught, 2 waived with reasons | `make mutants` |

`make synth` and `make synth-small` synthesize with the OpenROAD flow and time
the netlist before placement at the slow and fast corners (`syn/timing.tcl`,
ideal clocks, no wires). The layout build (LQ 16, SQ 12, one load pipe,
16 KiB) of this revision synthesized to 457,770 cells, of which tnl_mshr takes
146,535, tnl_sb 99,762, tnl_lq 51,618, tnl_dtlb 44,456, tnl_dcache 31,247,
tnl_sq 27,489 and tnl_mdp 24,615. The default build has only been synthesized
on an earlier revision, from before tnl_amo, tnl_io, tnl_mdp and the fill-path
revision, to 618,930 cells. The worst setup slack per path group at the slow
corner is listed below.

| Build | Revision | Path group | Worst setup slack | Worst path |
|---|---|---|---|---|
| layout | this one | in to register | -220 ps | `commit_ptr_i` through the LQ store-address search to its flush request and training registers |
| layout | this one | register to register | +62 ps | into the write-back buffer claim |
| default | earlier | in to register | -767 ps | `commit_ptr_i` through the LQ store-address search to its flush request register |
| default | earlier | register to register | -53 ps | to the write mask of a data-bank register file |

Hold is not judged before clock-tree synthesis. Every other group met.

## Known issues

Each line is a missing feature, a missed target or a failing test, with its
reason. Work may land with these; a release may not.

- Streaming miss kernel reaches 0.297 line fills per cycle against 0.3
  (`top_tput_miss`), after the fill-path revision (0.135 before it). The MSHR
  reuse printed by the run is REQ to first beat 40.5 cycles, last beat to
  GrantAck 3.0 and GrantAck to the next REQ of the same MSHR 9.4, about 55
  cycles against the 49 of the budget. Most of the gap is the victim choice
  and the probe of a store line before its ReadUnique leaves. The MSHRs alone
  reach 0.319 (`mshr_stream`). The dense kernel (`top_tput_dense`, 0.139) is
  bound by LQ and SQ occupancy, as the architecture specification explains.
- Timing misses 400 MHz before placement: the layout build of this revision
  fails by 220 ps from `commit_ptr_i` into the LQ store-address search, and the
  default build was only timed on an earlier revision (-767 ps on the same
  path, -53 ps register to register). No failing path has been fixed yet. A
  change that took the SNP input off the MSHR compare made one unit test fail
  and was taken out again. tnl_mshr synthesized alone, with 30 % of the period
  on each of its ports, misses by 162 ps from a miss request to its response in
  the same cycle.
- `make pnr` has not been run. The layout build synthesizes to 457,770 cells,
  far above the 40,000 cells one layout run takes, so layout must go unit by unit or at smaller sizes, and neither
  configuration exists yet.
- Not built in verification: SymbiYosys proofs, coverage measurement and cover
  points, and the directed tests that the test plan derives from the two
  Murphi models. The directed test of an sfence.vma after stores (DR-18) is not
  written.
- `make mp-checker-bugs` (deliberate test bugs for the RVWMO checker) has not
  been run on the design with atomics, FENCE, the uncached path and the
  load-load search in it.
- Two planted faults survive and are waived in `dv/mutants/mutants.tsv`: the
  LR block cleared by a line event of another line (no test orders an LR retake
  against the waiting snoop), and an extra RAM enable in the predictor (no
  function change). Neither was checked with eqy.
- Trace replay replays an AMO as a load and a store and an LR or SC as a load
  or a store, so the atomics path is not reached by replay, and the simulator
  has no Zfh, so half-precision accesses are not traced.
- The litmus tests are written as testbench code in `dv/mp/tnl_litmus.svh`, not
  as input files under `dv/tests/cases`.
- Many store-load flush requests on aliasing mixes name loads that were blocked
  in the pipe when the store's search arrived, because the search does not see
  how their pass ends. `top_storeset_mix` shows the count falling by about 15 %
  after training.
- The predictor's training queue holds four violations, and a burst of more
  than four drops the newest (3 to 11 times in a random unit run).
- `rtl/tnl_mshr.sv` holds about 710 lines of logic, above the 600-line split
  guide.
- Snoops are handled one at a time by the MSHR snoop queue.
- `make ci` takes longer than the 10-minute aim: `bash .ci/run` took 34
  minutes on 8 cores, of which `make test` about 21.
