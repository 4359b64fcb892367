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

The test command is `make ci`, which runs the targets below that are marked
CI as one pool of parallel make jobs and then prints the result of each. The
Verilator runtime is built first, and then one make per lane (proofs, lint and
elaboration, four-hart, top level, trace replay, units) runs its own builds,
runs and mutants, so that a run starts soon after its build. Every test
build carries the coverage instrumentation, so the coverage step after the
pool only merges and reports. A unit run at the sizes of one of the formal
property builds runs on that build. The mutant rows of one unit run share one
copy of `rtl/` and one build, in which each row is chosen at run time by
`+mutant=ID`, and the run must pass on that copy with no row chosen. A row
whose change does not widen to a whole operand builds alone, and so does
every row of a shared build that fails. `.ci/run` installs the packages it
needs and calls `make ci TIMES=1`, which keeps the wall and CPU seconds of
every job, lists the ten jobs with the most CPU time and their sum, and then
prints the wall and CPU minutes of the whole `make ci`. A job time or a total
that cannot be read fails the run.

| Target | What it runs |
|---|---|
| `make lint` (CI) | Verilator `-Wall` and slang on the default, layout (`make pnr`), smallest, largest and non-power-of-two builds, waivers with reasons in `rtl/lint.vlt` |
| `make test` (CI) | Unit testbenches at the ends of their ranges, the top-level tests on the default, smallest, largest and non-power-of-two builds, the four-hart runs with the RVWMO checker and the litmus tests of `dv/tests/cases/litmus`, and trace replay, all with assertions on and Verilator line and user coverage, each run writing its own data file. Prints the trace replay totals, the litmus outcome table and `N passed, N failed` |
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
| `make pnr` | OpenROAD flow layout of every unit of the layout build, each its own design, then `syn/pnr_report.py` (outside CI); `make pnr-unit PNR_RUN=dtlb` one unit alone, `make pnr-synth PNR_RUN=sq` its synthesis alone with cells per sub-module |
| `make gate-test` | One random top-level run with the reference model on the layout build's netlist, with the ASAP7 cell models (outside CI) |
| `make gate-reset` | The same netlist in Icarus from unknown state: every control output known after reset (outside CI) |
| `make gate-cells` | The flip-flop models of the Verilator netlist runs against an expected shift, and the flow's models beside them (outside CI) |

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
| Streaming miss kernel, L2 at 40 cycles | at least 0.3 line fills per cycle | 0.311 line fills per cycle (0.315 before the miss-queue head was chosen a cycle ahead of its allocation) | `make test` (`top_tput_miss`) |
| MSHR reuse on the streaming miss kernel, GrantAck to the next REQ of the same MSHR | at most 3 cycles on average | 7.1 cycles (missed): free to allocation 5.9, allocation to REQ 1.3 for load lines and 2.7 for store lines | `make test` (`top_tput_miss`) |
| Dense streaming kernel (8-byte accesses to every word), L2 at 40 cycles | none (bound in the architecture specification) | 0.139 line fills per cycle | `make test` (`top_tput_dense`) |
| The MSHRs alone on a streaming miss pattern, L2 at 40 cycles | | 0.326 line fills per cycle | `make test` (`mshr_stream`) |
| `tnl_mshr` alone at the layout sizes (16 MSHRs, 4 ways, one load pipe) | | 116,221 cells (166,294 before each MSHR's tag row was cut to the cache's ways), and 44,107 at 2 MSHRs with a miss queue of 2; the three largest parts per MSHR are in the architecture specification, section 12.2 | `make pnr-synth PNR_RUN=mshr` |
| `tnl_sb` alone at its default 16 entries, one load pipe | | 68,254 cells (100,563 before the data write, the head read and the forwarding read were narrowed); the three largest parts per entry are in the architecture specification, section 12.3 | `make pnr-synth PNR_RUN=sb16` |
| `tnl_lq` alone at the layout sizes (LQ 16, SQ 12, one load pipe) | below 40,000 cells for each module laid out | 49,004 cells in two halves laid out apart, `tnl_lq_ctrl` 26,120 and `tnl_lq_addr` 22,884 (50,679 in one module before the split); the three largest parts per entry are in the architecture specification, section 5.1 | `make synth-unit UNIT=tnl_lq UNIT_PARAMS="LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1"` |
| Ordering flush requests on the aliasing store-set mix | none | 5.3 per 1,000 committed loads (8 requests), none naming a load without data; 56.7 (85 requests, 74 of them naming a load that had written back no data) before the search saw the end of the pass | `make test` (`top_storeset_mix`) |
| Snoops retried on the store-buffer drain lock, a fill beat in the head's first drain cycle and a snoop of its line swept around it | | 11 in 402 rounds, with the head split by a fill beat in 105 of them; every snoop response held none or all of the head's stores | `make test` (`top_sb_lock_snoop`) |
| Drain of 12 committed stores to lines not in the cache, one line and set each, L2 at 40 cycles | ownership requests outstanding together, drain within the interface specification's bound (section 9) | 12 requests outstanding together and a drain of 88 cycles (bound 104) from an idle block, 12 and 88 cycles (bound 144) with 15 MSHRs held by load misses, and every line that another hart took behind a held head asked for again before the head's grant, then drained in 26 cycles | `make test` (`top_sb_parallel`) |
| RVWMO axiom checker over four harts, random runs on the default, smallest and largest builds, and shared counters by AMO and by LR/SC | no violation | no violation, with grant refusals at 5 per mille in the random runs and 20 in `mp_random_grant_error` (80 refused, 47 stores dropped); counters reach 100 of 100 | `make test` (`mp_random*`, `mp_counter_*`) |
| Litmus tests, four harts, random latencies and line placement | no forbidden outcome | none seen in 41 tests of 30 instances each and a 2+2W run of 48; relaxed outcomes seen in 2+2W, MP, R and SB | `make test` (`mp_litmus_*`) |
| Trace replay against the instruction-set simulator, with AMO, LR, SC and FENCE | no mismatch | no mismatch in 18 runs of 9 programs (29,664 loads and 362 atomics compared) | `make test` (`trace_*`) |
| Deliberate test bugs against the four-hart runs | every row caught | 12 of 15 caught in the last full run (an earlier revision), 2 with no effect (each with its reason in the test plan, section 6.6) and 1 missed (b7); b7 now runs `mp_amo_owned_snoop` and was caught on this revision (an AMO atomicity violation) when its row was run alone, and the full target was not run again | `make mp-checker-bugs` |
| Line and branch coverage of `rtl/` per unit, over every run of `make test` (Verilator counts only procedural code, 2,020 lines, and no continuous assignment) | 90 % of lines and of branches in each unit | 100 % of lines in every unit and 99.3 % of branches overall, the lowest unit at 97.4 % (lq) | `make coverage` |
| Toggle coverage of the control state (valid bits, states, pointers), rise and fall of each bit in the top-level, four-hart and trace replay runs, with the list of untoggled bits (test plan, section 9.4) | none set | 96.2 % of 8,030 edges; tnl_dtlb 84.9 % and tnl_mshr 61.4 %, every other unit 100 % | `make coverage` |
| Cover points of the test plan (sections 4.1, 4.2 and 9.3: every state of every state machine, every LQ wait reason and replay cause, every L2 message type with and without error) | every point hit | 117 hit and 1 missed (`held_lr_refused`, which no top-level run can reach, in the known-misses list with its reason) | `make coverage` |
| SymbiYosys proofs at LQ 4, SQ 4, one load pipe, the MSHR snoop races at 2 MSHRs and 2 sets, and store-buffer freeing at SB 2 (test plan, section 8) | every proof passes | 20 of 20 pass. 19 passed in a `make ci` run of a revision that differed from this one only in `tnl_mshr_coh` (a candidate register since taken out) and in the SB unit testbench, on a loaded machine (the longest `fv_lrsc_block` at 1,771 s of wall time, `fv_free_sb` at 359 s); the 20th, `fv_mshr_snoop_cover`, did not reach its covers on that revision and passed on this one (`make build/formal/fv_mshr_snoop_cover.result`, 212 s). The load order jobs run plain `opt_dff`, because `opt_dff -sat` stopped with a Yosys abort at random on the split load queue. 6 proofs are unbounded (the entry proofs `fv_free` and `fv_free_sq` among them), 6 bounded at their stated depth and 8 are cover runs | `make formal` |
| L1-L2 message model with split acknowledgment channels, 3 caches, 1 line | no error | 120,836 states, no error | `make model` |
| Load, store-buffer and snoop pipeline model | no error | 166,032 states, no error | `make model` |
| Planted faults caught (deliberate test bugs of `dv/mutants/mutants.tsv`) | every row, at most 2 waived | 38 of 39 caught, 1 waived with its reason | `make mutants` |

`make synth` and `make synth-small` synthesize with the OpenROAD flow and time
the netlist before placement at the slow and fast corners (`syn/timing.tcl`,
ideal clocks, no wires). Hold is not judged before clock-tree synthesis.

The default build was last synthesized on the revision that added the
register on the translation inputs (architecture specification, section 10),
and the layout build on the revision before it, which has the same units
apart from that register. Neither run has the store-buffer changes for
refused grants and for snoops that wait on the drain lock, which came later.
`tnl_sb` with them was timed alone at its default sizes (`make synth-unit
UNIT=tnl_sb`, 81,492 cells) and meets every group at the slow
corner, in to out by 83.4 ps, in to register by 730.5 ps, register to out by
756.7 ps and register to register by 1,389.5 ps. The worst setup slack per
path group of the two builds is listed below.

| Path group | Default build, WC | Default build, BC | Layout build, WC | Layout build, BC |
|---|---|---|---|---|
| in to register | +122.1 ps | +948.3 ps | +273.3 ps | +1,019.6 ps |
| register to register | +118.9 ps | +1,353.9 ps | +229.5 ps | +1,391.1 ps |
| register to out | +776.9 ps | +1,262.0 ps | +877.4 ps | +1,310.1 ps |
| in to out | +336.5 ps | +654.8 ps | +404.3 ps | +687.4 ps |

Both builds meet setup at 400 MHz at both corners before placement. The
worst register-to-register and in-to-register endpoint of both is the release
register of the MSHR wake-up logic (`tnl_mshr_wake`). The cells per unit are
listed below.

| Unit | Default build | Layout build |
|---|---|---|
| `tnl_lq` (both halves) | 228,041 | 48,674 |
| `tnl_mshr` (with the WBB) | 139,712 | 115,547 |
| `tnl_sq` | 125,930 | 28,034 |
| `tnl_sb` | 79,421 | 68,519 |
| `tnl_dcache` | 74,719 | 33,910 |
| `tnl_dtlb` | 53,460 | 43,345 |
| `tnl_mdp` | 35,699 | 26,998 |
| `tnl_alloc` | 26,070 | 7,984 |
| `tnl_pipe`, three or two instances | 22,390 | 15,063 |
| `tnl_amo` | 7,281 | 7,253 |
| `tnl_io` | 2,043 | 2,057 |
| `tnl_top` own logic | 2,991 | 140 |
| Total | 797,757 | 397,524 |

The `tnl_top` logic of the default build holds the translation input
register (1,404 flip-flops).

The runs before, on older revisions, are kept below for the history of the
MSHR path. Both builds were synthesized on the revision with the area
changes of `tnl_sb`, `tnl_mshr` and `tnl_lq` and the miss queue's age
compares ahead of the intake, before the queue head was chosen a cycle ahead
of its allocation. The default build came to 787,453 cells and failed
register to register by 376.3 ps and in to register by 34.6 ps, and the
layout build came to 397,976 cells and failed register to register by
148.0 ps. Every failing endpoint of both builds was inside `tnl_mshr`. The ten worst
register-to-register paths of the default build start at the MSHR entry table
(`tnl_mshr_entry`) and run through the count of free MSHRs, the head choice
of the miss queue and the intake's allocation loop into the entries of the
miss queue (`tnl_mshr_queue`, -376.3 ps to -364.8 ps). The ten worst in to
register start at `pmp_cfg_i` and run through the load pipe's permission
check and its miss request into the same queue entries (-34.6 ps to
-23.1 ps). In the layout build the worst path has the same start and ends in
the release register of the wake-up logic (`tnl_mshr_wake`, -148.0 ps), and
the next nine end in the entry table (-77.5 ps to -70.1 ps). No failing path
starts or ends in another unit.

The run before the area changes gave 859,755 cells (default) and 472,244
(layout), with register to register at -789.7 ps and -96.0 ps on the same
MSHR path.

Two fixes of the failing MSHR path were tried, each timed with `make
synth-unit UNIT=tnl_mshr UNIT_PARAMS="LOAD_PIPES 1 DCACHE_WAYS 4"` at the
layout sizes. A free count registered from the next state of the entries took
the count off the path, but the next state of the valid bits waits on the
coherence-port arbiter, so the path into the new register failed by 290.0 ps,
and the change was taken back. The miss queue now compares the age of each
request with the oldest load of every entry, and with the other requests,
ahead of the intake's choice, which only selects among the results.
With that change `tnl_mshr` alone at the default sizes fails register to
register by 232.0 ps (`make synth-unit UNIT=tnl_mshr`), against 789.7 ps in
the default build before it, and at the layout sizes by 135.8 ps (`make
synth-unit` as above). The failing path has the
same start, the free count, head choice and intake, and now ends after the
intake's allocation in the release register of the wake-up logic
(`tnl_mshr_wake`), so the queue's entry write was not the only long end.

The queue head is now chosen one cycle ahead of its allocation, from
registered state, and the intake of the choice cycle keeps one free MSHR for
it. The free count became a thermometer code that the intake shifts per
allocation, and the victim check of a coherence response compares indices
ahead of the response's ID (architecture specification, sections 6.3 and 10).
`tnl_mshr` alone now meets setup register to register with 65.9 ps to spare
at the default sizes (`make synth-unit UNIT=tnl_mshr`) and 153.8 ps at
the layout sizes (`make synth-unit UNIT=tnl_mshr UNIT_PARAMS="LOAD_PIPES 1
DCACHE_WAYS 4"`), where every path group meets setup. At the default sizes
it still fails in to out by 103.5 ps, in to register by 4.2 ps and register
to out by 26.4 ps under the 30 % port budgets, on paths from `l2_ack_in_i` (a WbAck through the intake's victim
check) and `miss_req_i`, and on the miss response. The head's allocation a
cycle after its choice costs one cycle of MSHR reuse, and `top_tput_miss`
went from 0.315 to 0.311 line fills per cycle.

The default build was synthesized again with this change (`make synth`).
It came to 789,426 cells (`tnl_mshr` 139,419), and its worst setup slack at
the slow corner is +96.2 ps register to register, -30.2 ps in to register,
+276.3 ps in to out and +748.0 ps register to out, with every group met at
the fast corner. The failing group has one failing endpoint (the next of
its ten worst has +47.8 ps), on the path from `pmp_cfg_i` through the PMP check of `tnl_dtlb`,
the load pipe's result stage and its miss request, the MSHR intake and the
miss queue into the release register of `tnl_mshr_wake`. The register on
the translation inputs took that path off the port, and the figures at the
top of this section are of the build with it.

The earlier unit fixes, each measured with `make synth-unit` on the unit alone
with 30 % of the period on each of its ports, are listed below.

| Unit | Path | Before | After |
|---|---|---|---|
| `tnl_lq` | flush through the oldest-entry searches (each search now checks only its winner against the flush) | -251.9 ps | -17.8 ps (a flush term of the urgent replay path, since taken out of the logic) |
| `tnl_dcache` | one gate per mask byte driving the write mask of every way (now one gate per way) | -52.6 ps | +707.7 ps |
| `tnl_mshr` | SNP input through the coherence-port arbiter (now compared with the chosen install only) | -91.1 ps | +30.8 ps (in to register), register to register +108.9 ps |

### Layout

`make pnr` takes every unit that `tnl_top` instantiates through the stock
OpenROAD flow as its own design, from `syn/config.mk` and
`syn/constraint.sdc`. The unit's name and sizes are make variables
(`PNR_UNIT_<run>` and `PNR_PARAMS_<run>` in `syn/syn.mk`), and the flow folders
go to `PNR_HOME` (`build/pnr` by default). The sizes are those of the layout
build (LQ 16, SQ 12, one load pipe, 16 KiB in 4 ways), and the load pipe and
the store-address pipe are two runs of `tnl_pipe`. The flow's macro placer
places the 32 data register files and 2 tag RAMs of `tnl_dcache` with a halo
of 2 um on each side (`MACRO_PLACE_HALO`). At the end of each run,
`syn/corners.tcl` writes the worst and total negative setup and hold slack at
WC and BC, the cells, their area and the unrouted nets, and
`syn/pnr_report.py` prints them per unit with the router's violation count.
The script fails when a run, a report or a figure is missing, when a line does
not parse, and when a unit misses.

Every port of a unit carries 30 % of the period as its maximum delay and 2 %
as its minimum, counted from the clock at a register of the unit. The
register stands for the one at the other end of the path in the neighbouring
unit, on the same balanced tree. Delays counted from the ideal clock at the
port failed hold on every input after clock-tree synthesis, because the
registers see the tree's insertion delay and the port does not. A trial on
`tnl_io` left 533 input endpoints up to 139 ps short of hold, and the flow gave
up after 694 hold buffers.

Hold is repaired after clock-tree synthesis and again after global route, on
estimated parasitics, and the flow does not repair it after detailed route.
The clock carries 50 ps of setup uncertainty and 20 ps of hold uncertainty
(`syn/constraint.sdc`), because jitter does not count between a launch and a
capture on the same edge and the skew after clock-tree synthesis is in the
propagated clocks, and every repair leaves 5 ps beyond that
(`HOLD_SLACK_MARGIN` in `syn/config.mk`). The earlier setting, 50 ps of
uncertainty on hold as well and a repair margin of 20 ps, put nearly every
path from an input straight into a register short of hold, because such a
path starts 50 ps after the clock (the 2 % minimum delay). The repair then
stopped at the flow's limit of 20 % added buffers with error RSZ-0060:
`tnl_amo` with 1,796 buffers at +12.2 ps of its 20 ps target, and the
store-address `tnl_pipe` with 1,621 buffers and -5.9 ps still short on 992
endpoints. With the present setting the clock-tree repair of `tnl_amo` found
no hold violation. Every run in the table below that reached the end of the
flow used the present setting.

The units and their state are listed below. The cells are those after
synthesis, from the run's `synth_stat.txt`, and the figures after layout are
those of `syn/pnr_report.py` (`make pnr-unit PNR_RUN=<run>`, then `make
pnr-report`). Each run that reached the end of the flow was made on RTL that
is the same as this revision's for its unit. The stages that the other runs
reached are given with the revision they ran on. The runs shared the machine
with a whole-design synthesis, a netlist build and the simulation builds, so
their steps ran at a fraction of a core, and wall times are not a guide.

| Run | Unit | Sizes | Cells | Area after layout | WC setup / hold | BC setup / hold | Result |
|---|---|---|---|---|---|---|---|
| `io` | `tnl_io` | none | 2,291 (2,821 after layout) | 373.5 um2 | +872.4 / +19.1 ps | +1,281.6 / +16.5 ps | met |
| `amo` | `tnl_amo` | LRSC window 64 | 7,063 (7,593) | 997.1 um2 | +541.7 / +17.0 ps | +907.1 / +15.6 ps | met |
| `alloc` | `tnl_alloc` | LQ 16, SQ 12 | 8,187 (8,856) | 1,120.0 um2 | +322.6 / +8.7 ps | +666.2 / +14.3 ps | met |
| `pipe` | `tnl_pipe` | load pipe 0 | 7,437 (7,379) | 1,068.1 um2 | +460.5 / +10.8 ps | +720.3 / +5.1 ps | met |
| `sta_pipe` | `tnl_pipe` | store-address pipe | 7,221 (6,058) | 872.3 um2 | +440.7 / +11.0 ps | +716.9 / +2.0 ps | met |
| `mshr_snoop` | `tnl_mshr_snoop` | snoop queue of 2 | 4,261 (5,439) | 644.8 um2 | +695.7 / +32.4 ps | +833.1 / +22.1 ps | met |
| `mshr_wake` | `tnl_mshr_wake` | 16 MSHRs | 5,842 (7,258) | 784.8 um2 | +42.6 / +29.4 ps | +515.4 / +6.5 ps | met |
| `mshr_queue` | `tnl_mshr_queue` | miss queue of 8, LQ 16, one load pipe | 6,460 (6,955) | 865.5 um2 | +206.9 / +27.5 ps | +615.4 / +25.9 ps | met |
| `mshr_victim` | `tnl_mshr_victim` | 32 victim entries | 6,366 (7,126) | 1,035.2 um2 | +1,000.9 / +35.6 ps | +1,375.9 / +17.7 ps | met |
| `mshr_entry` | `tnl_mshr_entry` | 16 MSHRs, one load pipe | 15,280 | | +115.9 ps after global route | | not finished: detailed route killed for memory in its third pass (8,056 and 1,779 violations after the first two), first attempt on this revision |
| `mshr_intake` | `tnl_mshr_intake` | 16 MSHRs, one load pipe | 8,767 | | -175.7 ps after global route | | missed: setup after global route at -175.7 ps (total -2,388.8 ps) from `miss_req_i` to `miss_rsp_o`, a path from port to port that has 40 % of the period here and a whole cycle inside `tnl_mshr`; detailed route was killed for memory at 23:08 and not repeated |
| `lq_addr` | `tnl_lq_addr` | LQ 16, one load pipe | 22,905 | | +344.9 ps after global route, no hold violation | | not finished: detailed route stopped after its third pass (8,153, 1,700 and 1,381 violations; 1 h 50 min at 3 threads, 8.4 GB), second attempt |
| `lq_ctrl` | `tnl_lq_ctrl` | LQ 16, SQ 12, one load pipe | 26,120 (`make synth-unit` of `tnl_lq`) | | | | not started |
| `mdp` | `tnl_mdp` | LQ 16, SQ 12 | 25,130 | | | | placement on an older revision, stopped |
| `sq` | `tnl_sq` | SQ 12, one load pipe | 27,671 | | | | synthesis only (older revision) |
| `dtlb` | `tnl_dtlb` | 32 entries (reduced), 2 ports | | | | | synthesis on an older revision, stopped |
| `dcache` | `tnl_dcache` | 4 ways, one load pipe | 34,115 | | | | placement with the macros and their halo on an older revision, stopped |
| `sb` | `tnl_sb` | 9 entries (reduced), one load pipe | 38,884 (before the refused-grant change) | | -41.5 ps in the clock-tree repair | | clock-tree synthesis on an older revision, stopped |
| `mshr_coh` | `tnl_mshr_coh` | 16 MSHRs, 4 ways | 24,722 | | -271.8 ps after the clock tree | | clock-tree synthesis on an older revision, stopped |
| `mshr_l2` | `tnl_mshr_l2` | 16 MSHRs, one load pipe | 25,313 (in the layout build) | | | | not started |
| `mshr_wbb` | `tnl_wbb` | 4 lines | 14,625 (in the layout build) | | | | not started |

`tnl_dtlb` came to 43,214 cells at its default 48 entries, so it is laid out
at 32 entries, inside the range of 16 to 64.

`tnl_mshr` came to 116,221 cells
at 16 MSHRs and still to 44,107 at the smallest sizes of its range (2 MSHRs
and a miss queue of 2), because its write-back buffer, early-grant slots and
snoop response register hold line data that does not shrink with the MSHRs
(architecture specification, section 12.2). It is therefore laid out as its
nine sub-modules at the layout build's sizes, each below 40,000 cells, and
the `mshr` run is kept for `make pnr-synth`. The logic of `tnl_mshr` between
its sub-modules (3,349 cells) is not laid out. A sub-module's ports carry the
same 30 % budgets as a unit's, so a path between sub-modules, which has a
whole cycle inside `tnl_mshr`, gets 70 % of it at a register and 40 % from
port to port. The floorplan of
`mshr_coh` left 17 endpoints short of setup, the worst by -156.5 ps (-192.9 ps
before its repair), on the path from the entry table through the
coherence-port arbiter to `victim_reserve_o`, which inside `tnl_mshr` ends at registers of the
write-back buffer and the victim table. The 3,399 ports of `mshr_coh` took
3,399 of the 3,624 pin slots of its die at 40 % utilization. Before
placement the worst path of `tnl_mshr_coh` alone runs from `queue_line_i`
through the line compares of the entries, the install choice and the
round-robin arbiter to `victim_reserve_o` (-192.9 ps in to out, `make
synth-unit UNIT=tnl_mshr_coh UNIT_PARAMS="MSHR_ENTRIES 16 DCACHE_WAYS 4"`).

Pins are placed two tracks apart on M4 and M5, which gives about 10 slots per
um of die perimeter. Four sub-modules have more port bits than their die has
slots at 40 % utilization, and `tnl_mshr_snoop` stopped in pin placement there
(2,081 port bits against 1,552 slots). `syn/config.mk` therefore sets a lower
utilization for each of the four, which sizes the die for its ports with
about a tenth of the slots spare. The table below lists them. Slots at 40 %
other than those of `tnl_mshr_snoop` are estimated from the cell area after
synthesis.

| Sub-module | Port bits | Slots at 40 % | Utilization | Slots placed |
|---|---|---|---|---|
| `tnl_mshr_snoop` | 2,081 | 1,552 | 17 % | 2,368 |
| `tnl_mshr_wake` | 2,223 | about 1,780 | 20 % | 2,420 |
| `tnl_mshr_intake` | 4,194 | about 2,210 | 9 % | 4,788 |
| `tnl_mshr_l2` | 5,543 | about 3,690 | 14 % | not run |

With the earlier hold setting, the hold repair of `tnl_mshr_snoop` stopped at
the flow's limit of added buffers (1,220, worst hold +5.9 ps) on 631
endpoints, most of them bits of the line data register behind the snoop data
inputs, and that of `tnl_mshr_victim` at 1,791 buffers with the worst still
at -1.5 ps. With the present setting `tnl_mshr_snoop` ran to the end of the
flow without reaching the limit.

`tnl_lq` came to 50,679 cells at LQ 16, the smallest size of its
range, so it is built as two halves that are laid out as runs of their own,
`tnl_lq_ctrl` (entry state, replay, wake-up, head ops and prediction) and
`tnl_lq_addr` (the recorded address parts and both address searches), and
`tnl_lq` only wires them together (architecture specification, section 5.1).
Its former sub-modules cannot be laid out one by one, because their ports are
too many for their area. A trial run of `tnl_lq_head` alone at LQ 16 stopped in
pin placement, with 3,441 port bits against 1,540 pin positions on the 154 um
perimeter that its 6,348 cells give at 40 % utilization. The halves have 2,147 (`tnl_lq_ctrl`) and 1,082 (`tnl_lq_addr`) port bits.
The run `lq` of `tnl_lq` whole is kept for `make pnr-synth` only.

`tnl_sb` came to 68,254 cells at its 16 entries, the size that the requirements fix (architecture
specification, section 12.3). It came to 38,884 cells at 9 entries and 43,179
at 10 (`make pnr-synth PNR_RUN=sb` with `PNR_PARAMS_sb` set to each size), so
it is laid out at 9 entries, the largest size below 40,000 cells. The unit
test `sb_9_1` runs that size.

### Netlist checks

`make gate-test` runs the top-level random test (`+test=random`, 400 ops, seed
1) on the layout build's netlist (`GATE_NETLIST`, by default the one of `make
synth-small`), with the ASAP7 cell models of the flow and the macro models of
`dv/macros`. The reference model compares every load result, and the
testbench runs its final checks and its assertions as in `make test`.
`dv/gate/tnl_top_gate.sv` puts the netlist under the `tnl_top` name with the
testbench's parameters and stops when they are not the layout build's. The
testbench samples no MSHR internals on the netlist (`TNL_GATE_NETLIST`), so
the MSHR reuse split it prints stays empty there. `GATE_MODULE=tnl_io` lets
a netlist of one unit alone stand in for its RTL instead.

The flip-flops of the flow's models are UDP tables behind zero-delay timing
checks. In Verilator 5.052 a `DFFASRHQNx1` of these models takes the value
that the flop ahead of it took on the same clock edge, so a pipeline loses a
stage wherever it passes through a flop with asynchronous reset. Every
Verilator netlist build therefore takes its flip-flops from
`dv/gate/asap7_seq.sv`, which keeps the function of each cell (the
asynchronous `SETN` of `DFFASRHQNx1` wins over `RESETN`, as in the flow's
model) and updates with nonblocking assignments. A sequential cell that is not
in that file stops the build. `make gate-cells` runs a shift register of every
cell of the file against the expected shift (`dv/gate/tb_gate_cells.sv`), and
runs the flow's models in the same testbench, whose result is printed only.
Icarus (`make gate-reset`) keeps the flow's models. The check gave the
results below.

| Command | Models | Result |
|---|---|---|
| `make gate-cells` | `dv/gate/asap7_seq.sv` | passes, 200 cycles on each edge |
| `make gate-cells` | flow | fails with 102 errors, and the ten it prints are all at the `DFFASRHQNx1` stage, which takes the value its predecessor took on the same edge |

`GATE_UNITS` puts units of the whole netlist in place of their RTL in an
otherwise RTL build (`make gate-test GATE_UNITS="tnl_dtlb tnl_sq"`), for
finding the unit at fault. `dv/gate/unit_netlist.py` writes the netlist of
each unit, with the modules below it, and a wrapper under the RTL name with
the RTL ports and parameters. The load and store-address pipes keep their
netlists apart and are told apart by `IS_STORE`. With
`GATE_UNIT_FLAGS=--monitor` the wrapper prints every port of the unit in each
cycle, and with `GATE_UNIT_FLAGS="--monitor --rtl-copy"` the same wrapper
holds the RTL instead, so the two logs can be compared line by line.

One Verilator run of the whole netlist does not fit beside the other jobs of
the machine. On the netlist of 472,244 cells it held 5.0 GB after one minute,
in its first passes, and a run of one unit's netlist (8,311 cells, 0.25 GB) scales
to about 11 GB. `dv/gate/split_netlist.py` therefore writes every module of
the netlist to its own file, and every module with 10,000 or more cells of
its own (`GATE_BLOCK_CELLS`) is Verilated and compiled alone into a library
(`--lib-create`), which the top-level build links. At most `GATE_JOBS`
(default 2) of these builds run at once, each compiles its C++ at `-O0` in
one job, and no coverage is collected. A library is rebuilt only when its
module text or `dv/gate/asap7_seq.sv` changes. A flop chain that crosses two
libraries and a combinational path through one of them into a top-level flop
shifted correctly with these models in a small Verilator check made by hand.

`make gate-reset` starts the same netlist in Icarus from unknown state, holds
reset for 8 cycles with the core, walker and L2 idle, and checks every valid,
ready and request output of `tnl_top` (and the free counts) for X or Z in each
of the 200 cycles after it (`dv/gate/tb_gate_reset.sv`). The same run without
reset must report unknown outputs, or the target fails, because the check
would then be unable to fail.

On the netlist of `make synth-small` of the revision before the translation
input register (397,524 cells, 45,714 flops, of which 22,773 are
`DFFASRHQNx1`), whose units other than `tnl_top`'s own logic and `tnl_sb`
are those of this revision, the checks gave the results below. Wall times and
peak memory are those printed by the targets (`/usr/bin/time`), peak memory
being that of the largest single process, on the shared machine at a load of
about 13 on 8 cores.

| Command | Result | Wall time | Peak memory |
|---|---|---|---|
| `make gate-test GATE_JOBS=1 GATE_NETLIST=<netlist>` | passes: 5,017 cycles, 831 ops dispatched, 197 loads checked against the reference model, 562 L2 requests with 4 grant errors, 111 snoops, 63 walks, every final check of the testbench | 1.1 to 21.4 min per library (13 libraries), 7.4 min for the top level, 54 s for the run | 1.8 GB (library of `tnl_dtlb`), 1.9 GB (top level) |
| `make gate-reset GATE_NETLIST=<netlist>` | every control output known in each of the 200 cycles after reset, and 3,417 unknown control outputs without reset | 14.3 min build, 7.9 and 6.9 min runs | 4.5 GB (Icarus build) |

The libraries were built over several starts, because the memory guard of
the machine stopped some of them beside the layout runs, and a library is
kept once it is built. The earlier netlist (397,976 cells, the revision
before the miss-queue head change) failed `make gate-test` with the flow's
flip-flop models: the first load (8 bytes at virtual address 0x40010845)
completed at cycle 43 with an exception of cause 0 and tval 0, where the
reference model expects none. Every flop with an asynchronous reset of that
netlist is a `DFFASRHQNx1` (22,731 of 45,672), the cell that loses a stage
with the flow's models in `make gate-cells`, and the same random run passed
on the RTL with only `tnl_io` as a netlist. That netlist was not run again
with the models of `dv/gate/asap7_seq.sv`.

## Known issues

Each line is a missing feature, a missed target or a failing test, with its
reason. Work may land with these; a release may not.

- The whole default build has not been synthesized with the candidate
  register of the MSHR coherence port or the store-buffer change for refused
  grants. It meets setup at both corners before placement on the revision
  before them (`make synth`, +118.9 ps register to register, +122.1 ps in to
  register), and each of the two units meets every group alone (`make
  synth-unit`). At its default sizes `tnl_mshr` alone still misses in to out
  by 103.5 ps, in to register by 4.2 ps and register to out by 26.4 ps under
  the unit's 30 % port budgets (`make synth-unit UNIT=tnl_mshr`), which the
  whole build does not see.
- A walk outstanding when `satp_i` changes keeps the ASID of its allocation
  while the walker reads the new root, so an ASID switch without
  `sfence.vma` can leave a DTLB entry that pairs the old ASID with a
  translation of the new page table. The interface specification does not
  require the core to wait for walks of removed ops before such a change.
- No unit has been timed at the largest sizes of its range with `make
  synth-unit` except `tnl_dcache`, because the machine's memory was taken by
  the two whole-design runs and the layout runs.
- `make pnr` has taken nine of its 21 runs to the end of the flow, each meeting
  setup and hold at both corners with no unrouted net and no router
  violation (see Layout): `io`, `amo`, `alloc`, `pipe`, `sta_pipe`,
  `mshr_snoop`, `mshr_wake`, `mshr_queue` and `mshr_victim`. The other runs are missed, with the best figure of
  each in the Layout table. `mshr_intake` fails setup after global route by
  175.7 ps on a path from `miss_req_i` to `miss_rsp_o` that has a whole cycle
  inside `tnl_mshr` but 40 % of it at the sub-module's ports. `lq_addr` met
  setup and hold after global route and did not finish detailed route in
  1 h 50 min over its second attempt, and `mshr_entry` met setup after
  global route (+115.9 ps) before its detailed route was killed for memory.
  `lq_ctrl`, `mdp`, `sq`, `dtlb`,
  `dcache`, `sb`, `mshr_coh`, `mshr_l2` and `mshr_wbb`, each between 14,600
  and 38,900 cells, were not laid out on this revision, because a run of
  that size takes several hours on this machine beside the other work
  (first attempts on older revisions stopped in synthesis, placement or
  clock-tree synthesis). `mshr_coh` misses setup at its sub-module ports
  (-192.9 ps from port to port before placement, `make synth-unit
  UNIT=tnl_mshr_coh UNIT_PARAMS="MSHR_ENTRIES 16 DCACHE_WAYS 4"`) on the path
  from `queue_line_i` through the coherence-port choice to
  `victim_reserve_o` and `take_o`, which inside `tnl_mshr` has a whole cycle.
  A candidate register that chose the coherence operation a cycle ahead
  removed the miss (+284.4 ps) but made `top_atomic_kill` fail (no kill met
  the non-interruptible window of an atomic), and on that revision
  `mp_max_random` found a load that read one byte of another hart's store
  and the older value of the byte beside it (an RVWMO cycle), so it was
  taken out. Without it both runs pass. The 3,349 cells of `tnl_mshr` between its
  sub-modules and the translation input register of `tnl_top` are not laid
  out.
- `make gate-test` and `make gate-reset` ran on the netlist of the revision
  before the translation input register and the store-buffer changes, not on
  this revision's. The Verilator netlist runs take their flip-flops from
  `dv/gate/asap7_seq.sv` in place of the flow's models, which race in
  Verilator (`make gate-cells`). The RAM models
  of `dv/macros` start with random contents, so `make gate-reset` starts only
  the registers from unknown state.
- `make ci` misses its aims of half an hour on 8 cores and 150 CPU minutes.
  `bash .ci/run` on a clean clone of a revision close to this one took 99.9
  wall minutes and 318.6 CPU minutes, on a machine that also ran three
  layout runs, a whole-design synthesis and a netlist build (earlier
  revisions took 50.9 and 312.6 on a loaded machine, 35.2 and 259.4 on a
  nearly idle one). The four-hart builds with coverage are the longest jobs
  (`mp_max` 2,681 CPU s, `mp` 1,714 s, `mp_min` 851 s), then the largest
  trace and top-level builds (841 s and 837 s). Unit runs use the property
  build of their sizes, and the mutant rows of one run share one build.
  Hierarchical Verilation of one hart, which would compile the four
  identical `tnl_top` instances once, is refused by Verilator 5.052 because
  the class packages of the testbench hold `#` delays, and dropping
  `--coverage-per-instance` would merge the per-bit toggle points. The
  four-hart runs alone hit one branch in the run data of the earlier revision
  (`make coverage-unique UNIQUE=^mp_`, in `tnl_mshr_queue`), so their
  coverage was kept. A 2-core machine would come
  near CI's two hours.
- Two proofs are bounded short of what their property needs. `fv_ll_snoop`
  (depth 16) holds the first wrap of the LQ head and of the ROB tag, but a
  full lap of the LQ ring is first reached at step 19 and of its ROB tags at
  step 27, and each cycle past depth 15 took about three times the one
  before. `fv_mshr_snoop` is bounded at depth 14, which holds a snoop meeting
  a request of its line in flight. A snoop answered from the WBB (step 15) and
  an Upgrade answered with GrantData (not reached by step 16) run only in the
  SVA form of the proof in the MSHR testbench.
- The entry proofs cover LQ and SQ entries (`fv_free`, `fv_free_sq`,
  unbounded) and store-buffer entries (`fv_free_sb`, SB 2, bounded at depth
  45 with a bounded environment, as the test plan lists in section 8). MSHR
  entries are not in a formal proof of freeing.
- `fv_lrsc` assumes that a held op never gets an error. No top-level run gives
  a held LR read an error either: a held read makes no ownership request, and
  a refused ownership request is the only error that an atomic SB entry
  returns, so the cover point `held_lr_refused` stays at 0 in `top_lr_error`.
  The release of the line lock after such an error is shown only by the
  atomics unit testbench, which fails on the RTL before that fix.
- `make mp-checker-bugs` was not run whole on this revision. Row b7 (an atomic
  that drops its line lock between read and write) runs `mp_amo_owned_snoop`
  and was caught on this revision when run alone (`dv/mp/run_checker_bug.sh
  --together 7`, an AMO atomicity violation). The rows that run
  `mp_random*` now run with grant refusals and have not been run again. Two
  rows (b9, b13) change lines that a second mechanism makes redundant and are
  counted as having no effect, and the SC that ignores its reservation (b5) is
  caught by the home's protocol check, not by the checker's atomicity rule.
- Random runs refuse a store-buffer ownership grant only where the dropped
  stores are known exactly. Four-hart runs refuse no uncached read, and only
  `mp_random_io_error` refuses uncached writes.
- The exact checks of a refused AMO or LR (store or load access fault, tval
  the virtual address, exactly one `bus_error_o` pulse) and of a refused
  uncached write have not been shown to fail on a planted fault. The
  four-hart runs with them passed (`mp_random`, `mp_random_grant_error`,
  `mp_random_io_error` and `mp_amo_owned_snoop` in a `make ci` run of a
  revision that differed from this one in `tnl_mshr_coh` and the SB unit
  testbench, `mp_max_random` on this revision).
- The reference model drops a store that commits before the `bus_error_o`
  pulse of a refused store-buffer entry of its line and keeps one that commits
  in the pulse cycle or later. For a store that commits behind other
  committed stores still in the SQ it cannot tell, because the interface
  specification does not give the delay from commit to the store buffer. Such
  a store is left in doubt and settled from the loads that follow.
- An older entry whose request the MSHRs have taken but not yet merged keeps
  a younger entry of its line as well, so a refusal of the younger entry's
  own MSHR in that window pulses `bus_error_o` and drops no store. No run sets
  up that window. The reference model drops every pending store of a line on
  a random refusal, which is right only while those stores sit in one entry,
  so a random run in which a closed head and the entry behind it, with no
  barrier between them, ask again together and are refused would fail.
- On the streaming miss kernel (`top_tput_miss`) GrantAck to the next REQ of
  the same MSHR averages 7.1 cycles against the target of 3, while the kernel
  reaches 0.311 line fills per cycle. Free to allocation takes 5.9 cycles,
  mostly because the MSHR that loads leave to ownership requests stays free
  while only loads wait. One cycle of it is the miss-queue head's choice a
  cycle ahead of its allocation, which keeps the allocation path within the
  cycle. Lending it to waiting loads would break the rule that
  committed stores and ROB-head requests take it ahead of the miss queue. The
  dense kernel (`top_tput_dense`, 0.139) is bound by LQ and SQ occupancy, as
  the architecture specification explains.
- A store-buffer request for a line that is in the cache is looked up twice,
  once in the miss queue and once by its MSHR, which costs latency and
  coherence-port cycles on store hits that need ownership.
- A store-buffer entry asks again at once for a line it loses after its grant,
  but only once. A second loss waits until the entry is the head, so two harts
  writing the same lines can still drain one line per round trip.
- Loads that the store-address search cancels in S3 replay and are not named
  in a flush request, so the store-set predictor does not train on those pairs.
- One planted fault is waived in `dv/mutants/mutants.tsv`: an extra RAM enable
  in the predictor. eqy proved 1,293 of its partitions equivalent and stopped at
  its 30-minute limit with the replica enables unproved.
- The CPU of unicorn 2.1.4 has no Zfh, so half-precision loads and stores are
  not traced.
- Snoops are handled one at a time by the MSHR snoop queue.
