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
| `doc/architecture.rst` | Units, pipelines, arrays, timing and performance budgets, area, synthesis and layout flow with the results of the last runs |
| `doc/design_review.rst` | Review findings, fixes and the test or run that covers each |
| `doc/test_plan.rst` | Testbenches, tests, planned tests, proofs, coverage and continuous integration |

## 4 Build and test

The test command is `make ci`. `.ci/run` installs the packages it needs, calls
`make ci TIMES=1` and prints the wall and CPU minutes of the whole run. The
targets that `make ci` runs as one pool of make jobs are listed below (test
plan, section 2.2).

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
| `make coverage-unique UNIQUE=<regex>` | The coverage points of the last `make test` that only the matching runs hit, to show what a build adds |
| `make mp-checker-bugs` | Deliberate test bugs of `dv/mp/checker_bugs.tsv` against the four-hart runs |
| `make formal-long` | The proofs of `formal/long` one at a time, which do not close yet (`fv_live_mshr`, `fv_free_mshr_induct`) |
| `make trace-checks` | Copies of the atomics trace with one wrong AMO, LR or SC result each, which must all be reported |
| `make traces`, `make model` | Rebuilds the traces of `dv/tests/cases/traces` (needs `gcc-riscv64-unknown-elf` and the PyPI package `unicorn`), and runs rumur on the two Murphi models in `model/` (needs the Debian package `rumur`) |
| `make synth`, `make synth-small`, `make synth-unit UNIT=tnl_lq` | OpenROAD flow synthesis and timing before placement of the default build, of the layout build, or of one unit alone at its default sizes |
| `make pnr` | OpenROAD flow layout of every unit of the layout build, each its own design, then the report of `syn/pnr_report.py` |
| `make pnr-unit PNR_RUN=dtlb`, `make pnr-synth PNR_RUN=sq`, `make pnr-solve` | One layout run alone, the synthesis of one run with its cells per sub-module and its port timing before placement, and the boundary times of `syn/port_budget.txt` solved from that timing |
| `make gate-test`, `make gate-reset`, `make gate-cells` | One random top-level run with the reference model on the layout build's netlist from `make synth-small`, the same netlist in Icarus from unknown state, and the flip-flop models of the Verilator netlist runs against a shift register with the flow's models beside them |

## 5 Measured results

The figures below are printed by `make test` (lines starting `MEASURE`) and
by the other targets named in the table, on this revision unless the row
says otherwise. Targets are those of the customer requirements, except where
the row names the specification that sets one.

| Figure | Target | Measured | Make target (run) |
|---|---|---|---|
| Load-to-use, aligned DTLB and L1 hit, plain and SQ-forwarded, both pipes | 4 cycles | 4 cycles | `make test` (`top_latency`) |
| L1-resident stream, default sizes | at least 1.9 loads + 0.95 stores per cycle | 2.00 loads + 1.00 stores per cycle | `make test` (`top_tput_hit`) |
| Streaming miss kernel, L2 at 40 cycles, each access at the next word of its line | at least 0.3 line fills per cycle | 0.316 | `make test` (`top_tput_miss`) |
| The same kernel with every access at word 0 | at least 0.3 line fills per cycle | 0.323 | `make test` (`top_tput_miss_fixed`) |
| MSHR reuse on the streaming miss kernel, GrantAck to the next REQ of the same MSHR | at most 3 cycles on average (architecture specification, section 11.3) | 6.3 cycles (missed), 5.3 at word 0 | `make test` (`top_tput_miss`, `top_tput_miss_fixed`) |
| GrantAck after the last GrantData beat or Grant | no cycle bound (interface specification, section 3.8). The home fails a run in which a grant waits 3,000 cycles | every grant acknowledged in every top-level run, at most 50 cycles after its last beat in random traffic (`top_max_random`), 71 with grants withheld at random (`top_random_held_seed2`) and 389 behind WbAcks (`top_fr1`) | `make test` (every `top_*` run) |
| Grants held by the home until the block's GrantAcks of other lines: every way of a set kept or reserved (stores and loads, or loads alone), random traffic on few sets with due grants withheld behind 1 to 3 GrantAcks, and two pairs of harts each granted lines that the other waits for, default and largest builds | no GrantAck waits for a grant to the block (interface specification, section 3.8) | directed holds released 252 cycles after they began with stores (346 on the largest build) and 156 with loads alone. In random traffic 275 to 1,058 grants withheld per run, every hold ended, the longest after 332 cycles. 24 of 24 and 12 of 12 hart pairs crossed and every one resolved. Every load checked | `make test` (`top_held_grants`, `top_held_grants_loads`, `top_max_held_grants`, `top*_random_held*`, `mp*_cross_held`) |
| Drain of 4, 7, 8, 12 and 16 committed stores to lines of one set, L2 at 40 to 80 cycles, acknowledgments 40 cycles after each message, default and largest builds | L + 5 x N + 40 cycles for DCACHE_WAYS to DCACHE_WAYS + 4 lines (interface specification, section 9) | missed on the default build, 8 lines in 123 to 182 cycles against 120 to 158 (5 of 7 rounds over) and 12 lines in 148 to 211 against 140 to 180 (all 7 over). 4 and 7 lines within, 16 lines in 190 to 278 within A x L + 5 x N + 40, the largest build within L + 5 x N + 40 in every round, no line requested twice | `make test` (`top_sb_one_set`, a known failure, `top_max_sb_one_set`) |
| Loads and stores to one set beyond its ways, 24 committed stores and 16 loads per round, six rounds | no store line requested twice | none, GrantAck at most 20 cycles after the last beat at L2 20 to 80 cycles. 5 to 10 lines of loads requested twice (`top_sb_set_loads_all_lines`, a known failure) | `make test` (`top_sb_set_loads*`) |
| Store-type walk request after `nonint_o` rises | in the next cycle (interface specification, section 3.6) | in the next cycle in every window of every top-level run, with a younger miss taking a walk slot as the window opened in 27, 16 and 21 windows (`top_store_walk_younger`, default, smallest and largest builds) | `make test` |
| RVWMO axiom checker, four harts, random runs on the default, smallest and largest builds, shared counters by AMO and by LR/SC | no violation | none, with grants refused at 5, 20 and 40 per mille in the random runs, counters at 100 of 100 | `make test` (`mp_random*`, `mp_counter_*`) |
| Litmus tests, four harts, random latencies and line placement | no forbidden outcome | none in 41 tests of 30 instances each and a 2+2W run of 48, relaxed outcomes seen in 2+2W, R and SB | `make test` (`mp_litmus_*`) |
| Trace replay against the instruction-set simulator with AMO, LR, SC and FENCE, top-level builds | no mismatch | none in 18 runs of 9 programs (29,664 loads and 358 atomics compared) | `make test` (`trace_*`) |
| Deliberate test bugs against the four-hart runs | every row caught | not run on this revision. The last full run caught 12 of 15, 2 of no effect, b7 missed (test plan, section 6.6) | `make mp-checker-bugs` |
| Line and branch coverage of `rtl/` per unit, every run of `make test` | 90 % of lines and of branches in each unit | 100 % of lines in every unit, 99.1 % of branches overall, lowest unit 95.2 % (lq) | `make coverage` |
| Toggle coverage of the control state, rise and fall of each bit, top-level and four-hart runs | none | 97.0 % of 8,030 edges, `tnl_dtlb` 82.2 %, `tnl_mshr` 71.1 %, every other unit 100 % | `make coverage` |
| Cover points of the test plan, sections 4.1, 4.2 and 9.3 | every point hit | 121 hit, 2 missed (`held_lr_refused` and `sb_refusal_taken`, each in the known-misses list with its reason) | `make coverage` |
| SymbiYosys proofs at the sizes of the test plan, section 8 | every proof passes | 26 of 26 in `make ci` (8 unbounded, 7 bounded at their stated depths, 11 cover runs) | `make formal` |
| L1-L2 message model with split acknowledgment channels, 3 caches, 1 line | no error | 120,836 states, no error | `make model` |
| Load, store-buffer and snoop pipeline model | no error | 166,032 states, no error | `make model` |
| Planted faults of `dv/mutants/mutants.tsv` caught | every row, at most 2 waived | 45 of 46, 1 waived with its reason | `make mutants` |
| One random top-level run with the reference model on the layout build's netlist from `make synth-small` | the run passes | passed in 3,257 cycles, 727 ops dispatched, 205 loads checked, 4 grant errors, 92 snoops, every grant acknowledged at most 20 cycles after its last beat | `make gate-test` |
| The layout build's netlist in Icarus from unknown state | every control output known after reset | known in each of the 200 cycles after reset, 3,417 unknown control outputs without reset | `make gate-reset` |

The figures that have no customer target are given in the test plan,
section 2.1 (the other top-level runs), and in the architecture
specification, sections 5.1, 12.2 and 12.3 (cells of units alone), 11.3 (the
MSHRs alone) and 13.3 (the netlist cell models).

### 5.1 Synthesis and layout

The worst WC setup slack before placement is +85.3 ps for the default build
(802,350 cells, `make synth`) and +110.1 ps for the layout build (409,171
cells, `make synth-small`), on the RTL before the last three timing changes
(the PMP verdict tree and the decoded head selects of the load queue). Each
of those modules was proved equal to its previous RTL, and the builds and
the netlist checks (section 5) were not run again after them. The layout
build is laid out unit by unit, each unit its own design, and the units
above 40,000 cells at its sizes (`tnl_mshr`, `tnl_lq`, `tnl_dtlb`, `tnl_sb`)
at reduced sizes or in parts (`make pnr`, which runs the large units one
after another). 11 of the 17 runs met, `lq_addr` and `sb` missed WC setup
by 5.4 and 52.7 ps, and `dtlb`, `dcache`, `mshr` and `mdp` did not finish
detailed route. The tables of the last runs, with the revision of each, are
in the architecture specification, sections 13.1 and 13.2.

## 6 Known issues

Each item below is a missing feature, a missed target or a failing test, with
its reason. Work may land with these, and a release may not.

- `make ci` took 62.8 wall and 417.6 CPU minutes against aims of 30 and 150
  in `bash .ci/run` on a clean clone of this revision (test plan, section
  2.2). The same jobs ran about three times faster on this machine before,
  for example the mp_max build in 797 CPU seconds against 3,177 here, so
  part of the miss is the machine's speed. The
  four-hart builds are the largest jobs.
- `make pnr` fails (section 5.1). `dcache` misses by 157.4 ps after global
  route on `load_ppn_i` through the tag compare to `load_rsp_o`, where the
  32-bit compare is mapped as four levels of OR4 and OR5 cells, and its
  detailed route (22 GB at the fourth attempt) was not run. `mshr` left
  -11.7 ps after global route on `miss_req_i` to `miss_rsp_o` and its
  detailed route was ended by the kernel at 14.6 and 15.2 GB. `dtlb` left
  -0.3 ps after global route on `req_i` to `rsp_o` and its detailed route was
  stopped in the second pass at 13.6 GB for lack of time. `lq_addr` misses
  by 5.4 ps on `head_i` to `head_part_o` (-6.7 ps after global route on this
  RTL). `mdp` was ended by the kernel at 8.6 GB in detailed route, beside four
  other runs. `make pnr` was not run to its end on this revision.
- The drain chain of `sb` is negative before placement on this RTL (-7.2 ps
  on `drain_gnt_i` to `atomic_rsp_o`, -20.4 ps from `head_q` to `drain_o`),
  and its last layout missed by 52.7 ps. The head pointer reaches the head
  entry's control bits through the fanout tree of the wide data select. The
  fix, a one-hot copy of the head pointer for the control selects, is not
  built.
- The glue logic of `tnl_top` is in no layout run, and the `tnl_mshr`
  sub-modules not laid out alone send at an assumed 200 ps.
- A line filled for a load can be evicted before its load reads it while the
  store buffer keeps all but one way of the set, and is requested again
  (`top_sb_set_loads_all_lines`, a known failure, and a few lines in the other
  set-loads runs). The data stays correct.
- A store whose line is in the cache when it is allocated behind
  DCACHE_WAYS - 1 older entries of its set is not kept, and can lose the line
  to a miss and ask for it again. A kept line can also be taken by a granted
  request when every other way of its set is kept or reserved by requests
  without their grant and the store-buffer head does not hold its line. No
  store line was requested twice in the set-loads runs.
- The one-set drain misses L + 5 x N + 40 cycles by up to 25 cycles at 8 lines
  and 31 at 12 (`top_sb_one_set`, a known failure), because the store buffer
  asks for at most DCACHE_WAYS - 1 lines of a set at a time and each further
  line takes one more L2 round trip (interface specification, section 9).
  Asking ahead of the drain let loads evict the store lines (architecture
  specification, section 4).
- An AMO or SC whose walk raised `nonint_o` shows no rise when performed.
  Another agent's write between its write and its result is checked only by
  `core_check`, because at the top level the snoop that takes its line is
  answered after the result (`top_walk_atomic_snoop`).
- GrantAck has no cycle bound (interface specification, section 3.8). Its
  delay depends on WbAcks when the write-back buffer or victim IDs are used
  up, and on the drain when a set is all kept or reserved, and the home only
  fails a grant not acknowledged within 3,000 cycles, a testbench watchdog.
- `top_store_walk_younger` reaches a younger miss in a lower walk slot (4 to
  11 windows per run) by steering the walker to the present walk timing, so a
  timing change can fail it. A kill or flush in the cycle `nonint_o` rises is
  reached only by the DTLB unit bench.
- `sb_refusal_taken` is reached by no run, and `top_refusal_taken` fails
  waiting for its request in its early-grant-slot case, where the younger
  entry has more than DCACHE_WAYS - 2 older entries of its set and does not
  ask (test plan, section 2.1).
- A refused GrantData in an early-grant slot is taken, and pulsed on
  `bus_error_o`, only after its MSHR has chosen a way, though nothing is
  installed. The interface specification, section 3.9, gives the pulse no time
  bound.
- The core model enters an AMO whose line holds stores in doubt only at its
  result, so line data leaving before it would be reported wrong. No run
  reaches this.
- The reference models hold a store committed before a `bus_error_o` pulse in
  doubt while the SQ free count does not show it gone, and the store buffer
  writes such a store when it reaches the buffer after the pulse.
- MSHR, victim-table and WBB freeing is proved only to depth 21
  (`fv_free_mshr`). `fv_live_mshr` and `fv_free_mshr_induct` do not close, and
  `fv_mshr_snoop_prefix` starts from one fixed state, and `fv_sb_order`,
  `fv_free_sb`, `fv_lrsc_progress` and `fv_lrsc_lock` are bounded (test plan,
  section 8).
- Training the store-set predictor on S3 cancels does not lower cancels or
  flushes in `top_storeset_mix` (seeds 1 to 9, second-half cancels 20 before
  and 23 after, flushes 7 and 7). The remaining cancels come from pairs
  already in one store set.
- No top-level run gives a held LR read an error, and `fv_lrsc` assumes none,
  so `held_lr_refused` stays at 0 and only the atomics unit testbench shows
  the lock release after such an error.
- `make mp-checker-bugs` was not run whole on this revision. Its last full run
  missed b7, which was caught alone since.
- MSHR reuse on the streaming miss kernel averages 6.3 cycles against 3 (5.3
  at word 0), mostly because the MSHR kept for ownership requests stays free
  while only loads wait (free to allocation 5.1 cycles).
- A store-buffer request for a line in the cache is looked up in the miss
  queue and again by its MSHR, costing latency and coherence-port cycles on
  store hits that need ownership.
- A store-buffer entry asks again for a lost line only once, so two harts
  writing the same lines can still drain one line per round trip.
- One planted fault, an extra RAM enable in the predictor, is waived. eqy
  proved 1,293 partitions equivalent and stopped at its 30-minute limit with
  the replica enables unproved.
- unicorn 2.1.4 has no Zfh, so half-precision loads and stores are not traced.
- Snoops are handled one at a time by the MSHR snoop queue.
- A debug build with `COVERAGE_FLAGS=` in a fresh build folder fails to link,
  because its runtime lacks the coverage object that every build links.
