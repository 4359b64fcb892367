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

## 1 Features

The units below are built, connected in `tnl_top` and run by the top-level
testbench.

| Unit | What it does |
|---|---|
| `tnl_alloc` | Four-wide LQ and SQ allocation with wrap bits, registered free counts, two-cycle flush recovery |
| `tnl_pipe` | Address add, split at 8-byte crossings, DTLB and tag lookup in parallel, SQ, SB and cache byte merge, wakeup at t+3 and writeback or cancel at t+4 |
| `tnl_dtlb` | Fully associative DTLB with 4 KiB, 2 MiB and 1 GiB pages, ASIDs, up to four walks, PMP and PMA checks, sfence.vma |
| `tnl_lq` | Wait reasons and replay, store-address CAM for ordering violations, FENCE and aq barriers, same-line load-load search on snoops and evictions, store-set waits |
| `tnl_sq` | Byte-masked, age-priority forwarding merged from several stores, blocking-store wait, AMO and SC entries |
| `tnl_mdp` | Store-set predictor with a 1,024-entry SSIT and a 64-entry LFST, trained on every ordering violation and cleared periodically |
| `tnl_sb` | Line write-combining, in-order drain, early ownership requests, forwarding, atomic read-modify-write, in-order I/O stores |
| `tnl_dcache` | 4 banks split into 8 halves, a tag copy per load pipe and one for coherence, MESI, PLRU, coherence pipe, line locks |
| `tnl_mshr` | MSHRs with load merging, miss queue, victim entries, write-back buffer, early-grant slots, snoop races, uncached requests |
| `tnl_amo` | All RV64A AMOs in both widths, LR and SC with a bounded reservation hold, FENCE |
| `tnl_io` | Uncached loads at the ROB head, sent exactly once, and uncached stores in program order |

No register is visible to software, so the block has no register header.

## 2 Configuration

Every size is a parameter of `tnl_top`, and the range of each is given in the
interface specification, section 1.1. The builds that are tested, synthesized
and laid out are listed below.

| Build | LQ | SQ | Load pipes | Cache | MSHRs | DTLB | Used by |
|---|---|---|---|---|---|---|---|
| Default | 64 | 48 | 2 | 32 KiB, 8 ways | 16 | 48 | every top-level test, the four-hart runs, trace replay, `make synth` |
| Smallest | 16 | 12 | 1 | 16 KiB, 4 ways | 2 | 16 | random, atomic random, I/O window and store-walk tests, a four-hart random run, trace replay |
| Largest | 128 | 96 | 3 | 64 KiB, 16 ways | 32 | 64 | as the smallest build, and the one-set drain test |
| Non-power-of-two | 48 | 20 | 2 | 48 KiB, 12 ways | 16 | 48 | random and atomic random tests |
| Layout | 16 | 12 | 1 | 16 KiB, 4 ways | 16 | 48 | `make synth-small`, `make pnr`, netlist checks |

Every build above is also linted and elaborated. The unit testbenches run
their units at the ends of their ranges, and the proofs use LQ 4, SQ 4, one
load pipe, 2 MSHRs and 2 sets of 2 ways.

## 3 Documents

The documents of the block are listed below.

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, timing, the L2 channel protocol, atomics, uncached accesses, requests that meet, errors |
| `doc/architecture.rst` | Units, pipelines, arrays, timing and performance budgets, area, synthesis and layout flow |
| `doc/design_review.rst` | Review findings, fixes and the test or run that covers each |
| `doc/test_plan.rst` | Testbenches, tests, planned tests, proofs, coverage and continuous integration |

## 4 Build and test

The test command is `make ci`. `.ci/run` installs the packages it needs, calls
`make ci TIMES=1` and prints the wall and CPU minutes of the whole run. The
targets that `make ci` runs as one pool of make jobs are listed below
(test plan, section 2.2).

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the five builds of section 2, with every waiver and its reason in `rtl/lint.vlt` |
| `make elab` | Yosys `read_slang` of the same builds, which must hold no latch, combinational loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of `formal/`, one line per proof with its engine and bound |
| `make test` | Unit and top-level testbenches, four-hart runs with the RVWMO checker and the litmus tests of `dv/tests/cases/litmus`, and trace replay, with assertions and coverage on. Prints the trace replay totals, the litmus outcome table and `N passed, N failed` |
| `make mutants` | The planted faults of `dv/mutants/mutants.tsv` against their unit tests |
| `make coverage` | Line, branch, toggle and cover-point figures merged from the runs of `make test`, after running what is out of date. `make ci` only merges and reports, and `make coverage-report` reports without running |

The targets outside CI are listed below.

| Target | What it runs |
|---|---|
| `make coverage-unique UNIQUE=<regex>` | The coverage points of the last `make test` that only the runs matching the expression hit, to show what a build adds |
| `make mp-checker-bugs` | Deliberate test bugs of `dv/mp/checker_bugs.tsv` against the four-hart runs |
| `make formal-long` | The proofs of `formal/long` one at a time, which do not close yet (`fv_live_mshr`, `fv_free_mshr_induct`) |
| `make trace-checks` | Copies of the atomics trace with one wrong AMO, LR or SC result each, which must all be reported |
| `make traces` | Rebuilds the committed traces of `dv/tests/cases/traces` (needs `gcc-riscv64-unknown-elf` and the PyPI package `unicorn`) |
| `make model` | rumur on the two Murphi models in `model/` (needs the Debian package `rumur`) |
| `make synth`, `make synth-small` | OpenROAD flow synthesis and timing before placement of the default build and of the layout build |
| `make synth-unit UNIT=tnl_lq` | The same for one unit alone at its default sizes |
| `make pnr` | OpenROAD flow layout of every unit of the layout build, each its own design, then the report of `syn/pnr_report.py` |
| `make pnr-unit PNR_RUN=dtlb` | One layout run alone |
| `make pnr-synth PNR_RUN=sq` | The synthesis of one layout run alone, with its cells per sub-module and its port timing before placement |
| `make pnr-solve` | The boundary times of `syn/port_budget.txt`, solved from that port timing |
| `make gate-test` | One random top-level run with the reference model on the layout build's netlist from `make synth-small` |
| `make gate-reset` | The same netlist in Icarus, started from unknown state |
| `make gate-cells` | The flip-flop models of the Verilator netlist runs against a shift register, with the flow's models beside them |

Trace replay uses QEMU's RISC-V CPU through the PyPI package unicorn in place
of Spike, which is not packaged here. The programs are built with Debian's
`gcc-riscv64-unknown-elf`.

## 5 Measured results

The figures below are printed by `make test` (lines starting `MEASURE`) and
by the other targets named in the table, on this revision unless the row
says otherwise. Targets are those of the customer requirements, except where
the row names the specification that sets one.

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Load-to-use, aligned DTLB and L1 hit, plain and SQ-forwarded, both pipes | 4 cycles | 4 cycles | `make test` (`top_latency`) |
| L1-resident stream, default sizes | at least 1.9 loads + 0.95 stores per cycle | 2.00 loads + 1.00 stores per cycle | `make test` (`top_tput_hit`) |
| Streaming miss kernel, L2 at 40 cycles, each access at the next word of its line | at least 0.3 line fills per cycle | 0.317 line fills per cycle | `make test` (`top_tput_miss`) |
| Streaming miss kernel, L2 at 40 cycles, every access at word 0 | at least 0.3 line fills per cycle | 0.324 line fills per cycle | `make test` (`top_tput_miss_fixed`) |
| MSHR reuse on the streaming miss kernel, GrantAck to the next REQ of the same MSHR | at most 3 cycles on average (architecture specification, section 11.3) | 6.1 cycles (missed), and 5.3 cycles at word 0 | `make test` (`top_tput_miss`, `top_tput_miss_fixed`) |
| GrantAck after the last GrantData beat or Grant | none (the interface specification, section 3.8, names what a GrantAck waits for and gives no cycle bound). The home fails a run in which a grant waits 3,000 cycles | every grant acknowledged in every top-level run, up to 97 cycles after its last beat in random traffic (`top_max_random`) and 391 cycles behind WbAcks (`top_fr1`) | `make test` (every `top_*` run) |
| Grants that the home holds until the block's GrantAcks of other lines of the set, with every way of the set kept or reserved by held requests (stores and loads, and loads alone), default and largest builds | no GrantAck waits for a grant to the block (interface specification, section 3.8) | the held grants released 252 cycles after the hold began with stores (351 on the largest build) and 171 with loads alone, every load checked | `make test` (`top_held_grants`, `top_held_grants_loads`, `top_max_held_grants`) |
| Dense streaming kernel (8-byte accesses to every word), L2 at 40 cycles | none (bound in the architecture specification) | 0.139 line fills per cycle | `make test` (`top_tput_dense`) |
| The MSHRs alone on a streaming miss pattern, L2 at 40 cycles | none | 0.326 line fills per cycle | `make test` (`mshr_stream`) |
| `tnl_mshr` alone at the layout sizes (16 MSHRs, 4 ways, one load pipe) | none | 116,221 cells, and 44,210 at 2 MSHRs with a miss queue of 2 | `make pnr-synth PNR_RUN=mshr` with `PNR_PARAMS_mshr` set to each size |
| `tnl_sb` alone at its default 16 entries, one load pipe | none | 68,254 cells, on the revision before the refusal rule | `make pnr-synth PNR_RUN=sb16` |
| `tnl_lq` alone at the layout sizes (LQ 16, SQ 12, one load pipe) | below 40,000 cells for each module laid out | 49,004 cells in two halves laid out apart, `tnl_lq_ctrl` 26,120 and `tnl_lq_addr` 22,884, on the revision before the cancel training | `make synth-unit UNIT=tnl_lq UNIT_PARAMS="LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1"` |
| Ordering flush requests and S3 cancels on the aliasing store-set mix, per 1,000 committed loads, first half and second half of the run | none | flush requests 10.7 and 1.3, cancels 12.0 and 5.3 (seed 1) | `make test` (`top_storeset_mix`) |
| Snoops retried on the store-buffer drain lock around the head's first drain cycle | none | 11 in 402 rounds | `make test` (`top_sb_lock_snoop`) |
| Drain of 12 committed stores to lines not in the cache, one line and set each, L2 at 40 cycles | ownership requests outstanding together, drain within the interface specification's bound (section 9) | 12 requests outstanding together and a drain of 88 cycles, both from an idle block and with 15 MSHRs held by load misses | `make test` (`top_sb_parallel`) |
| Drain of 4, 7, 8, 12 and 16 committed stores to lines of one set, L2 at 40 to 80 cycles per request and acknowledgments 40 cycles after each message, default and largest builds | within L + 5 x N + 40 cycles for N up to DCACHE_WAYS + 4 (the target of the interface specification, section 9, for the `top_sb_one_set` runs) | missed on the default build: 8 lines in 123 to 182 cycles against bounds of 120 to 158 (5 of 7 rounds over), 12 lines in 148 to 211 against 140 to 180 (all 7 over). 4 and 7 lines within, 16 lines in 190 to 278 cycles within A x L + 5 x N + 40, every round of the largest build within L + 5 x N + 40, and no line requested twice | `make test` (`top_sb_one_set`, a known failure, `top_max_sb_one_set`) |
| Loads and stores to one set beyond its ways: 24 committed stores and 16 loads per round, six rounds | no store line requested twice | no store line requested twice, GrantAck up to 42 cycles after the last beat at L2 20 to 80 cycles. 5 to 10 lines of loads requested twice (`top_sb_set_loads_all_lines`, a known failure) | `make test` (`top_sb_set_loads*`) |
| Store-type walk request after `nonint_o` rises | in the next cycle (interface specification, section 3.6) | in the next cycle in every window of every top-level run, 27, 16 and 21 windows with a younger miss taking a walk slot as the window opened (`top_store_walk_younger` on the default, smallest and largest builds) | `make test` |
| RVWMO axiom checker over four harts, random runs on the default, smallest and largest builds, and shared counters by AMO and by LR/SC | no violation | no violation, with grants refused at 5, 20 and 40 per mille in the random runs, and counters that reach 100 of 100 | `make test` (`mp_random*`, `mp_counter_*`) |
| Litmus tests, four harts, random latencies and line placement | no forbidden outcome | none seen in 41 tests of 30 instances each and a 2+2W run of 48. Relaxed outcomes seen in 2+2W, R and SB | `make test` (`mp_litmus_*`) |
| Trace replay against the instruction-set simulator, with AMO, LR, SC and FENCE, on the top-level builds | no mismatch | no mismatch in 18 runs of 9 programs (29,664 loads and 358 atomics compared) | `make test` (`trace_*`) |
| Deliberate test bugs against the four-hart runs | every row caught | not run on this revision. The last full run caught 12 of 15, with 2 of no effect and b7 missed (test plan, section 6.6) | `make mp-checker-bugs` |
| Line and branch coverage of `rtl/` per unit, over every run of `make test` | 90 % of lines and of branches in each unit | 100 % of lines in every unit and 99.1 % of branches overall, the lowest unit at 95.2 % (lq) | `make coverage` |
| Toggle coverage of the control state, rise and fall of each bit in the top-level and four-hart runs | none | 96.8 % of 8,030 edges. `tnl_dtlb` 82.2 % and `tnl_mshr` 68.7 %, every other unit 100 % | `make coverage` |
| Cover points of the test plan, sections 4.1, 4.2 and 9.3 | every point hit | 121 hit and 2 missed (`held_lr_refused` and `sb_refusal_taken`, each in the known-misses list with its reason) | `make coverage` |
| SymbiYosys proofs at the sizes of the test plan, section 8 | every proof passes | 26 of 26 pass in `make ci`, which are 8 unbounded proofs, 7 proofs bounded at their stated depths and 11 cover runs | `make formal` |
| L1-L2 message model with split acknowledgment channels, 3 caches, 1 line | no error | 120,836 states, no error | `make model` |
| Load, store-buffer and snoop pipeline model | no error | 166,032 states, no error | `make model` |
| Planted faults caught (deliberate test bugs of `dv/mutants/mutants.tsv`) | every row, at most 2 waived | 44 of 45 caught, 1 waived with its reason | `make mutants` |
| One random top-level run with the reference model on the layout build's netlist from `make synth-small` | the run passes | passed in 3,315 cycles, with 751 ops dispatched, 220 loads checked against the reference model, 4 grant errors, 105 snoops and every grant acknowledged, up to 28 cycles after its last beat | `make gate-test` |
| The layout build's netlist in Icarus from unknown state | every control output known after reset | every control output known in each of the 200 cycles after reset, and 3,417 unknown control outputs without reset | `make gate-reset` |
| Flip-flop models of the netlist runs against a shift register | none | passes with the testbench's models and fails with the flow's | `make gate-cells` |

### 5.1 Synthesis

`make synth` (default build) and `make synth-small` (layout build) ran on the
RTL of this revision, timed before placement as described in the architecture
specification, section 13.1. Their worst setup slack per path group is listed
below.

| Path group | Default build, WC | Default build, BC | Layout build, WC | Layout build, BC |
|---|---|---|---|---|
| in to register | +85.3 ps | +926.8 ps | +271.6 ps | +1,025.7 ps |
| register to register | +143.8 ps | +1,344.3 ps | +157.4 ps | +1,367.7 ps |
| register to out | +781.6 ps | +1,255.4 ps | +734.5 ps | +1,249.5 ps |
| in to out | +326.2 ps | +650.9 ps | +359.5 ps | +666.3 ps |

The default build came to 803,213 cells and the layout build to 409,311. The
worst register-to-register paths of both builds run from the MSHR entry table
through the coherence-port arbiter to the release register of
`tnl_mshr_wake`. The worst in-to-register path of the default build ends in
the load queue's address half, and that of the layout build in the same
release register.

### 5.2 Layout

`make pnr` lays out every unit of the layout build as its own design, under
the boundary times of `syn/port_budget.txt` (architecture specification,
section 13.2). `tnl_mshr`, `tnl_lq`, `tnl_dtlb` and `tnl_sb` are above the
40,000 cells of one layout run at the layout build's sizes. They are laid out
at the reduced sizes or in the parts that the Sizes column gives, for the
reasons listed in that section.

The figures below are those of `syn/pnr_report.py` (`make pnr-unit
PNR_RUN=<run>`) under the table of `syn/port_budget.txt`. The `sb`, `dcache`,
`mshr` and `mshr_wake` runs are of this revision. The other runs are of
earlier revisions, whose RTL of their units is the same as this one's, and
the table has not changed since. A run marked met has no negative setup or hold slack at WC and
BC, no unrouted net and no router violation.

| Run | Unit | Sizes | Cells after synthesis | Area after layout | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|---|---|---|
| `io` | `tnl_io` | none | 2,027 | 340.2 um2 | +200.0 / +30.3 ps | +584.2 / +6.7 ps | met |
| `amo` | `tnl_amo` | LRSC window 64 | 7,063 | 1,002.9 um2 | +8.1 / +25.1 ps | +177.2 / +3.2 ps | met |
| `alloc` | `tnl_alloc` | LQ 16, SQ 12 | 8,074 | 1,091.0 um2 | +89.1 / +14.8 ps | +329.6 / +4.2 ps | met |
| `dtlb` | `tnl_dtlb` | 32 entries, 2 ports | 36,377 | 5,561.5 um2 | -24.4 / +24.7 ps | +329.0 / +3.1 ps | missed (third attempt): WC setup -24.4 ps (total -114.7 ps) on `priv_q` to `pmp_rsp_o`, the PMP chain. The second attempt, on an earlier revision, left -10.2 ps after global route and was ended by the kernel for lack of memory |
| `pipe` | `tnl_pipe` | load pipe 0 | 7,445 | 1,071.3 um2 | +52.7 / +23.7 ps | +255.1 / +2.0 ps | met |
| `sta_pipe` | `tnl_pipe` | store-address pipe | 7,229 | 874.0 um2 | +17.7 / +24.0 ps | +207.4 / +3.6 ps | met |
| `mdp` | `tnl_mdp` | LQ 16, SQ 12 | 25,920 | | | | not laid out under these budgets (machine time and memory) |
| `dcache` | `tnl_dcache` | 4 ways, one load pipe | 33,897 | | -157.4 ps after global route (total -27,288.8 ps) | | missed (fifth attempt, global route only): at a 4 um macro halo and 30 % utilization global route passed with no overflow and the worst path ending in `load_rsp_o`. Detailed route was not started. The fourth attempt, on an earlier revision, stopped its detailed route after the first pass with 24,556 violations at 22 GB |
| `sq` | `tnl_sq` | SQ 12, one load pipe | 27,671 | 3,693.6 um2 | +10.9 / +36.1 ps | +161.3 / +6.1 ps | met |
| `lq_ctrl` | `tnl_lq_ctrl` | LQ 16, SQ 12, one load pipe | 26,600 | | | | not laid out under these budgets (machine time and memory) |
| `lq_addr` | `tnl_lq_addr` | LQ 16, one load pipe | 23,017 | 3,240.0 um2 | -5.4 / +31.6 ps | +133.7 / +4.4 ps | missed (first attempt): WC setup -5.4 ps (total -10.9 ps) on the port-to-port path `head_i` to `head_part_o`, 336 ps before placement and 495 ps after layout with the flow's port buffers |
| `sb` | `tnl_sb` | 8 entries, one load pipe, 4 ways | 37,312 | 5,443.1 um2 | -52.7 / +31.5 ps | +144.0 / +7.0 ps | missed (third attempt at 8 entries): WC setup -52.7 ps (total -154.5 ps) on the port-to-port path `drain_gnt_i` to `atomic_rsp_o`, the drain chain. The second attempt, on an earlier revision, missed by 131.2 ps on `head_q` to `drain_o` |
| `mshr` | `tnl_mshr` | 2 MSHRs, miss queue 2, LQ 16, one load pipe, 4 ways | 44,064 | | -16.8 ps after global route (total -157.7 ps) | | not finished (first attempt): global route passed with the worst path from `miss_req_i` into the miss queue. The kernel ended detailed route for lack of memory at 14.6 GB, in its first pass with 5,989 violations at 60 % |
| `mshr_queue` | `tnl_mshr_queue` | miss queue of 8, LQ 16, one load pipe | 6,460 | 869.1 um2 | +58.0 / +36.1 ps | +276.6 / +3.6 ps | met |
| `mshr_snoop` | `tnl_mshr_snoop` | snoop queue of 2 | 4,261 | 644.6 um2 | +111.0 / +47.1 ps | +190.7 / +2.4 ps | met |
| `mshr_victim` | `tnl_mshr_victim` | 32 victim entries | 6,366 | 1,035.4 um2 | +489.5 / +35.5 ps | +874.5 / +4.9 ps | met |
| `mshr_wake` | `tnl_mshr_wake` | 16 MSHRs | 5,940 | 823.8 um2 | +22.7 / +43.0 ps | +238.3 / +4.4 ps | met |

The cells are those of `make pnr-synth` or of the run itself. 10 of the 17
runs met. `lq_addr`, `dtlb` and `sb` missed WC setup, `dcache` and `mshr` did
not finish detailed route, and `lq_ctrl` and `mdp` have not been laid out
under these budgets. A detailed route of 23,000 to 44,000 cells took 7 to
22 GB of memory here, so at most two large runs fit beside each other on this
machine, and the kernel ended four of them when other jobs grew beside them.

`io` and `amo` ran under the table before its last solve. It gave their
ports the same times, or an input a later arrival than the final one does,
so their results hold under the final table.

## 6 Known issues

Each item below is a missing feature, a missed target or a failing test, with
its reason. Work may land with these, and a release may not.

- `make ci` misses its aims of 30 wall minutes on 8 cores and 150 CPU
  minutes. `bash .ci/run` on a clean clone of this revision's tests and RTL
  took 30.2 wall minutes and 179.5 CPU minutes with no layout beside it
  (test plan, section 2.2). The four-hart builds are the largest jobs, and
  mp_max and mp_min keep their coverage.
- `make pnr` under the boundary times is not clean. 10 of its 17 runs met.
  `dcache` left -157.4 ps after global route, and its detailed route, which
  needed 22 GB and stopped after its first pass with 24,556 violations on an
  earlier revision, has not finished here.
  `lq_addr` missed WC setup by 5.4 ps on the port-to-port path `head_i` to
  `head_part_o`, `dtlb` by 24.4 ps on the PMP chain and `sb` by 52.7 ps on
  the drain chain. `mshr` left -16.8 ps after global route, and the kernel
  ended its detailed route for lack of memory beside other work. `lq_ctrl`
  and `mdp` were not laid out under these budgets, because a detailed route
  of 23,000 to 44,000 cells took 7 to 22 GB here and the machine's 24 GB held
  one or two such runs beside other work.
- Two chains across units miss in layout. The PMP chain from `tnl_dtlb`
  through the store-address pipe into `tnl_lq_ctrl` kept 105 ps before
  placement, and the drain chain from `tnl_sb` through `tnl_dcache` back into
  `tnl_sb` and on to `tnl_amo` kept 34 ps. The flow's port buffers and the
  routed wires take more than that (-24.4 ps in `dtlb`, -52.7 ps in `sb`).
  The fix is a register on each chain, which changes the RTL and needs new
  synthesis, netlist checks, a new table and new layouts, and it has not been
  built. The SQ commit loop (143 ps) met in `sq` and `alloc`.
- The glue logic of `tnl_top` (the flush filter of the result ports, `drained`
  and the predictor's dispatch filter) is in no layout run. The sending times
  of the `tnl_mshr` sub-modules that are not laid out alone are assumed
  (200 ps), not measured.
- A line filled for a load can be chosen as a victim before its load has
  read it when the store buffer keeps all but one way of the set, and is then
  requested again (`top_sb_set_loads_all_lines`, a known failure, and a few
  lines in the other set-loads runs). The data stays correct.
- A store whose line is in the cache when it is allocated behind
  DCACHE_WAYS - 1 older entries of its set is not kept, and can lose the line
  to a miss and ask for it again. A kept line can also be taken by a granted
  request when every other way of its set is kept or reserved by requests
  without their grant and the store-buffer head does not hold its line. The
  set-loads runs saw no store line requested twice.
- The drain of DCACHE_WAYS to DCACHE_WAYS + 4 committed stores to lines of
  one set misses its target of L + 5 x N + 40 cycles (`top_sb_one_set`, a
  known failure, 8 and 12 lines up to 25 and 31 cycles over). The store
  buffer asks for at most DCACHE_WAYS - 1 lines of a set at a time, so that
  one way of the set stays free of keeps, and the further lines take one
  more L2 round trip each (interface specification, section 9). Asking for
  them ahead of the drain was built and met the target, but their lines had
  to be installed unkept whenever the head waited for its own grant, and
  loads of the set then evicted them (27 store lines requested twice in
  `top_sb_set_loads`).
- An AMO or SC whose walk opens the non-interruptible window shows no rise of
  `nonint_o` when it is performed, so the core model enters it from the first
  line data of its line that holds its write, or else at its result. At the
  top level the snoop that takes such a line is answered after the result
  (`top_walk_atomic_snoop`), so another agent's write between the op's write
  and its result is checked only by `core_check`.
- The interface specification, section 3.8, gives GrantAck no cycle bound.
  Its delay depends on WbAcks when the write-back buffer or the victim IDs
  are used up, and on the store-buffer drain when a set is all kept or
  reserved. The home checks only that every grant is acknowledged within
  3,000 cycles of its last beat, a testbench watchdog, and prints the
  longest delay.
- `top_store_walk_younger` reaches a younger miss in a lower walk slot as the
  window opens by steering the walker's answers to the block's present walk
  timing (4 to 11 windows per run). A change of that timing can leave the run
  with none, which fails it. The exemption for a kill or flush in the cycle
  nonint_o rises is reached only by the DTLB unit bench.
- The cover point `sb_refusal_taken` (a refusal of a younger store-buffer
  entry's MSHR while the MSHR intake holds an older entry's request of the
  line) is reached by no run. Its directed run `top_refusal_taken` is a known
  failure. Its early-grant-slot case puts ten held lines of the set ahead of
  the younger entry, which then has more than DCACHE_WAYS - 2 older entries
  of its set and does not ask, so the run fails waiting for its request. Its
  other cases pass their checks, and no round reaches the point, because the
  intake merges such a request into the refused MSHR in the cycle of the
  refusal and holds it afterwards. `sb_refusal_pair` is hit by
  `top_refusal_pair`.
- A refused GrantData in an early-grant slot is taken, and its `bus_error_o`
  pulse sent, only after its MSHR has chosen a way, although nothing is
  installed. The interface specification, section 3.9, gives the pulse no
  time bound.
- The core model enters an AMO whose line holds stores in doubt only at its
  result. Line data of that line leaving the block before the result would be
  reported as wrong. No run reaches this.
- The reference models hold a store in doubt when it committed before a
  `bus_error_o` pulse and the SQ free count does not yet show it gone, and
  settle it from a later load, line data or the end of the run. The store
  buffer writes such a store when it reaches the buffer after the pulse.
- MSHR, victim-table and WBB entry freeing is proved only to depth 21
  (`fv_free_mshr`, 2 MSHRs). Eventual freeing under a fair home
  (`fv_live_mshr`) and the freeing checks by k-induction
  (`fv_free_mshr_induct`) are in `make formal-long`, and neither closes. Two
  MSHR races are proved only from one fixed start (`fv_mshr_snoop_prefix`,
  depth 28), and `fv_sb_order`, `fv_free_sb`, `fv_lrsc_progress` and
  `fv_lrsc_lock` are bounded at the depths of the test plan, section 8.
- Training the store-set predictor on loads cancelled in S3 does not lower
  cancels or flushes in `top_storeset_mix`. Over seeds 1 to 9, second-half
  cancels came to 20 before the change and 23 after, and flushes to 7 and 7.
  The remaining cancels come from pairs already in one store set.
- `fv_lrsc` assumes that a held op never gets an error, and no top-level run
  gives a held LR read an error, so the cover point `held_lr_refused` stays at
  0. The lock release after such an error is shown only by the atomics unit
  testbench.
- `make mp-checker-bugs` was not run whole on this revision. Its last full
  run, on an earlier revision, missed b7, which was caught alone since.
- On the streaming miss kernel GrantAck to the next REQ of the same MSHR
  averages 6.1 cycles against the target of 3, and 5.3 cycles with every
  access at word 0. Free to allocation takes 5.1 cycles, mostly because the
  MSHR kept for ownership requests stays free while only loads wait.
- A store-buffer request for a line that is in the cache is looked up twice,
  once in the miss queue and once by its MSHR, which costs latency and
  coherence-port cycles on store hits that need ownership.
- A store-buffer entry asks again at once for a line it loses after its grant,
  but only once, so two harts writing the same lines can still drain one line
  per round trip.
- One planted fault is waived in `dv/mutants/mutants.tsv`, an extra RAM enable
  in the predictor. eqy proved 1,293 of its partitions equivalent and stopped
  at its 30-minute limit with the replica enables unproved.
- The CPU of unicorn 2.1.4 has no Zfh, so half-precision loads and stores are
  not traced.
- Snoops are handled one at a time by the MSHR snoop queue.
- A debug build with `COVERAGE_FLAGS=` in a fresh build folder fails to link,
  because the runtime is then built without the coverage object that every
  build links.
