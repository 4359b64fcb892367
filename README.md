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
| `tnl_dtlb` | Fully associative DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs, up to four walks, no install of a walk that was outstanding across a satp change, faulting walks not kept, PMP and PMA checks, sfence.vma, D bit set only for the oldest store inside a non-interruptible window, the translation input register |
| `tnl_lq` | Wait reasons and replay of the oldest ready load per pipe, store-address CAM with the oldest-source violation rule, FENCE and aq barriers, same-line load-load search on snoops and evictions, store-set waits |
| `tnl_sq` | Byte-masked, age-priority forwarding merged from several stores, blocking-store wait, predicted-store block, AMO and SC entries |
| `tnl_mdp` | Store-set predictor: 1,024-entry SSIT in four replicated RAMs, 64-entry LFST, training on every ordering violation, periodic clear |
| `tnl_sb` | Line write-combining, in-order drain of up to one word per bank per cycle, early ownership requests, forwarding, atomic read-modify-write, in-order I/O stores |
| `tnl_dcache` | 4 banks split into 8 one-read one-write halves granted to loads by age, tag copy per load pipe plus a coherence copy, MESI, PLRU, victim choice that keeps lines held by store-buffer entries, coherence pipe, line locks |
| `tnl_mshr` | MSHRs with load merging, a miss queue for misses and ownership requests that find no MSHR free, victim entries with their own IDs, write-back buffer, early-grant slots, snoop races, uncached requests, L2 channels |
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

The test command is `make ci`. It builds the Verilator runtime once and then
runs the targets marked CI below as one pool of parallel make jobs, in lanes
(proofs, lint and elaboration, four-hart, top level with trace replay, units)
so that each run starts soon after its build. Every test build carries the
coverage instrumentation, so the coverage step only merges and reports. The
mutant rows of one unit run share one copy of `rtl/` and one build. `.ci/run`
installs the packages it needs, calls `make ci TIMES=1` and prints the wall
and CPU minutes of the whole run and the ten jobs with the most CPU time. A
time that cannot be read fails the run.

| Target | What it runs |
|---|---|
| `make lint` (CI) | Verilator `-Wall` and slang on the default, layout (`make pnr`), smallest, largest and non-power-of-two builds, waivers with reasons in `rtl/lint.vlt` |
| `make test` (CI) | Unit testbenches at the ends of their ranges, the top-level tests on the default, smallest, largest and non-power-of-two builds, the four-hart runs with the RVWMO checker and the litmus tests of `dv/tests/cases/litmus`, and trace replay on the top-level builds, all with assertions on and Verilator line and user coverage, each run writing its own data file. Prints the trace replay totals, the litmus outcome table and `N passed, N failed` |
| `make formal` (CI) | SymbiYosys proofs of `formal/` at the proof sizes (LQ 4, SQ 4, one pipe), one line per proof with its engine and bound; each property also runs as concurrent SVA in `make test` |
| `make elab` (CI) | Yosys `read_slang` of the whole design on the same five builds: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` (CI) | The planted faults of `dv/mutants/mutants.tsv` against their unit tests, the rows of one run sharing one build |
| `make coverage` (CI) | The coverage data of the runs of `make test` (runs what is out of date first), merged by `verilator_coverage`: line and branch figures per unit, each held to 90 %, exclusions with reasons in `dv/coverage/exclusions`, toggle figures of the control state with the list of untoggled bits, and the cover points of the test plan. `make ci` runs only the merge and report, and `make coverage-report` reports without running |
| `make coverage-unique UNIQUE=<regex>` | The line, branch, toggle and cover points of the last `make test` that only the runs matching the expression hit, to show what a build adds (outside CI) |
| `make mp-checker-bugs` | Deliberate test bugs of `dv/mp/checker_bugs.tsv` against the four-hart runs (outside CI) |
| `make trace-checks` | Replays copies of the atomics trace with one wrong AMO, LR or SC result each, which must all be reported (outside CI) |
| `make traces` | Rebuilds the committed traces of `dv/tests/cases/traces` (outside CI; needs `gcc-riscv64-unknown-elf` and the PyPI package `unicorn`) |
| `make model` | rumur on the two Murphi models in `model/` (outside CI; needs the Debian package `rumur`) |
| `make synth` | OpenROAD flow synthesis and pre-placement timing of the default build (outside CI); `make synth-small` the same for the layout build |
| `make synth-unit UNIT=tnl_lq` | The same for one unit alone at its default sizes, with 30 % of the period on each of its ports (outside CI) |
| `make pnr` | OpenROAD flow layout of every unit of the layout build, each its own design, then `syn/pnr_report.py` (outside CI); `make pnr-unit PNR_RUN=dtlb` one unit alone, `make pnr-synth PNR_RUN=sq` its synthesis alone with cells per sub-module and its port timing before placement, `make pnr-solve` the boundary times of `syn/port_budget.txt` from that timing |
| `make gate-test` | One random top-level run with the reference model on the layout build's netlist, with the ASAP7 cell models (outside CI) |
| `make gate-reset` | The same netlist in Icarus from unknown state: every control output known after reset (outside CI) |
| `make gate-cells` | The flip-flop models of the Verilator netlist runs against an expected shift, and the flow's models beside them (outside CI) |

Trace replay uses QEMU's RISC-V CPU through the PyPI package unicorn in place
of Spike, which is not packaged here. The programs are built with Debian's
`gcc-riscv64-unknown-elf`. The layout and netlist flows are described in the
architecture specification, section 13.

## Measured results

The figures below are printed by `make test` (lines starting `MEASURE`) and
by the other targets named in the table, on this revision unless the row
says otherwise. Targets are those of the customer requirements.

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Load-to-use, aligned DTLB and L1 hit, plain and SQ-forwarded, both pipes | 4 cycles | 4 cycles | `make test` (`top_latency`) |
| L1-resident stream, default sizes | at least 1.9 loads + 0.95 stores per cycle | 2.00 loads + 1.00 stores per cycle | `make test` (`top_tput_hit`) |
| Streaming miss kernel, L2 at 40 cycles, each access at the next word of its line | at least 0.3 line fills per cycle | 0.317 line fills per cycle | `make test` (`top_tput_miss`) |
| Streaming miss kernel, L2 at 40 cycles, every access at word 0, so every load reads bank half 0 | at least 0.3 line fills per cycle | 0.324 line fills per cycle | `make test` (`top_tput_miss_fixed`) |
| MSHR reuse on the streaming miss kernel, GrantAck to the next REQ of the same MSHR | at most 3 cycles on average | 6.1 cycles (missed): free to allocation 5.1, allocation to REQ 1.2 for load lines and 2.6 for store lines, and 5.3 cycles at word 0 (4.6, 1.3 and 1.7) | `make test` (`top_tput_miss`, `top_tput_miss_fixed`) |
| Dense streaming kernel (8-byte accesses to every word), L2 at 40 cycles | none (bound in the architecture specification) | 0.139 line fills per cycle | `make test` (`top_tput_dense`) |
| The MSHRs alone on a streaming miss pattern, L2 at 40 cycles | | 0.326 line fills per cycle | `make test` (`mshr_stream`) |
| `tnl_mshr` alone at the layout sizes (16 MSHRs, 4 ways, one load pipe) | | 116,221 cells, and 44,210 at 2 MSHRs with a miss queue of 2 (the size it is laid out at); the three largest parts per MSHR are in the architecture specification, section 12.2 | `make pnr-synth PNR_RUN=mshr` with `PNR_PARAMS_mshr` set to each size |
| `tnl_sb` alone at its default 16 entries, one load pipe | | 68,254 cells on the revision before the refusal rule; the three largest parts per entry are in the architecture specification, section 12.3 | `make pnr-synth PNR_RUN=sb16` |
| `tnl_lq` alone at the layout sizes (LQ 16, SQ 12, one load pipe) | below 40,000 cells for each module laid out | 49,004 cells in two halves laid out apart, `tnl_lq_ctrl` 26,120 and `tnl_lq_addr` 22,884, on the revision before the cancel training; the three largest parts per entry are in the architecture specification, section 5.1 | `make synth-unit UNIT=tnl_lq UNIT_PARAMS="LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1"` |
| Ordering flush requests and S3 cancels on the aliasing store-set mix, per 1,000 committed loads, first half and second half of the run | none | flush requests 10.7 and 1.3, cancels 12.0 and 5.3 (seed 1); before the predictor trained on cancels 10.7 and 0.0, and 5.3 and 1.3 | `make test` (`top_storeset_mix`) |
| Snoops retried on the store-buffer drain lock, a fill beat in the head's first drain cycle and a snoop of its line swept around it | | 11 in 402 rounds, with the head split by a fill beat in 105 of them; every snoop response held none or all of the head's stores | `make test` (`top_sb_lock_snoop`) |
| Drain of 12 committed stores to lines not in the cache, one line and set each, L2 at 40 cycles | ownership requests outstanding together, drain within the interface specification's bound (section 9) | 12 requests outstanding together and a drain of 88 cycles (bound 104) from an idle block, 12 and 88 cycles (bound 144) with 15 MSHRs held by load misses, and every line that another hart took behind a held head asked for again before the head's grant, then drained in 26 cycles | `make test` (`top_sb_parallel`) |
| Drain of 12 and 16 committed stores to lines of one set, L2 at 40 to 80 cycles per request, default and largest builds | within L + 5 x N + 40 cycles (interface specification, section 9) | 12 lines: 122 to 159 cycles against bounds of 140 to 180, every round within its bound. 16 lines: 142 to 205 cycles against 160 to 199, over the bound in 4 of 7 rounds by up to 7 cycles (missed). Largest build, 16 lines: 159 to 176 against 191 to 200 | `make test` (`top_sb_one_set`, `top_max_sb_one_set`) |
| RVWMO axiom checker over four harts, random runs on the default, smallest and largest builds, and shared counters by AMO and by LR/SC | no violation | no violation, with grant refusals at 5 per mille in the random runs, 20 in `mp_random_grant_error` (79 refused, 55 stores dropped) and 40 with bursts of stores to one line in `mp_random_refusal` (140 refused, 148 stores dropped); counters reach 100 of 100 | `make test` (`mp_random*`, `mp_counter_*`) |
| Litmus tests, four harts, random latencies and line placement | no forbidden outcome | none seen in 41 tests of 30 instances each and a 2+2W run of 48; relaxed outcomes seen in 2+2W, MP, R and SB | `make test` (`mp_litmus_*`) |
| Trace replay against the instruction-set simulator, with AMO, LR, SC and FENCE, on the top-level builds | no mismatch | no mismatch in 18 runs of 9 programs (29,664 loads and 358 atomics compared) | `make test` (`trace_*`) |
| Deliberate test bugs against the four-hart runs | every row caught | not run on this revision; the last full run, on an earlier revision, caught 12 of 15, with 2 of no effect (test plan, section 6.6) and b7 missed, which was caught alone since | `make mp-checker-bugs` |
| Line and branch coverage of `rtl/` per unit, over every run of `make test` (Verilator counts only procedural code and no continuous assignment) | 90 % of lines and of branches in each unit | 100 % of lines in every unit and 99.0 % of branches overall, the lowest unit at 95.2 % (lq) | `make coverage` |
| Toggle coverage of the control state (valid bits, states, pointers), rise and fall of each bit in the top-level and four-hart runs, with the list of untoggled bits (test plan, section 9.4) | none set | 96.5 % of 8,030 edges; tnl_dtlb 83.6 % and tnl_mshr 65.2 %, every other unit 100 % | `make coverage` |
| Cover points of the test plan (sections 4.1, 4.2 and 9.3: every state of every state machine, every LQ wait reason and replay cause, every L2 message type with and without error, the refusal windows) | every point hit | 117 hit and 3 missed (`held_lr_refused`, `sb_refusal_taken` and `sb_refusal_pair`, each in the known-misses list with its reason) | `make coverage` |
| SymbiYosys proofs at LQ 4, SQ 4, one load pipe, the MSHR proofs at 2 MSHRs and 2 sets, and store-buffer freeing at SB 2 (test plan, section 8) | every proof passes | 26 of 26 pass in `make ci`: 6 unbounded (the entry proofs `fv_free` and `fv_free_sq` among them), 9 bounded at their stated depth (`fv_free_mshr` 21, `fv_mshr_snoop_prefix` 28, `fv_ll_snoop_lap` 37 among them) and 11 cover runs; the longest, `fv_lrsc_block`, took 487 s on a loaded machine | `make formal` |
| L1-L2 message model with split acknowledgment channels, 3 caches, 1 line | no error | 120,836 states, no error | `make model` |
| Load, store-buffer and snoop pipeline model | no error | 166,032 states, no error | `make model` |
| Planted faults caught (deliberate test bugs of `dv/mutants/mutants.tsv`) | every row, at most 2 waived | 38 of 39 caught, 1 waived with its reason | `make mutants` |

### Synthesis

`make synth` (default build) and `make synth-small` (layout build) synthesize
with the OpenROAD flow and time the netlist before placement at the slow and
fast corners, with ideal clocks and no wires. Hold is not judged before
clock-tree synthesis, and neither is the reset recovery group, because the
reset net has no buffer tree before placement. Both ran on the RTL of this
revision. Their worst setup slack per path group is listed below.

| Path group | Default build, WC | Default build, BC | Layout build, WC | Layout build, BC |
|---|---|---|---|---|
| in to register | +105.7 ps | +944.4 ps | +266.2 ps | +1,021.9 ps |
| register to register | +167.2 ps | +1,368.7 ps | +186.1 ps | +1,375.1 ps |
| register to out | +709.0 ps | +1,235.2 ps | +734.6 ps | +1,249.5 ps |
| in to out | +326.2 ps | +650.9 ps | +419.5 ps | +696.4 ps |

The default build came to 794,346 cells and the layout build to 401,368. The
worst in-to-register and register-to-register paths of both end in the
release register of `tnl_mshr_wake`.

### Layout

`make pnr` lays out every unit of the layout build as its own design
(architecture specification, section 13.1). Every net between two runs has
one boundary time from `syn/port_budget.txt`: the sending run must deliver by
that time and the receiving run has the rest of the period, so the two runs
together never allow more than one period less the uncertainty. The sender
also holds its output for the largest flip-flop hold of the fast corner, so a
net that runs straight from register to register is checked. Inputs are
driven by a `BUFx2` and outputs carry 3 fF. `make pnr` first checks the
table against the connections of `tnl_top`, `tnl_lq` and `tnl_mshr`.

`tnl_mshr` stays above 40,000 cells at every size of its range because of its
line data, so it is laid out whole at 2 MSHRs and a miss queue of 2, and four
of its sub-modules are also laid out alone at the layout build's sizes.
`tnl_dtlb` is laid out at 32 entries and `tnl_sb` at 9. The figures below are
those of `syn/pnr_report.py` (`make pnr-unit PNR_RUN=<run>`) on the RTL of
this revision, with the table solved on it. A run marked met has no negative
setup or hold slack at WC and BC, no unrouted net and no router violation.

| Run | Unit | Sizes | Cells after synthesis | Area after layout | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|---|---|---|
| `io` | `tnl_io` | none | 2,027 | 340.2 um2 | +200.0 / +30.3 ps | +584.2 / +6.7 ps | met |
| `amo` | `tnl_amo` | LRSC window 64 | 7,063 | 1,002.9 um2 | +8.1 / +25.1 ps | +177.2 / +3.2 ps | met |
| `alloc` | `tnl_alloc` | LQ 16, SQ 12 | 8,074 | 1,091.0 um2 | +89.1 / +14.8 ps | +329.6 / +4.2 ps | met |
| `dtlb` | `tnl_dtlb` | 32 entries, 2 ports | 35,158 | | -19.6 ps after global route | | not finished (first attempt): stopped in detailed route after two hours. Worst path `priv_q` to `pmp_rsp_o`, on the PMP chain, under a table that gave `pmp_rsp_o` 661 ps where the final one gives 682 ps |
| `pipe` | `tnl_pipe` | load pipe 0 | 7,445 | | | | not laid out under these budgets |
| `sta_pipe` | `tnl_pipe` | store-address pipe | 7,229 | | | | not laid out under these budgets |
| `mdp` | `tnl_mdp` | LQ 16, SQ 12 | 25,920 | | | | not laid out under these budgets |
| `dcache` | `tnl_dcache` | 4 ways, one load pipe | 34,338 | | | | not laid out under these budgets |
| `sq` | `tnl_sq` | SQ 12, one load pipe | 27,671 | | | | not laid out under these budgets |
| `lq_ctrl` | `tnl_lq_ctrl` | LQ 16, SQ 12, one load pipe | 26,600 | | | | not laid out under these budgets |
| `lq_addr` | `tnl_lq_addr` | LQ 16, one load pipe | 23,017 | | | | not laid out under these budgets |
| `sb` | `tnl_sb` | 9 entries, one load pipe | 40,367 | | | | not laid out under these budgets, and now above 40,000 cells at 9 entries |
| `mshr` | `tnl_mshr` | 2 MSHRs, miss queue 2, LQ 16, one load pipe, 4 ways | 44,338 | | | | not laid out under these budgets |
| `mshr_queue` | `tnl_mshr_queue` | miss queue of 8, LQ 16, one load pipe | 6,460 | | | | not laid out under these budgets |
| `mshr_snoop` | `tnl_mshr_snoop` | snoop queue of 2 | 4,261 | | | | not laid out under these budgets |
| `mshr_victim` | `tnl_mshr_victim` | 32 victim entries | 6,366 | | | | not laid out under these budgets |
| `mshr_wake` | `tnl_mshr_wake` | 16 MSHRs | 6,075 | | | | not laid out under these budgets |

The cells are those of `make pnr-synth` on this revision. `io` and `amo` ran
under the table before its last solve. It gave their ports the same times, or
an input a later arrival than the final one does, so their results hold under
the final table.

Runs made under the former port budgets (30 % of the period on every port),
listed in earlier revisions of this file, show nothing about these budgets
and are not repeated.

### Netlist checks

`make gate-test` runs one random top-level test on the layout build's netlist
from `make synth-small`, and `make gate-reset` starts that netlist from
unknown state in Icarus (architecture specification, section 13.2). Both ran
on the netlist of this revision's RTL. `make gate-test` passed: 3,177 cycles,
736 ops dispatched, 200 loads checked against the reference model, 10 grant
errors and 85 snoops. `make gate-reset` found every control output known in
each of the 200 cycles after reset, and 3,417 unknown control outputs without
reset. `make gate-cells` passes with the testbench's flip-flop models and
fails with the flow's.

## Known issues

Each line is a missing feature, a missed target or a failing test, with its
reason. Work may land with these; a release may not.

- `make ci` misses its aims of 30 wall minutes on 8 cores and 150 CPU minutes.
  `bash .ci/run` on a clean clone of this revision's RTL with an empty HOME,
  beside a synthesis and two layout runs, took 47.9 wall minutes and 299.7 CPU
  minutes. It passed every test, proof, mutant, lint, elaboration and coverage
  check except `core_check`, whose scripted block returned a load before an
  older AMO of its word was entered in the reference model. The scripted block
  was corrected and `core_check` passes, but the whole run was not repeated.
  The four-hart builds with coverage are the largest jobs (`mp_max` about
  2,400 and `mp` about 1,500 CPU seconds to build). Dropping coverage from
  them would need the points only they reach to be reached by top-level runs,
  and was not done.
- `make pnr` under the boundary times ran for 4 of its 17 runs: `io`, `amo`
  and `alloc` met, and `dtlb` was stopped in detailed route after global route
  had left -19.6 ps on the PMP chain. The other 13 runs were not laid out
  under these budgets, because a run of 20,000 to 44,000 cells takes one to
  three hours here and the machine was shared with the synthesis and netlist
  runs. Before
  placement every data group of every run is positive at both corners, but
  three chains across units keep less than the 150 ps of the other nets
  (architecture specification, section 13.1): the drain request of `tnl_sb`
  through the grant of `tnl_dcache` into `tnl_amo` (34 ps), the PMP response
  of `tnl_dtlb` through the store-address pipe into `tnl_lq_ctrl` (105 ps),
  and the SQ commit loop through `tnl_sb` (143 ps). On a layout of `sta_pipe`
  under an earlier table, placement used up the PMP chain's margin (WC setup
  -14.1 ps after global route on `sta_o`). A register on that chain is the
  fix if the layout misses. The glue logic of `tnl_top` (the flush filter of
  the result ports, `drained` and the predictor's dispatch filter) is in no
  layout run, and the sending times of the `tnl_mshr` sub-modules that are not
  laid out alone are assumed (200 ps), not measured.
- Sixteen committed stores to lines of one 8-way set do not always drain
  within the bound of the interface specification, section 9 (`top_sb_one_set`,
  a known failure): 4 of 7 rounds come to 200 to 205 cycles against bounds of
  197 to 199, while every round of 12 lines meets its bound (122 to 159
  cycles against 140 to 180) and the largest build meets it for 16 lines. Only
  DCACHE_WAYS + 4 requests of one set can be outstanding, because a grant is
  written only into a reserved way or held in one of the 4 early-grant slots,
  so the last four requests leave after the head drains and take a second
  round trip. Giving freed ways to requests not yet sent ahead of parked
  grants would save about 10 cycles and was not built.
- A way whose line a store-buffer entry holds is kept from younger victim
  choices, and the store buffer lifts every keep once its head has waited 511
  cycles for its own line. That lift is what ends a wait in which the MSHRs
  the head needs are held by younger requests waiting for a way, or another
  hart's head needs a grant parked here. It is a time-out, not a structural
  guarantee, and no run reaches it.
- An AMO or SC whose walk opens the non-interruptible window shows no rise of
  `nonint_o` when it is performed, so the core model enters it in the
  reference model at its result. A write by another agent to its line between
  the op's write and its result would be reported as a wrong result.
- The GrantAck bound of the interface specification, section 3.8, is checked
  by no run. The home model only fails a GrantAck later than 4,000 cycles.
- The cover points of the two refusal windows, `sb_refusal_taken` (a
  refusal of a younger entry's own MSHR while the MSHR intake holds an older
  entry's request of the line) and `sb_refusal_pair` (a closed head dropped
  together with the entry behind it), are hit by no run. The random runs with
  refusals (`top_random_refusal`, `mp_random_refusal`) do not reach these
  windows, so the drop rule is shown there only by the store-buffer unit
  benches, which drop two or more entries at once and entries with requests
  in flight.
- The reference models hold a store in doubt when it committed before a
  `bus_error_o` pulse and the SQ free count does not yet show it gone, and
  settle it from a later load, line data or the end of the run. The store
  buffer writes such a store when it reaches the buffer after the pulse. The
  models still let a load dispatched in the pulse cycle return a dropped byte,
  which the interface specification now excludes.
- MSHR, victim-table and WBB entry freeing is proved only to depth 21
  (`fv_free_mshr`, 2 MSHRs), and eventual freeing is not proved. The snoop
  answered from the WBB and the Upgrade answered with GrantData are proved
  from one fixed start (`fv_mshr_snoop_prefix`, depth 28), and load order
  after a full lap of the LQ from one start after 8 loads (`fv_ll_snoop_lap`,
  depth 37). `fv_sb_order`, `fv_free_sb`, `fv_lrsc_progress` and
  `fv_lrsc_lock` are bounded at the depths of the test plan, section 8.
- Training the store-set predictor on loads cancelled in S3 does not lower
  cancels or flushes in `top_storeset_mix` (seeds 1 to 9 together:
  second-half cancels 20 before the change and 23 after, flushes 7 and 7).
  The remaining cancels come from pairs already in one store set.
- `fv_lrsc` assumes that a held op never gets an error, and no top-level run
  gives a held LR read an error, so the cover point `held_lr_refused` stays at
  0 (in the known-misses list). The lock release after such an error is shown
  only by the atomics unit testbench.
- `make mp-checker-bugs` was not run whole on this revision. Its last full
  run, on an earlier revision, caught 12 of 15 rows, with 2 of no effect and
  b7 missed (b7 was caught alone since).
- On the streaming miss kernel (`top_tput_miss`) GrantAck to the next REQ of
  the same MSHR averages 6.1 cycles against the target of 3, while the kernel
  reaches 0.317 line fills per cycle, and 5.3 cycles and 0.324 with every
  access at word 0 (`top_tput_miss_fixed`). Free to allocation takes 5.1
  cycles, mostly because the MSHR kept for ownership requests stays free while
  only loads wait.
- A store-buffer request for a line that is in the cache is looked up twice,
  once in the miss queue and once by its MSHR, which costs latency and
  coherence-port cycles on store hits that need ownership.
- A store-buffer entry asks again at once for a line it loses after its grant,
  but only once, so two harts writing the same lines can still drain one line
  per round trip.
- One planted fault is waived in `dv/mutants/mutants.tsv`: an extra RAM enable
  in the predictor. eqy proved 1,293 of its partitions equivalent and stopped at
  its 30-minute limit with the replica enables unproved.
- The CPU of unicorn 2.1.4 has no Zfh, so half-precision loads and stores are
  not traced.
- Snoops are handled one at a time by the MSHR snoop queue.
- A debug build with `COVERAGE_FLAGS=` in a fresh build folder fails to link,
  because the runtime is then built without the coverage object that every
  build links.
