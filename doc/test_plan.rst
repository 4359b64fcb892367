================================================================================
Tonbridge-LSU test plan
================================================================================

1 Testbenches
================================================================================

The block is verified by unit testbenches for the units with the most state
and by one top-level testbench around ``tnl_top``. Every testbench is
self-checking. Its expected values come from a reference model written from
the Tonbridge-LSU interface specification, or from the models of the
environment, and never from the design. Each has a cycle watchdog, keeps its
assertions on, takes a seed through ``+seed=N`` and sizes through ``-G``, and
ends with one line ``TEST PASSED <name>`` or ``TEST FAILED <name>: <reason>``.

1.1 Unit testbenches
--------------------------------------------------------------------------------

The unit testbenches are listed below. Each is one top module in its own
directory.

==============  =========  =================  ============================================================
Directory       Top        Unit               Reference
==============  =========  =================  ============================================================
dv/unit/alloc   tb_alloc   tnl_alloc          queue model that counts positions without wrap
dv/unit/pipe    tb_pipe    tnl_pipe           pipeline model written from the port contract, with
                                              translation, tag and forwarding responders
dv/unit/dtlb    tb_dtlb    tnl_dtlb           page table, translation, PMP and PMA models and a walker
                                              model
dv/unit/lq      tb_lq      tnl_lq             load state model with scheduled pipe events
dv/unit/mdp     tb_mdp     tnl_mdp            table model of the SSIT, LFST and training engine
dv/unit/sq      tb_sq      tnl_sq             byte-level store model
dv/unit/sb      tb_sb      tnl_sb             line and memory model that keeps retired entries
dv/unit/dcache  tb_dcache  tnl_dcache         line model with MESI state and a tree PLRU
dv/unit/mshr    tb_mshr    tnl_mshr           L2 home, cache and reference memory models
==============  =========  =================  ============================================================

1.2 Top-level testbench
--------------------------------------------------------------------------------

The top-level testbench in dv/tb/ drives one ``tnl_top`` through a
bus-functional core model, answers it with an L2 home and a walker model, and
checks every committed load and the final memory with a reference model. A
test is chosen with ``+test=<name>``. The L2 home and the reference model
serve up to four caches, so a four-hart testbench shares them. Its files are
listed below.

====================  ================================================================================
File                  Contents
====================  ================================================================================
tb_top.sv             top module, build parameters, the plusargs ``+test``, ``+seed``, ``+ops``,
                      ``+max_cycles`` and ``+trace``, and the MSHR events taken from inside the design
                      (frees, allocations and victim choices)
tnl_tb_if.sv          signal bundle of the ``tnl_top`` ports
tnl_tb_sva.sv         concurrent assertions on the ports: outputs quiet in reset and in the first
                      cycle after it, dispatch within the free counts, each wakeup closed by a
                      writeback or cancel, valid/ready stability and payload ranges
tnl_tb_pkg.sv         classes, failure reporting, a private random generator seeded from ``+seed``,
                      initial memory contents
tnl_tb_cfg.svh        build sizes and stimulus rates (dispatch, issue, commit, flush, kill, L2 latency
                      and stalls, grant errors, other-hart traffic, spurious snoops, walker latency)
tnl_tb_op.svh         one op as the core sees it (load, store, AMO, LR, SC or FENCE, with aq, rl, the
                      fence sets and a fixed PC where a test needs one), with its expected translation,
                      exception and uncached attribute
tnl_core_model.svh    core model that dispatches groups within the free counts, issues loads, AMOs, LRs
                      and SCs on the load ports with their uop_type at least two cycles after dispatch,
                      sends AMO and SC data on the store-data port, commits up to four ops per cycle,
                      flushes on ordering requests, at random or on demand, kills and traps, and fetches
                      flushed ops again. It holds interrupt kills while nonint_o is high, checks cause and
                      tval of each exception, checks AMO and SC results and the LR reservation, and
                      matches every device access to the next uncached op in program order.
tnl_l2_home.svh       L2 home for one to four caches, each with its own channels, with a MESI
                      directory per line and cache, per-line serialization in arrival order or in an
                      order of caches a test sets for a line, snoops of the other caches, latency and
                      channel stalls, grant errors, requests from harts played by the home, spurious
                      snoops, and grants withheld until the GrantAcks of other lines, chosen by a test
                      or at random. GrantAck arrives on ACK out and is taken ahead of RSP in the
                      same cycle. Grant, WbAck and WriteAck leave on ACK in, one per cycle. In a run
                      with grant errors every 16th WbAck carries the error bit, which the block must
                      ignore. It fails a run on a request or message the block must not send in its
                      state, a missing GrantAck, an RSP message for a line whose GrantAck has not been
                      sent, a victim ID reused before its WbAck, a snoop not answered within 128
                      cycles, or a missing or unexpected bus error.
tnl_io_device.svh     uncached device behind the home. It logs every ReadNoSnoop and WriteNoSnoop
                      (address, size, mask, data, cycle), advances each byte it reads so that a second
                      read returns other data, and refuses a chosen read or write, or writes at a
                      given rate.
tnl_walker_model.svh  L2 TLB and walker that answers after a latency, sets A and D, and logs
                      walks by page. A walk reads the tables of the root in satp when it is
                      performed, which is the cycle of its answer unless a test performs it earlier.
tnl_xlate_model.svh   Sv39 page tables of each root, PMP and PMA, and the expected translation and
                      fault of every op
tnl_ref_model.svh     memory reference model with a per-byte history of own stores in commit order and
                      other harts' writes in home order. It checks each committed load and the data of
                      every line leaving the block, and logs events for the RVWMO axiom checker of
                      section 6.
tnl_tb_env.svh        environment, address maps, cycle loop, end-of-test drain and memory compare, and
                      the tests of plain loads and stores, the first review cases and the kernels
tnl_tb_tests.svh      tests of atomics, fences, uncached ops, the fill-path review cases, store sets
                      and reset
tb_home_check.sv      rule checks of the L2 home: two scripted caches send legal sequences, which must
                      raise no error, and one breach of each block rule, which must raise one
tb_core_check.sv      result checks of the core and reference models: a scripted block answers a load,
                      a store, an AMO, an LR/SC pair, a FENCE and an uncached load correctly, which
                      must raise no error, then breaks one rule per case, which must raise one. The
                      cases include loads around a bus error pulse and an AMO or SC under the window
                      of its own store-type walk whose line another agent writes before its result
====================  ================================================================================

The interface specification, section 3.8, places GrantAck after the install
of the line and gives it no bound in cycles, so the home only watches for a
hang. A grant whose GrantAck has not come ack_watch cycles after its last
GrantData beat, or its Grant, fails the run with its line, MSHR ID and the
cycles waited. ack_watch is a testbench watchdog of 3,000 cycles by default,
and the plusarg +ack_watch sets it in tb_top and tb_mp. A GrantAck for an ID
with no grant delivered, or a second one, also fails the run, and a refused
grant must be answered with exactly one GrantAck like any other.

The home measures the delay of every grant, refused ones included, as the
cycle of the GrantAck less the cycle of the last beat or the Grant. Each
tb_top and tb_mp run prints the largest delay N, the mean M and the number
of grants K at its end in one line, ``home: GrantAck after last beat max N
mean M cycles over K grants``.

1.3 Protocol models
--------------------------------------------------------------------------------

The Murphi models model/tnl_msg.m and model/tnl_pipe.m are checked by
``make model`` outside CI. Their sizes, checks and results are given in the
Tonbridge-LSU interface specification, section 9.

2 Running the tests
================================================================================

``make test`` builds each testbench listed in dv/tests.mk with Verilator
(``--binary --timing --assert``, the loop option of section 2.2 and the
coverage options of section 9), runs
it with a timeout of 1200 s of wall time unless the entry sets another, and passes a run
when its log has a line that begins with ``TEST PASSED`` and no ``TEST
FAILED``. dv/known_failures.txt lists the runs that are expected to fail,
each with a reason. A build failure, a crash, a timeout or a missing line
fails the run.

The runs are listed in dv/tests.mk. Tests of features that are not yet in
the integrated design fail until the design lands, and each such run is
listed in dv/known_failures.txt with its reason.

2.1 Results
--------------------------------------------------------------------------------

dv/known_failures.txt lists three runs, top_refusal_taken,
top_sb_set_loads_all_lines and top_sb_one_set.

The random held-grant runs pass, with GrantAcks up to 71 cycles after their
last beat, against 25 in random. In top_random_held_dense two requests without
their grants, in two sets, retry their victim choices in turn while four
granted requests of one of those sets wait for a way, so the run fails when a
granted victim choice does not go ahead of them (planted fault row 53). A load
dispatched after a refused GrantData of its line and before that grant's
GrantAck may end in an access fault (interface specification, section 7), and
top_max_random_held_dense reaches that case.

The longest GrantAck delay measured outside the held-grant runs is 389
cycles after the last beat, in top_fr1 (39.1 cycles on average over 149
grants), well inside the ack watchdog of section 1.2. No line of a store is requested twice in any
set-loads run. A line filled for a load can be chosen as a victim before its
load has read it, while the store buffer keeps all but one way of the set,
and is then requested again: 10 lines at 20 cycles, which fails
top_sb_set_loads_all_lines, 5 at 20 to 80 cycles and 5 under Sv39. On the
store buffer before its set-room rule, top_sb_set_loads failed with 22 lines
of stores requested twice and a GrantAck up to 732 cycles after its last
beat, while top_sb_set_loads_fixed passed, so only the run at
20 to 80 cycles tells the two designs apart.

top_refusal_taken fails in its early-grant-slot case, which puts ten held
lines of the set ahead of the younger entry. That entry then has more than
DCACHE_WAYS - 2 older entries of its set and does not ask, and the run stops
with no request for its line within 400 cycles. Its other rounds pass their
checks and never reach its cover point. The MSHR intake merges the older entry's request into an MSHR of
the line that is still waiting for its grant, also in the cycle in which that
MSHR takes its refusal. From the next cycle it holds the request until the
pulse, and then queues it. The GrantData and Grant rounds reach both cycles
next to the window, a refusal in the cycle of the older entry's request and
one in the cycle before it, so the window appears closed by the intake itself.
A refused GrantData parked in a slot is taken, and pulsed, only once a way of
its set is free, so its pulse waits on the grants of other lines.

The measured figures of the top-level runs, printed by ``make test``, are
listed below. The MSHR reuse figures are averages, and the store-set figures
count per 1,000 committed loads in the first and second half of the run.

==================  ====================================================  ===============
Run                 Measured                                              Target
==================  ====================================================  ===============
latency             4 cycles load-to-use on both pipes, plain and         4
                    forwarded
tput_hit            2.00 loads and 1.00 stores per cycle                  1.9 and 0.95
tput_miss           0.316 line fills per cycle. REQ to first beat         0.3
                    40.4 cycles, last beat to GrantAck 3.0, GrantAck
                    to the next REQ of the same MSHR ID 6.3, made of
                    free to allocation 5.4 and allocation to REQ 1.2
                    for a load line and 2.5 for a store line
tput_miss_fixed     0.323 line fills per cycle, and 5.3 cycles from       0.3
                    GrantAck to the next REQ of the same MSHR ID, made
                    of 4.6, 1.2 and 1.6
tput_dense          0.139 line fills per cycle                            none
storeset_mix        flush requests 10.7 and 1.3, S3 cancels 12.0 and      none
                    5.3 (seed 1). Before the predictor trained on
                    cancels, flush requests 10.7 and 0.0, cancels 5.3
                    and 1.3.
sb_lock_snoop       11 snoops retried on the drain lock in 402 rounds,    none
                    with the head split by a fill beat in 105 of them.
                    Every snoop response held none or all of the
                    head's stores.
sb_parallel         12 ownership requests outstanding together and a      12, and the
                    drain of 88 cycles, from an idle block (bound 104)    drain time of
                    and with 15 MSHRs held by load misses (bound 144).    the interface
                    Every line that another hart took behind a held       specification
                    head was asked for again before the head's grant,
                    and the block drained 26 cycles after that grant.
sb_one_set          23 of 35 rounds of 4, 7, 8, 12 and 16 lines of one    L + 5 x N + 40
                    set within their bounds. 8 lines drained in 123 to    cycles up to
                    182 cycles against bounds of 120 to 158 and missed    DCACHE_WAYS + 4
                    in 5 of 7 rounds, 12 lines in 148 to 211 against      lines, A x L
                    140 to 180 and missed in all 7, and 16 lines in 190   above
                    to 278 against 243 to 360. No line was requested
                    twice.
max_sb_one_set      the same rounds with 16 ways, each within its bound,  L + 5 x N + 40
                    16 lines in 142 to 170 cycles against bounds of 160   cycles
                    to 200
random              4,781 grants, a GrantAck up to 25 cycles after its    none
                    last beat and 3.2 cycles on average
sb_set_loads        245 grants, a GrantAck up to 20 cycles after its      none
                    last beat and 4.1 cycles on average, 5 lines of
                    loads requested twice and none of a store
random_held         275 and 300 grants withheld (seeds 1 and 2), the      none
                    longest hold 145 cycles, at most 6 withheld at once
                    in one set of 8 ways, a GrantAck up to 71 cycles
                    after its last beat. The dense run withheld 972,
                    the longest hold 228 cycles
max_random_held     503 and 493 grants withheld on one set of 16 ways,    none
                    the longest hold 268 cycles, at most 14 withheld
                    at once, a GrantAck up to 67 cycles after its last
                    beat. The dense run withheld 1,058, the longest
                    hold 332 cycles
==================  ====================================================  ===============

2.2 Continuous integration
--------------------------------------------------------------------------------

``make ci`` runs lint, elaboration, the proofs, every run of ``make test``, the
mutants and the coverage report as one pool of make jobs on the cores of the
machine. The Verilator runtime is compiled first and linked into every build.
Each build is then made once, and all of its runs and mutant rows follow it.
The pool is split into lanes (proofs, lint and elaboration, four-hart, top
level with trace replay, units), so that each run starts soon after its
build. Every test build but mp carries the coverage instrumentation, so the
coverage step only merges and reports. The runs of mp reach no point that the
other runs miss. The mutant rows of one run share one copy of
rtl/ and one build. The aims are 30 minutes of wall time on 8 idle
cores and 150 CPU minutes.

``.ci/run`` installs the packages it needs, calls ``make ci TIMES=1`` and
prints the wall and CPU minutes of the whole run, the ten jobs with the most
CPU time and the five with the largest peak memory. A time that cannot be
read fails the run. A failed run ends with a line that names its failed
steps.

The CPU time goes mostly to C++ compiles of the Verilator builds. The choices
that bound it are listed below with what each gives up.

=========================================  ===========================================================
Choice                                     Given up
=========================================  ===========================================================
Unit builds at -O0, compiled as one file   Unit runs are slower than at -O1. The two unit builds with
                                           a run of over a minute at -O0 (lq_128_96_3, mshr_stream)
                                           are built at -O1 instead.
Top-level and four-hart builds at -O1      Nothing. The class-based testbench runs about seven times
                                           faster than at -O0, for half again the compile time.
Unit runs on the property build of         The plain bench at those sizes is not built. The runs
their sizes                                reach the same lines and branches with the same counts.
Mutant rows of one run in one build        Nothing. A row on a parameter, a row that does not widen
                                           to a whole operand, or one whose shared build fails,
                                           builds alone.
Trace replay on the top-level builds       No check. The replay of the smallest sizes moves from -O0
                                           to -O1, and the top-level bench holds more variables than
                                           the replay bench did, so the random start values of a run
                                           differ from the old ones.
Coverage in every build but mp             Any point that only the 53 runs of mp would reach. On
                                           this revision they reach no line, branch, toggle or cover
                                           point that the other runs miss, and they run about 2.6
                                           times faster without the counters (mp_random 183 CPU s
                                           against 71 s). mp_min keeps coverage, because only its run
                                           reaches two branches of tnl_lq_order.
Loops rolled in the builds of              Run time. Verilator unrolls loops of up to 64 passes, which
ROLLED_BUILDS                              copies every testbench task called in them into each pass.
                                           Rolled loops cut dcache_16_64_3 from 114 MB of C++ and 426
                                           CPU s to 14 MB and 36 s, while its run went from 3.9 to
                                           11.2 s. A build is listed only where it was measured and
                                           saves more than its runs lose. sq_96_1, sq_96_3,
                                           lq_128_96_3, lq_fv_sva_2 and sb_fv_sva_16_2 did not. On
                                           top_min the build went from 281 to 164 CPU s and its runs
                                           from 68 to 84 s, which on the 91 runs of top would cost
                                           about what its build saves.
=========================================  ===========================================================

The replay of the smallest sizes shows what the shared builds save. The
replay build at -O0 took 92.5 CPU s and its four runs 32.3 s, and the same
runs take 8.8 s on the top-level build of those sizes, which is made for its
own runs in any case.

One choice was measured and not taken. The design compiled at -O0 with the
testbench classes at -O1 cut the ``mp_min`` build from 794 to 612 CPU s, but
its run ``mp_min_random`` took 181 s against 55 s, so the four-hart builds
stay at -O1.

The last whole run of ``.ci/run``, on a clean clone of this revision with an
empty HOME and one unit synthesis beside it for its first minutes, took 62.8 wall minutes and 417.6 CPU minutes and passed every
check. The largest jobs are the builds of mp_max (3,177 CPU seconds), mp
(1,831), mp_min (934) and top_max (859), each with a
peak of 1.6 to 2.5 GB, and the largest peak is 3.6 GB (the dcache mutant
builds). An earlier run on this machine built mp_max in 797 CPU seconds, so
these times vary with the machine's speed by about three times. mp carries no coverage instrumentation, and
mp_min and mp_max keep it because only mp_min_random reaches two branches of
tnl_lq_order and the mp_max build could not be remade without it here.

3 Tests
================================================================================

The tests that exist are listed below with the sizes and plusargs they take
and what each checks.

=====================  ==========================  ==================================================================
Test                   Sizes and plusargs          Checks
=====================  ==========================  ==================================================================
tb_alloc               LQ_ENTRIES, SQ_ENTRIES,     LQ and SQ tags, free counts and pointers against the queue model
                       CYCLES, +seed               under random dispatch, commit, flush and kill, with a reset in
                                                   mid-traffic. Fails on too little traffic.
tb_pipe                +seed                       Random loads against the reference pipeline: stage timing, wakeup
                                                   in t+3 and writeback or cancel in t+4, replay claims, split
                                                   passes, flushes in flight and PMP faults. Store-address cases:
                                                   aligned, split in a page, split into a faulting page, PMP fault
                                                   and DTLB miss.
tb_dtlb                DTLB_ENTRIES, PTW_WALKS,    Translation in Bare, M mode and Sv39 with random privilege, MXR
                       PMP_ENTRIES, PMA_REGIONS,   and SUM on all page sizes. PMP and PMA under random
                       PORTS, +seed                configurations. sfence.vma by address, by ASID (global entries
                                                   kept), global, and with a walk in flight. The D rule: a younger
                                                   store with D clear is translated and flagged with no store-type
                                                   walk, and the oldest store gets a store-type walk that sets D.
                                                   Walk slots fill to PTW_WALKS. A walk outstanding across a satp
                                                   change from A to B and back, answered from B's table (another
                                                   frame, or a page fault), after a change of ASID and root or of
                                                   the root alone, leaves A's translation to a later lookup.
                                                   A walk answered with a page or access fault gives it to every
                                                   op that waited on it (loads and AMOs from the done event, the
                                                   store-address port from its next lookup), keeps no entry, and
                                                   the page made valid without sfence.vma walks again. A
                                                   store-type walk of the oldest store is offered one cycle after
                                                   nonint_o rises, through a walker stall of 20 cycles, and
                                                   nonint_o falls one cycle after commit. A kill in the first
                                                   cycle of the window sends the walk with the load type and
                                                   leaves D clear, and a store-type walk answered with a page
                                                   fault keeps the window until the trap. A younger load that
                                                   misses while the oldest store's window opens, and takes a lower
                                                   slot than the store's, must not be offered ahead of the
                                                   store-type walk (42 timings, at least one with the lower slot).
tb_lq                  LQ_ENTRIES, SQ_ENTRIES,     Replay choice, wake-up on each wait reason, and the store-address
                       LOAD_PIPES, CYCLES, +seed,  search under random traffic and flushes, with the S3 cancel checked
                       +trace                      every cycle and applied to the modelled pass. Half the stores land
                                                   on a younger load that has finished or is in the pipe. Directed
                                                   cases: the DR-1 sequence, an older store over a load that read the
                                                   cache, a store older than every source, a load in S2 one cycle
                                                   after the S3 of the store (cancelled, no flush), and a flush
                                                   between search and select. A cancelled pass that ends in
                                                   WAIT_RETRY must be sent on mdp_cancel_o with its store in the
                                                   next cycle, from the lowest pipe only.
tb_mdp                 LQ_ENTRIES, SQ_ENTRIES,     Lookups, LFST, releases, clears and training against a model of
                       CYCLES, +seed               the SSIT, LFST, queue, held cancel pair and engine, under random
                                                   dispatch, flushes, store addresses, violations and cancels, with a
                                                   reset in mid-traffic. Directed cases include a pair trained by a
                                                   cancel alone, a cancel beside a violation (dropped) and a cancel
                                                   that meets a held pair (dropped). Fails unless each class of
                                                   stimulus occurred.
tb_sq                  SQ_ENTRIES, LOAD_PIPES,     Per-byte forwarding from the youngest older store, waits on the
                       CYCLES, +seed               blocking store, store completion only after address, data and
                                                   search, in-order hand-over to the SB, flush and kill, and a reset
                                                   in mid-traffic. Directed case: two older partial stores, one with
                                                   an unresolved address.
tb_sb                  SB_ENTRIES, LOAD_PIPES,     Merging, drain in allocation order, ownership requests and line
                       CYCLES, +seed               events, the refusal count and urgency, the lock, forwarding
                                                   including the entry that lingers for a cycle after its last write,
                                                   and a reset in mid-traffic. Memory must end with the youngest
                                                   store to each byte that was not dropped. Ownership is taken at
                                                   allocation from an older entry or the last drained entry, and a
                                                   phase of stores to one line with snoops waiting on the lock
                                                   fails unless both were seen. A line lost after its grant is asked
                                                   for again once before its entry is the head, and the run fails
                                                   unless that was seen. Each refusal pulses the line up to two cycles
                                                   before or after its answer, and the pulse must drop every store of
                                                   the line held in that cycle, stop forwarding them in that cycle
                                                   and leave later stores of the line to a new entry. The run fails
                                                   unless a pulse dropped two entries at once and one dropped an
                                                   entry with its request in flight. No entry behind the head may
                                                   ask while more than DCACHE_WAYS - 2 older entries of its set are
                                                   in the SB, and an entry that holds its line must show its set and
                                                   way as kept exactly while it has room in its set. head_ready_o
                                                   must match the model's head of the cycle before. A phase stores
                                                   to many lines of one set, so that the limit is reached often.
tb_dcache              DCACHE_WAYS, DCACHE_SETS,   Loads, fill beats, drains, locks and coherence operations against
                       LOAD_PIPES, +seed, +cycles  the line model and PLRU, in phases on a few hot sets, back-to-back
                                                   installs into one set, all sets, and a reset in mid-traffic. Drain
                                                   grants must follow fill beats and coherence operations on the set.
                                                   Fails unless hits, dirty victims, snoop data, snoop retries, drain
                                                   words and back-to-back installs were all seen. A phase aims loads
                                                   at each drain word in the cycle it is written, when the old word
                                                   is expected, and one cycle later, and fails unless both were seen.
                                                   Each load carries an LQ age, and with more than one pipe the run
                                                   fails unless an older load on a higher pipe won a bank over a
                                                   younger one on a lower pipe.
                                                   A phase keeps random ways for store-buffer entries, and victim
                                                   choices and probes carry random waiting masks, granted flags and
                                                   a head that holds its line. Every answer is checked against the
                                                   victim rules of the interface specification, section 3.8, and a
                                                   directed phase reaches each branch: refused for waiting, a
                                                   granted choice taking a kept way, a cornered choice with the
                                                   head ready or the kept ways locked retrying, and a probe of an S
                                                   line refused.
tb_mshr                MSHR_ENTRIES, WBB_ENTRIES,  Misses, ownership requests, snoops and other-hart traffic against
                       LOAD_PIPES, DCACHE_WAYS,    the L2 home and cache models. Every request is answered and every
                       LATENCY, STREAM, CYCLES,    MSHR and WBB entry freed, and cache and home memory agree with the
                       QUEUE_ENTRIES, +seed,       reference. Counts of snoop races are printed. STREAM 1 measures
                       +trace, +case,              the fill rate. Upgrades of lines in S are refused with a Grant
                       +fixed_latency              carrying the error bit. The line must still be in S at its
                                                   GrantAck, and every refused ownership grant must pulse
                                                   bus_error_o. Loads take LQ tags in program order and random
                                                   flushes kill them from a random one on. A load told to wait on a
                                                   miss queue entry must be announced with its MSHR before its wake,
                                                   and an announcement that names no live load fails. +case runs a
                                                   directed case of the miss queue: queue_idle_sb (SB requests with
                                                   every MSHR idle), queue_reserved_sb (an SB request takes the
                                                   reserved MSHR ahead of queued loads), queue_flush_free (a flush in
                                                   the cycle after a free, and one in the wake cycle of a formerly
                                                   queued load) and queue_snoop (snoops to a queued load line and to
                                                   the S line of a queued SB request). QUEUE_ENTRIES 2 behind 4
                                                   MSHRs fills the queue. The cache model keeps random ways per set
                                                   for the SB and follows the victim rules of the interface
                                                   specification, section 3.8, and the bench checks the waiting mask
                                                   and granted flag of every probe and victim choice against its own
                                                   record of REQ and GNT, and at most 5 requests sent before their
                                                   way. +case=waiting_bound holds
                                                   DCACHE_WAYS - 1 waiting ways and 4 early slots behind withheld
                                                   grants, and a later grant of the set must be acknowledged within
                                                   200 cycles, with the last way free and with it kept.
home_check             (no design)                 The L2 home against two scripted caches: a read, a snoop of the
                                                   other cache, a WriteBack and uncached accesses, a refused
                                                   ReadUnique and its bus error, an Upgrade from S, two sharers and
                                                   an Upgrade, a GrantAck exactly ack_watch cycles after the last
                                                   beat (3,000) or the Grant (set to 25), four grants acknowledged
                                                   11, 5, 1 and 31 cycles after their last beat or Grant, two of
                                                   them out of order, whose delay line must read max 31 mean 12.0
                                                   over 4 grants, and a refused grant acknowledged after 30 cycles,
                                                   with no error, and a refused ReadUnique without its bus error,
                                                   which the final check must report, then 21 breaches (a GrantAck
                                                   one cycle past ack_watch after the last beat or the Grant and a
                                                   refused grant with no GrantAck, each of which must raise the
                                                   ack watchdog alone, a GrantAck with no grant or twice, an RSP
                                                   message before GrantAck, a request before WbAck, a victim ID
                                                   reused, ReadShared, ReadUnique or WriteBack of a line in S, a
                                                   stray or repeated snoop response, an undefined RSP op, a request
                                                   ID reused, an uncached access that crosses 8 bytes or whose mask
                                                   does not match its size, a bus error with no refusal, one before
                                                   its refusal reached the block, one for another line than the
                                                   refused one, and two for one refusal), each of which must raise an
                                                   error.
core_check             (no design)                 The core and reference models against a scripted block: one legal
                                                   program of a store, loads, an AMO, LR and SC, a FENCE and an
                                                   uncached load, and kills held while nonint_o is high, then 9
                                                   breaches (a wrong load value, a wrong AMO
                                                   result, an AMO without nonint_o, an SC passing with no LR, an SC
                                                   result of 2, an AMO completing before it is the oldest op, an
                                                   uncached load with no device read or with two, a device read with
                                                   no uncached op), each of which must raise an error. A pulse that
                                                   drops two stores of a word comes after the dispatch of a load of
                                                   it. Reading the younger store is legal with the pulse one cycle
                                                   later, and a breach with the pulse in the dispatch cycle or when
                                                   the older store is read. An AMO, and an SC after its LR, walk with
                                                   the store type under nonint_o. Legal: no line data before the
                                                   result, line data holding the write followed by another agent's
                                                   write to the word before the result, and the same for an AMO whose
                                                   write changes nothing. Breaches: the AMO returns the word after
                                                   the other agent's write or a corrupted value, and the SC fails
                                                   after line data held its write.
tb_top smoke           +test=smoke                 Stores of 1 to 8 bytes in Bare mode, loads of them with sign and
                                                   zero extension, and hits on every word of the line.
tb_top latency         +test=latency               Wakeup at issue+3 and writeback at issue+4 for an aligned DTLB and
                                                   L1 hit on each pipe and for loads forwarded from the SQ. Prints
                                                   the measured load-to-use.
tb_top random          +test=random, +ops, +seed   Sv39 random traffic with flushes, kills, L2 latency from 3 to 60
                                                   cycles, channel stalls, grant errors, other-hart traffic, spurious
                                                   snoops, walker stalls and page remaps. One ownership grant in 100
                                                   is refused while stores of its line are pending and none of them
                                                   is in doubt. Each refusal must pulse bus_error_o once with the
                                                   line address, and the reference model drops the stores of the line
                                                   as section 6.3 gives. A load dispatched before the pulse cycle may
                                                   still return the bytes of a dropped store that is the youngest
                                                   older store to them, and a load dispatched in the pulse cycle or
                                                   later never does. The same rate applies to every run that uses the
                                                   random traffic settings.
tb_top reset           +test=reset, +ops, +seed    As random, with resets in mid-traffic.
tb_top random_refusal  +test=random_refusal,       As random with atomics, fences and uncached ops, 8 ownership
                       +ops, +seed                 grants in 100 refused, other-hart accesses at 60 per mille, and
                                                   bursts of 3 to 8 stores to one hot line split by FENCE R and I/O
                                                   stores, so that a refused line often has several SB entries.
tb_top random_held     +test=random_held, +ops,    As random, with nine ops in ten sent to a few sets (+held_sets, 2
                       +seed, +held_rate,          by default) across all 40 data pages. When a grant of the block
                       +held_sets                  falls due, the home withholds it at +held_rate per mille (100 by
                                                   default) until the block has sent the GrantAcks of one to three of
                                                   its other outstanding requests, lines of the same set first, as a
                                                   home that serializes the line behind another hart's unacknowledged
                                                   grant would (interface specification, section 3.8). A line whose
                                                   grant already waits on the held line, directly or through other
                                                   holds, is never awaited. Each held grant must go out within 3,000
                                                   cycles of its due cycle and each GrantAck must come within the ack
                                                   watchdog. Prints the grants withheld, the longest hold, the holds
                                                   ended and the most grants withheld at once in one set. Runs
                                                   top_random_held and top_max_random_held (one set at 300 per mille)
                                                   take seeds 1 and 2. top_random_held_dense holds at 300 per mille
                                                   and top_max_random_held_dense at 500 on one set.
tb_top dr1             +test=dr1                   The DR-1 sequence in three variants. The reference model checks
                                                   the load value and the flush requests are logged.
tb_top split_fault     +test=split_fault           Loads and stores split across pages where one part faults. The
                                                   trap count, cause and tval must match the translation model.
tb_top snoop_loadload  +test=snoop_loadload        A snoop invalidation between two same-address loads run out of
                                                   order, with another hart writing the line. The reference model
                                                   checks both values.
tb_top fill_flush      +test=fill_flush            A fill landing from two cycles before to six cycles after the
                                                   flush of its only waiter. The line must be requested once and held
                                                   after its fill.
tb_top sta_violation   +test=sta_violation         Four store and load overlaps with the load executed first. A flush
                                                   request must name the load for each overlap, no later than the
                                                   store completion, and none must be raised without overlap.
tb_top dbit            +test=dbit                  A younger store to a page with D clear must not complete, and once
                                                   flushed must leave D clear with no store-type walk. A later oldest
                                                   store must set D through a store-type walk.
tb_top store_error     +test=store_error           A refused ownership grant must pulse bus_error_o once for the
                                                   line, and later accesses to the line must still work.
tb_top refusal_commit  +test=refusal_commit        Two stores of a line wait in the SB on its ReadUnique (9 rounds)
                                                   or Upgrade (9 rounds), whose grant is refused. A third store
                                                   commits from 3 cycles before to 5 after the first cycle of the
                                                   refused grant, one step per round, and a fourth in the cycle
                                                   after bus_error_o. The first two must be dropped and the fourth
                                                   written. The third commits alone with no other committed store in
                                                   the SQ, so it must be dropped when it commits before the pulse
                                                   cycle and written when it commits in that cycle or later. The
                                                   reference model predicts the same, and the loads of every word of
                                                   the line after the pulse, the snoop data of the line and loads from
                                                   the L2 are checked against it. One pulse per refusal, no trap, and
                                                   the run fails when no third store committed between the refused
                                                   grant and the pulse.
tb_top refusal_io      +test=refusal_io            As refusal_commit at offsets -2, 0 and 2, with an I/O store and a
                                                   fifth store of the line after the first two. The third and fifth
                                                   stores sit behind the I/O store in another SB entry, which sent no
                                                   request. The pulse drops every entry of the line, so the fifth
                                                   must be dropped, and the third as in refusal_commit.
tb_top refusal_pair    +test=refusal_pair          X is in M. Two stores of X, the second committed while the first
                                                   drains (60 rounds over 6 commit gaps and 10 snoop offsets), then
                                                   SnpInvalidate to X, with the next ownership grant of X held and
                                                   refused. When the SB asks for X again, a third store of X commits
                                                   and the grant is released. A store in the snoop data was written,
                                                   and every other store of X committed before the pulse must be
                                                   dropped, with one pulse for the line and the fourth store, after
                                                   the pulse, written. Loads of every word after the pulse and from
                                                   the L2, and home memory, are checked against that. The run fails
                                                   unless one round dropped the closed head entry together with the
                                                   entry behind it (cover point sb_refusal_pair).
tb_top refusal_taken   +test=refusal_taken         Head entry W waits on a held grant while the older entry of X
                                                   loses X twice, so it asks for X again only as the head. A younger
                                                   entry of X behind an I/O store asks for X, and its request is
                                                   refused by GrantData (9 rounds), by Grant for an Upgrade from S (9
                                                   rounds), or by GrantData parked in an early-grant slot while ten
                                                   held lines of the set take its ways (25 rounds). The refusal lands
                                                   from 4 to 12 cycles after the release of W, or the ways are freed
                                                   0 to 24 cycles ahead of it. Both entries must be dropped with one
                                                   pulse and a store after the pulse written, checked as in
                                                   refusal_pair. The run fails unless one round refused the younger
                                                   entry's MSHR while the intake held the older entry's request
                                                   (cover point sb_refusal_taken), and it fails on this revision
                                                   (section 2.1).
tb_top tput_hit        +test=tput_hit              Measures loads and stores per cycle on an L1-resident triad
                                                   against the targets 1.9 and 0.95, and prints a missed target.
tb_top tput_miss       +test=tput_miss             Streaming miss kernel: two load streams and one store stream, the
                                                   three bases in one set and the k-th access of each on line k of
                                                   its base, at word k mod 8 of the line. 4 ops are dispatched and
                                                   committed per cycle and the oldest ready op is issued first, and
                                                   the first beat comes 40 cycles after the REQ. Measures GrantData
                                                   completions per cycle over 20,000 cycles after 4,000 cycles of
                                                   warm-up, fails below 0.3, and prints the MSHR reuse breakdown.
tb_top                 +test=tput_miss_fixed       As tput_miss with every access at word 0 of its line, so every
                                                   load reads bank half 0.
tb_top tput_dense      +test=tput_dense            The dense triad (8-byte accesses to every word), measured and
                                                   printed beside tput_miss with no target of its own.
tb_top dr2             +test=dr2                   A load miss then a committed store to the same line, two pipes
                                                   missing one line in one cycle, and two misses to one set at once;
                                                   one request per line in flight, and no line held twice after the
                                                   snoop-back and reload.
tb_top dr4             +test=dr4                   A load spinning on the bank of a store-buffer line while the home
                                                   snoops that line; every snoop is answered within 128 cycles and
                                                   the test ends under its watchdog.
tb_top dr5             +test=dr5                   A store-buffer line snooped away after its early ReadUnique (the
                                                   head asks again and the stores reach memory), and an Upgrade whose
                                                   S copy is invalidated (the Upgrade accepts GrantData).
tb_top dr7             +test=dr7                   Write-back buffer held full by RSP backpressure and slow WbAck
                                                   while snoops take dirty victims; snoop data and final memory
                                                   checked.
tb_top dr10            +test=dr10                  Back-to-back fills into one set at 8 ways, then the set is
                                                   replaced twice over and read back.
tb_top dreissue        +test=dreissue              A store to a page with D clear behind older uncommitted ops, not
                                                   flushed: it completes only after it is the oldest op, with one
                                                   store-type walk, and its data reaches memory.
tb_top amo_ops         +test=amo_ops               Each AMO op at both widths with four operand pairs across the sign
                                                   boundaries, some with aq or rl. The result must be the old value
                                                   and a load after it the new one, computed by the testbench.
tb_top lrsc            +test=lrsc                  LR and SC of one address succeed, a second SC, an SC with no LR
                                                   and an SC to another line than the LR fail, at both widths.
tb_top lrsc_snoop      +test=lrsc_snoop            Another hart writes the reserved line after the LR. The write is
                                                   performed and the later SC fails.
tb_top lrsc_window     +test=lrsc_window           The SC comes four windows after its LR and fails.
tb_top lrsc_flush      +test=lrsc_flush            A snoop to the reserved line and a flush of a younger op inside one
                                                   window. The snoop waits, the SC succeeds inside the window, and
                                                   the snoop is answered after it.
tb_top aq_rl           +test=aq_rl                 A younger load to a hit line returns data no earlier than an AMO
                                                   or LR with aq. An AMO or SC with rl takes effect only after an
                                                   older store's line has arrived.
tb_top fence_sets      +test=fence_sets            All 256 predecessor and successor sets and FENCE.TSO, each after a
                                                   store whose grant is held. With W or O in the predecessor set the
                                                   fence completes after the store's grant, and with R or I in the
                                                   successor set a younger hit load returns data after the fence.
tb_top spinlock        +test=spinlock              Hart 0 spins on lr.w while the home, as hart 1, stores 0 to the
                                                   lock. The store is performed, an LR returns 0 and the SC takes the
                                                   lock, within 400 LRs.
tb_top amo_load        +test=amo_load              A = 5, amoadd.d A,+1 held behind an older miss, and ld A executing
                                                   first. The load must commit with 6.
tb_top atomic_kill     +test=atomic_kill           An AMO, and then an LR/SC pair, first runs without a kill, and the
                                                   cycles after dispatch in which nonint_o is high are recorded. The
                                                   same op then runs with an interrupt kill in each cycle from the
                                                   one after dispatch to one past that window. Memory must change
                                                   exactly once, or not at all for an SC that then fails. The run
                                                   prints per kind the kills held by nonint_o and those taken at
                                                   once, and fails when nonint_o never rose or when a cycle of the
                                                   window got a kill that nonint_o did not hold.
tb_top fr1             +test=fr1                   FR-1: RSP held off with the WBB full of dirty victims, a home
                                                   granting in 2 to 4 cycles, then every line read back.
tb_top fr2             +test=fr2                   FR-2: WbAck delayed 300 cycles past the next fill, then misses on
                                                   the victims' lines. No request for a victim line before its WbAck,
                                                   and at least one within 8 cycles after it.
tb_top ack_victim      +test=ack_victim            Twice as many misses to one set as it has ways, with each GrantAck
                                                   taken 32 cycles late by the home. A WriteBack or Evict of a line
                                                   must arrive while its GrantAck is in transit, and the home holds
                                                   it (and RSP behind it) until the GrantAck is taken.
tb_top io_basic        +test=io_basic              Uncached loads and stores of 1 to 8 bytes, each load twice, mixed
                                                   with cached loads, and misaligned, 8-byte-crossing and atomic
                                                   uncached accesses, which fault and are never sent. Device
                                                   accesses must equal the committed uncached ops.
tb_top io_error        +test=io_error              A refused WriteNoSnoop pulses bus_error_o with its address, and a
                                                   refused ReadNoSnoop ends in a load access fault.
tb_top io_random       +test=io_random             Sv39 random traffic with atomics, fences and uncached ops, a kill
                                                   rate of 5 and a flush rate of 15 per mille.
tb_top io_reset        +test=io_reset              As io_random, with resets in mid-traffic.
tb_top storeset        +test=storeset              One load-store pair with fixed PCs that violates, over 40 rounds.
                                                   At most one ordering flush request in the last 10.
tb_top storeset_mix    +test=storeset_mix          Eight static ops with aliasing addresses, 1,200 ops twice. Fewer
                                                   ordering flush requests in the second half. Prints, for each
                                                   half, the ordering flush requests and the ordering cancels per
                                                   1,000 committed loads. A cancelled writeback counts as an
                                                   ordering cancel when it comes 5 or 6 cycles after the address
                                                   issue of an older store that overlaps the load. In every
                                                   top-level and four-hart run, an ordering flush request that names
                                                   a load which has written back no data is an error.
tb_top storeset_burst  +test=storeset_burst        Bursts of 14 to 32 stores whose addresses issue one per cycle
                                                   after as many younger loads of their words have read the cache,
                                                   every op with a PC hash of its own, while the core holds its flush.
                                                   The burst grows by one pair per round and stops at the first round
                                                   that fills the training queue of the store-set predictor (cover
                                                   point mdp_queue_full), because a pair that then finds the queue
                                                   full and not moving fails the assertion a_train_kept. The run
                                                   fails when no burst fills the queue.
tb_top reset_first     +test=reset_first           Resets in mid-traffic with atomics and uncached ops. The first
                                                   dispatch comes in the second cycle after reset and its issue two
                                                   cycles later.
tb_top random_atomic   +test=random_atomic         Sv39 random traffic with atomics, fences and uncached ops, at the
                                                   default, smallest, largest and non-power-of-two builds.
tb_top sb_parallel     +test=sb_parallel,          Twelve committed stores to lines that miss, one line and set each,
                       +sb_lines,                  with the L2 at 40 cycles, from an idle block, while load misses hold
                       +sb_cycles_per_line,        every MSHR open to loads, and after another hart takes the lines of
                       +sb_fixed_cycles,           the entries behind a head whose grant is held. The ownership
                       +sb_open_mshrs              requests must be outstanding together, as many as the MSHRs open to
                                                   the SB and the SB entries allow (one fewer in the last two
                                                   variants), and a FENCE w,rw behind the stores must complete within
                                                   the drain time of the interface specification, section 9: one L2
                                                   latency per round of requests plus 2 cycles per line plus 40. The
                                                   load misses add one latency. Every MSHR counts as open to the SB.
tb_top lr_error        +test=lr_error,             An LR whose ReadUnique, or in two rounds its Upgrade of an S copy, is
                       +lr_held_from               refused while the home, as another hart, reads or writes the line in
                                                   a loop that snoops this cache. The LR must end in a load access
                                                   fault, every snoop is answered within 128 cycles, the other hart goes
                                                   on and performs a write soon after, and a new LR/SC pair on the line
                                                   passes. Each refused grant must pulse bus_error_o exactly once with
                                                   its line address. Then a second LR of the held line is sent in 12
                                                   one-cycle steps from 22 cycles before the end of the first LR's
                                                   window, with the line's next ownership request refused and the other
                                                   hart snooping the line in a loop. It must read under the hold or
                                                   fault after it, and the other hart must go on. The run prints the
                                                   held reads that got an error (cover point held_lr_refused).
tb_top amo_error       +test=amo_error             Four AMOs of both widths, two whose ReadUnique and two whose Upgrade
                                                   of an S copy is refused. Each must end in a store access fault with
                                                   tval its own address, without data, and pulse bus_error_o exactly
                                                   once with its line address. A load of the word and an AMO that is not
                                                   refused follow, and the reference model checks that the refused AMO
                                                   wrote nothing.
tb_top lr_head_flush   +test=lr_head_flush         Inside an LR/SC window the head op is flushed and not fetched again:
                                                   an AMO of a missing line once its ReadUnique is sent, a FENCE r,r,
                                                   and an LR of another missing line after 0 to 11 cycles at the head.
                                                   The SC must pass within the window after the AMO and the FENCE. Only
                                                   an LR that has drained asks for its line, and its ReadUnique may
                                                   leave after the flush because it waits in the miss queue, so after
                                                   an LR whose ReadUnique is seen at any time the SC must fail. With no
                                                   ReadUnique the LR may still have drained just before its flush, so
                                                   either result is taken there. The run fails unless some LR drained.
tb_top lr_read_end     +test=lr_read_end,          A second LR of the held line is sent in 16 steps around the end of
                       +lr_read_allowance          the window while another hart's snoop waits on the hold. The snoop
                                                   must be answered by the end of the window plus the 5 cycles of an LR
                                                   to the held line (interface specification, section 5.5) plus the
                                                   snoop latency of an owned line measured in the run. The window is
                                                   counted from the first LR's writeback, which comes after the hold
                                                   starts.
tb_top satp_walk       +test=satp_walk             Address spaces A and B, each with its own ASID and root, map page X
                                                   to different frames. An access to X under A misses, its walk is
                                                   held and the access is flushed. satp moves to B, the walker reads
                                                   B's tables, and satp returns to A without sfence.vma. The walk is
                                                   answered before the return or after it, and the access is a load
                                                   or a store (four rounds). A new access to X under A must walk
                                                   again and reach A's frame. After the store, both frames are read
                                                   back through other pages of A.
tb_top sb_lock_snoop   +test=sb_lock_snoop,        The SB entry of X, a line in M, holds words in both halves of the
                       +sb_beat_from,              line and waits behind an entry whose grant is held. Once that grant
                       +sb_beat_to,                is released, the GrantData of one or three load misses follows so
                       +sb_snoop_from,             that a beat lands from 3 cycles before the first drain cycle of X to
                       +sb_snoop_to                1 after, and another hart writes X from 4 cycles before that cycle
                                                   to 15 after. The four phases take one fill, one fill with seven
                                                   stores, three fills whose beats interleave at random, and three
                                                   fills whose last beats are held for 12 cycles. Snoop data holds
                                                   none or all of the entry's stores (all of them after a retry on the
                                                   lock), X is asked for again when it holds none, and every word is
                                                   read back. The run prints the retries on the drain lock and fails
                                                   when there is none.
tnl_msg                make model                  L1-L2 message model (interface specification, section 9).
tnl_pipe               make model                  Load pipe and store-buffer model (interface specification, section
                                                   9).
=====================  ==========================  ==================================================================

Every top-level test also runs the port assertions, checks each committed load
with the reference model, and at the end drains the block, takes every line
back through the home, compares memory with the reference model and checks
that the free counts are full again and that every committed uncached store
reached the device. In the cycle after nonint_o rises for a store at the ROB
head, the walker port must offer that store's store-type walk, unless a kill or
flush removed the store in the rise cycle. An AMO or SC whose store-type walk
comes later in a window that rose without it fails the same way.

The reference model enters the store of an AMO, and of an SC that passed, in
the cycle nonint_o rises with the op at the ROB head, because the block may
write the line before the op commits. An AMO or SC whose store-type walk has
already raised nonint_o shows no rise when it is performed. From the answer
of its walk until its result, line data of its line that leaves the block
decides. When the data holds every pending store and the op's write, and
fits no state without the write, the op is entered there. Otherwise it is
entered at its result. An AMO write that leaves its word unchanged cannot be
seen in the data, so the value the AMO would have read when such data left is
also accepted as its result, with nothing written. The AMO result must equal
the value the store replaced. An SC may succeed only with an LR of the same
address before it, no SC, kill or reset between them, and no other hart's
write to the line between the LR's read and the SC's entry.

The builds of the top-level testbench are listed below.

=======  ======================================================================
Build    Parameters
=======  ======================================================================
top      default build
top_min  LQ 16, SQ 12, one load pipe, 2 MSHRs, 4 ways (16 KiB), DTLB 16
top_max  LQ 128, SQ 96, three load pipes, 32 MSHRs, 16 ways (64 KiB), DTLB 64
top_odd  LQ 48, SQ 20, 12 ways (48 KiB)
=======  ======================================================================

4 Planned tests
================================================================================

The tests of this section are named by the counterexample or review finding
they come from. Unless a row says otherwise, each is a directed test of the
top-level testbench, run as ``tb_top +test=<name>`` (run ``top_<name>``), in
which other harts are played by the L2 home. Where the cycle of the case
cannot be set from the ports, a test sweeps the delay of its trigger in steps
of one cycle and passes only if at least one step reaches the cover point. The
cover point is judged from the L2 channels and the load results, for example a
snoop answered later than a baseline snoop of the same line, or a change of
outcome between two adjacent steps. drain_from_s also runs with a refused
Grant (``top_drain_from_s_refused``).

Every test of sections 4.1 and 4.2 is written. The make synth rows are
timing reports, and the proof rows are the SymbiYosys proofs of section 8.

4.1 Tests from the protocol models
--------------------------------------------------------------------------------

Each counterexample of the protocol models gives the directed test listed
below. The source names the model and, where there is one, the review finding.

====================  ===============  ============================================================  ==============================
Name                  Source           Stimulus and expected outcome                                 Cover point
====================  ===============  ============================================================  ==============================
snoop_sent_evict      tnl_msg          The block holds a line in E, evicts it and sends the Evict.   snoop to a line whose Evict is
                                       Another hart's ReadShared reaches the home first and the      sent and not yet acknowledged
                                       home snoops the block. The block answers I without data, the
                                       home takes the Evict and then the response, and the other
                                       hart gets GrantData E with the memory data.
snoop_unsent_wb       tnl_msg          The block holds a line in M, the line is captured as a        snoop takes data from the WBB
                                       victim, and RSP is held off so that the WriteBack is not
                                       sent. Another hart's ReadShared makes the home snoop the
                                       block. The response is I with the dirty data, then an Evict
                                       is sent in place of the WriteBack, then WbAck arrives, and
                                       the other hart reads the stored value.
upgrade_takes_data    tnl_msg          The block holds S with an Upgrade in flight. Another hart's   Upgrade answered with
                                       ReadUnique is ordered first, the block answers its            GrantData
                                       SnpInvalidate with I, and the other hart stores. The Upgrade
                                       receives GrantData, and the block installs that data, with
                                       the other hart's value, in M.
upgrade_way_kept      tnl_msg, DR-5    The block holds S with an Upgrade sent, and a miss to         allocation in a set with an
                                       another line of the set allocates while PLRU points at the S  Upgrade pending and PLRU on
                                       way. The S way is not chosen, Grant finds the S copy and the  its way
                                       line becomes M.
request_after_wback   tnl_msg, DR-13   The block evicts an S line and misses on it at once. No       request held for WbAck
                                       request for the line appears on REQ before its WbAck, and a
                                       ReadShared then gets a normal grant.
snoop_on_upgrade      tnl_msg          The block holds S with an Upgrade sent. Another hart's        snoop to a line with an
                                       ReadUnique is ordered first and its SnpInvalidate arrives     Upgrade in flight
                                       before the grant of the Upgrade. The snoop is answered I at
                                       once, and the Upgrade then receives GrantData.
grant_ack_order       tnl_msg          An Upgrade grant is followed by another hart's request for    request of another hart held
                                       the line. GrantAck follows every Grant and GrantData, and     at the home for a GrantAck
                                       the other transaction then proceeds.
corr_s2_invalidate    tnl_pipe         Line Y is valid. The younger load L1 reads Y in S2 in the     invalidation or eviction in
                                       cycle Y is evicted or invalidated, another hart writes Y,     the cycle a load of the line
                                       and the older load L0 misses, refills and reads the new       is in S2
                                       value. A flush request with cause 1 names L1, which then
                                       returns the new value. Needs the load-load search.
corr_marked_load      tnl_pipe         As corr_s2_invalidate, with the invalidation after L1 has     younger marked load flushed
                                       executed. The same flush request is expected. Needs the
                                       load-load search.
drain_spin_snoop      tnl_pipe, DR-4   Line X is in M with the SB head part way through its drain,   snoop data holds some but not
                                       a load to the same bank issues every cycle, and               all stores of the drain
                                       SnpInvalidate to X arrives. The snoop is answered with the
                                       stores drained by then, in program order, and the watchdog
                                       never fires. With no fill beat to its banks and no other
                                       coherence operation on its set, the head leaves within 9
                                       cycles of first holding its line.
drain_snoop_wait      tnl_pipe         As drain_spin_snoop, with the snoop arriving before the head  as drain_spin_snoop, with no
                                       has been refused 8 times. With no fill beat to the banks the  fill beat
                                       head still needs, the snoop is answered at most one cycle
                                       later than a snoop of the line with no stores.
first_drain_write     tnl_pipe, DR-21  X has just been granted M, the head has not started, and a    coherence operation on the
                                       load to the same bank is in S1. A victim capture or snoop of  head's set before its first
                                       X comes in the cycle of the first drain write. The drain is   granted write
                                       refused in that cycle, the head requests X again and writes,
                                       and the home sees the store in the final value.
lock_between_entries  tnl_pipe         Two SB entries for X, the second made by a store that         snoop performed between the
                                       commits while the first drains, X in M, and SnpInvalidate to  drains of two entries of one
                                       X while entry 0 drains. The snoop is performed after the      line
                                       last write of entry 0 and before entry 1 writes, and entry 1
                                       then requests X again.
head_rerequest        tnl_pipe, DR-5   An SB entry gets M by its early ReadUnique, and a             head loses its line before its
                                       SnpInvalidate or another agent's write takes X before the     first write
                                       first write. The head sends ReadUnique again through the
                                       reserved MSHR and drains. In a fourth round 24 load misses
                                       to the set of X complete while the head waits, and X is
                                       neither evicted nor asked for again.
miss_at_fill_end      tnl_pipe         A load to Y misses in S2 in the cycle the fill of Y           miss meets its fill
                                       completes. The load replays at once (MISS_RETRY) and
                                       completes.
drain_from_s          tnl_pipe         The SB head has its line X in S. No drain write happens       SB head waiting on an Upgrade
                                       before the Grant of the Upgrade, and the line is then M.
sb_lock_snoop         tnl_pipe         X is in M and the SB head holds words in both halves of X. A  snoop retried on the SB drain
                                       fill beat refuses one half in the head's first drain cycle,   lock of its set, with no
                                       and SnpInvalidate to X enters the coherence pipe in the next  atomic entry in the SB and no
                                       cycle. The snoop is retried on the lock, its response holds   atomics lock on the set
                                       every store of the head, and the home sees them all.
====================  ===============  ============================================================  ==============================

4.2 Tests from the design review
--------------------------------------------------------------------------------

Each finding of the Tonbridge-LSU design review whose cover needed a test of
its own gives the test or run listed below. DR-4, DR-5 and DR-13 are covered by the
tests of section 4.1, and the first part of DR-21 by first_drain_write. DR-6
is covered by atomic_kill, io_random and io_reset, DR-16 by spinlock, FR-1 by
fr1, FR-2 by fr2 and FR-3 by tput_miss.

====================  ======  =================================================================  ==================================
Name                  Source  Stimulus and expected outcome                                      Cover point
====================  ======  =================================================================  ==================================
forwarding_proof      DR-1    SymbiYosys proof at the proof configuration that per-byte          load taking bytes from two stores
                              forwarding is correct, with its depth stated (fv_sq_fwd,           while a third older store is
                              section 8).                                                        unresolved
mp_fence              DR-3    MP litmus test with fence r,r on the reader under random           reader's younger load issued while
                              latencies. The outcome y=1, x=0 fails.                             its older load is still missing
alloc_proof           DR-9    SymbiYosys allocation proof at LQ 4 and SQ 4, with its depth       dispatch into a partly full queue
                              stated (fv_free, section 8).
synth_pmp             DR-11   make synth at PMP_ENTRIES 16 and 64. No negative slack on the S2   timing report of both PMP paths
                              PMP compare or the S3 apply.
mdp_training          DR-14   make synth macro count, and a unit test of predictor training      lookup that meets a training write
                              against lookups. Needs the predictor.
amo_sc_search         DR-17   An AMO and an SC whose addresses resolve after a younger           AMO or SC search that flags a load
                              overlapping load executed. A flush request names the load. Needs
                              atomics.
sfence_after_stores   DR-18   sfence.vma presented right after stores commit, while they are     sfence.vma waiting with the SB
                              still in the SQ. sfence_ready_o rises only once the SB is empty    empty and committed stores in the
                              and no committed store is left in the SQ.                          SQ
draining_line_loads   DR-21   Loads to every word of a line while the SB head drains it. Each    load reading a row in the cycle
                              load returns the stored bytes and never the old word.              the drain writes it
dcache_same_row       DR-21   A tb_dcache phase in which a load reads a row in the cycle a       same-row read and write in one
                              drain writes it. The load receives the old word, and a load one    cycle
                              cycle later the new one.
victim_waiting_full   3.8     tb_dcache victim choices and probes with DCACHE_WAYS - 1 waiting   victim choice refused for waiting
                              ways (tnl_tb_cover_coh.sv). Unanswered choices and probes of S     ways, a kept way taken, a probe of
                              lines retry, and granted choices with every way kept or waiting    S refused (victim_waiting_full,
                              take a kept way when the head does not hold its line.              victim_kept_way,
                                                                                                 probe_waiting_full)
====================  ======  =================================================================  ==================================

4.3 Tests of interface rules
--------------------------------------------------------------------------------

Each rule of the interface specification named below has a directed test,
run on the builds of the last column (``top_<name>``, ``top_min_<name>`` and
``top_max_<name>``). The section column gives the section of the rule.

====================  =========  =================================================================  =====================
Name                  Section    Stimulus and expected outcome                                      Builds
====================  =========  =================================================================  =====================
io_window             6.1        One to four 8-byte stores to lines held in M and an aligned        top, top_min, top_max
                                 8-byte I/O load, dispatched together in Bare mode, with every op
                                 committed as soon as it completes (16 rounds). nonint_o must rise
                                 exactly once for each I/O load, stay high up to the cycle in
                                 which the load commits and be low two cycles later, and the
                                 ReadNoSnoop must be offered at least 3 cycles after the rise. The
                                 device data is checked. Prints the rounds that met the rule and
                                 the cycles from the rise to the ReadNoSnoop.
fault_not_kept        3.6        In Sv39 S mode a load, a store, and a load and a store that miss   top
                                 on one walk, each to a page whose leaf PTE is invalid, must end
                                 in the page fault of their own access type (13 or 15), the pair
                                 with one walk. The PTE is then made valid without sfence.vma, and
                                 the same accesses must walk again and complete without an
                                 exception, with their data checked.
sb_one_set            9          4, 7, 8, 12 and 16 committed stores to lines 4 KiB apart (one      top, top_max
                                 set, none in the cache) from an idle block, then FENCE w,rw. The
                                 home grants each request 40 to 80 cycles after it in four rounds
                                 of each N and 40 cycles after it in a fifth, with beats back to
                                 back and each WbAck 40 cycles after its victim. Each round takes
                                 an empty set, and two more rounds at 40 to 80 cycles store to new
                                 lines of the set that the round before has filled with dirty
                                 lines. The FENCE must complete within L + 5 x N + 40 cycles of
                                 the first store's commit for N up to DCACHE_WAYS + 4, and within
                                 A x L + 5 x N + 40 above, with A = ceil(N / (DCACHE_WAYS - 1)),
                                 where L is the longest REQ to first GrantData beat of the round.
                                 No line may be requested twice. Once a set is no longer used,
                                 every line is taken back and each store's bytes are compared in
                                 the L2. Prints N, L, the drain, the bound and PASS or MISS for
                                 each round.
sb_set_loads          3.8, 9     Rounds of 24 committed 8-byte stores to lines 4 KiB apart (one     top
                                 set, none in the cache), then 8-byte loads to 16 other lines of
                                 that set, with new lines in every round, no snoops and the home
                                 at 20 to 80 cycles. The reference model checks every load, and
                                 no line of a store may be requested twice in the run. Run
                                 top_sb_set_loads_fixed repeats it with the home at 20 cycles, and
                                 top_sb_set_loads_all_lines adds that no line at all may be
                                 requested twice. Run top_sb_set_loads_sv39 repeats the pattern in
                                 Sv39 over lines of two sets with a slow home (100 to 200 cycles
                                 to the first beat). Prints the cycles of each round, the longest
                                 GrantAck time after the last beat and the lines of stores and of
                                 loads requested twice.
store_walk_kill       3.6, 5.3   In Sv39 a load fills the DTLB with a page whose A bit is set and   top, top_min, top_max
                                 D clear, and a store to the page at the ROB head walks with the
                                 store access type while the walker refuses the request for 20
                                 cycles. The core wants an interrupt kill, or a flush from the
                                 store, 1 to 6 cycles after the request is first offered (12
                                 cases), and an AMO runs once with each. The core holds either
                                 while nonint_o is high, and the op is not fetched again. D must
                                 be set only for an op that commits, a store- or AMO-type request
                                 must be offered only after a cycle with nonint_o high, nonint_o
                                 must stay high until the op commits, and a refused request must
                                 keep its access type. Prints the ops performed and removed and
                                 the cycles of held kills and flushes.
refusal_load          3.9        Two stores of a line, the second over the upper half of the        top
                                 first, wait in the SB on an ownership request refused by
                                 GrantData or by Grant. A load of their word is released at
                                 dispatch from 2 cycles before the release of the refused grant to
                                 12 after it (30 rounds). The reference model checks each value.
                                 The run prints the loads dispatched before, in and after the
                                 pulse cycle and the ones that read the dropped stores, and fails
                                 unless each of the three cases is reached.
walk_atomic_snoop     3.6, 5.3   In Sv39 an AMO after a load of its word, or an SC after its LR,    top
                                 is the only op of a page with A set and D clear, so it walks with
                                 the store type at the ROB head. A first op of each kind runs
                                 alone and gives the cycles T from the answer of its walk to its
                                 result. Another agent's write to the word is then queued at the
                                 home from T - 20 to T + 4 cycles after the answer, and the op's
                                 commit is held until the write is done (25 rounds of each kind).
                                 The reference model checks the line data, the result, the SC's
                                 reservation and final memory, and D must be set. The run prints
                                 T, the ops whose line the snoop took after their write (and of
                                 these the ones answered before the result), and the ops that
                                 asked for their line again after the snoop, and fails unless the
                                 first case is reached for an AMO and for an SC.
store_walk_younger    3.6        In Sv39 two to four stores to pages with D clear, half of them     top, top_min, top_max
                                 with a DTLB entry holding D clear and half missing, reach the ROB
                                 head in turn while younger loads to 32 other pages miss the DTLB
                                 (96 rounds). The walker answers after 3 to 40 cycles and holds
                                 ready low at random. When a store becomes the oldest op the walks
                                 out are answered one a cycle from the highest ID down, and a held
                                 younger load is let go among those answers. Loads are checked by
                                 the reference model and D must be set for every store. The run
                                 prints the store windows, those in which a younger miss took a
                                 walk slot in the cycle before nonint_o rose, and of these the
                                 ones with a lower slot than the store's, and fails when there is
                                 none of the last.
held_grants           3.8        Committed 8-byte stores to H and to DCACHE_WAYS - 2 more lines of  top, top_max
                                 one set (4 KiB apart, none in the cache), then, once those lines
                                 are installed, loads of L1, Y and X of that set, with the home at
                                 10 to 50 cycles. The home withholds the grants of H and L1 until
                                 the block has sent the GrantAcks of Y and X, as another hart that
                                 holds H and L1 unacknowledged would. The held grants must go out
                                 within 3,000 cycles of their due cycle, and the reference model
                                 checks every load and final memory. Prints the REQ, grant and
                                 GrantAck cycles of each line.
held_grants_loads     3.8        Loads of DCACHE_WAYS lines of one set, then of Y and X of that     top
                                 set. The grants of the first DCACHE_WAYS lines are withheld until
                                 the GrantAcks of Y and X. Checks as in held_grants.
====================  =========  =================================================================  =====================

5 Not covered
================================================================================

The items below are not covered by any test or model yet.

* Two or more lines with two or more caches in the message model.
* Starvation under every schedule, which the models bound only through the
  two limits of the pipeline model.
* The MSHR snoop-race proof of the requirements (section 8).
* A held LR read that gets an error at the top level (cover point
  held_lr_refused). A held read makes no ownership request, and a refused
  ownership request is the only error an atomic SB entry returns, so
  lr_error cannot reach it from the ports. The release of the lock after such
  an error runs in tb_amo only.
* Whether a store committed behind others still in the SQ was dropped by a
  bus error pulse, when the SQ free count had not yet shown it gone. The
  random runs hold such stores in doubt (section 6.3).
* Four-hart runs refuse no uncached read, and only mp_random_io_error refuses
  uncached writes.
* Another agent's write between the write and the result of a walk-window AMO
  or SC. In walk_atomic_snoop the snoop that takes the line after the op's
  write is answered 1 to 3 cycles after the result, so at the top level only
  a write between the result and the commit is reached. The earlier window is
  checked by core_check alone.

6 Four harts
================================================================================

The four-hart testbench in dv/mp/ places four ``tnl_top`` instances of one
build behind the L2 home of the top-level testbench, which serves them on four
sets of channels. Each hart is driven by its own core model with random issue
order, random dispatch group sizes, random flushes of ops younger than the head,
kills while ``nonint_o`` is low, and traps on the access faults of refused
grants. Translation is Bare in M mode, so a
physical address is the virtual one. Every committed op is logged as an event,
and at the end of a run an RVWMO axiom checker decides whether the events of all
four harts form a legal execution. The checker, the core model and the litmus
programs were written from the Tonbridge-LSU interface specification and the
RISC-V memory model, without the RTL.

6.1 Files
--------------------------------------------------------------------------------

The files of the four-hart testbench are listed below.

========================  ==========================================================================
File                      Contents
========================  ==========================================================================
tb_mp.sv                  top module with four harts, each with its signal bundle and the port
                          assertions of tnl_tb_sva.sv
tnl_mp_pkg.sv             package of the classes below
tnl_mp_event.svh          committed event of one hart, and the reference AMO arithmetic
tnl_mp_hart.svh           core model of one hart for loads, stores, AMO, LR, SC and FENCE
tnl_mp_ref_model.svh      reference model of the home with the refusal rules of section 6.3
tnl_rvwmo_checker.svh     RVWMO axiom checker
tnl_rvwmo_selftest.svh    known legal and illegal executions fed to the checker
tnl_litmus.svh            litmus programs with their forbidden and relaxed outcomes
tnl_mp_env.svh            environment, line-image monitor, random and litmus runs
checker_bugs.tsv          deliberate test bugs for the checker
run_checker_bug.sh        applies a deliberate test bug to a copy of rtl/ and runs its test
========================  ==========================================================================

6.2 Events and coherence order
--------------------------------------------------------------------------------

A hart logs each op when it commits. A load, LR or AMO records the bytes it
read, from the writeback. A store, an AMO and an SC that returned 0 record the
bytes they wrote. The AMO value is computed by the reference arithmetic from
the value read and the operand (the low 32 bits for .w). A FENCE records its
predecessor and successor sets, and every op its aq and rl bits. Store data is
drawn per byte so that the first 255 writes to a byte all differ from each
other and from its initial value, which lets a read name the store it returned.
An AMO result is not drawn, so it can equal a fresh value of a later store to
the same byte. The random runs keep every byte under 250 writes.

The coherence order of each byte is taken from the line images that leave the
harts on RSP (WriteBack and snoop responses with data), in the order the home
accepts them. Between two images of a line only its owner writes it, so an
image places every store of its hart to that byte up to the youngest one whose
value it holds, in program order. A store is written whole, so it is taken as
the source of a byte only when the image holds its other bytes in that line as
well, or a younger pending store of the hart may have overwritten them. A
matching AMO result in the line would otherwise place a later store before it
drained (design review, DR-38). A byte that holds neither that value nor the
last value placed is a coherence violation, and a committed store that no image
ever holds is a lost store. At the end every line is swept back to the home,
and its final memory must equal the last store of each byte.

6.3 Axioms
--------------------------------------------------------------------------------

Each byte a hart reads is given the latest store in coherence order that
carries its value and that the read may return: not older than what the hart
last read or wrote at that byte, older than its own next store there, and, for
a store of another hart, out of its writer before the read. The rules and the
name a violation is reported under are listed below.

==============================================  ================================================================
Reported as                                     Rule
==============================================  ================================================================
load value                                      the value read was written by no store and is not the initial
                                                value, or it left its writer after the read
coherence (read after access)                   a read returns an older store than the hart already read or
                                                wrote at that byte (CoRR, CoWR)
coherence (read before own store)               a read returns a store placed after the hart's own later store
                                                (CoRW)
coherence (store after access)                  a store is placed before an access of its own hart that precedes
                                                it (CoWW)
coherence order                                 a line image holds a value out of the order above
lost store                                      a committed store never reached memory
AMO atomicity                                   a store lies between the read and the write of an AMO
LR/SC atomicity                                 a store of another hart lies between the store an LR read and
                                                the write of its successful SC, or such a store left its hart
                                                before the op ahead of the SC committed
SC reservation                                  an SC passed without an LR before it, to another word, or after a
                                                kill
global memory order (co, rfe, fr, ppo cycle)    co, rfe, fr and preserved program order form a cycle, printed
                                                with each edge
final memory                                    the home holds another value than the last store of a byte
==============================================  ================================================================

When the graph has no cycle, the checker adds the order of each hart's stores,
AMOs and passing SCs and looks again. A cycle then means that stores of one
hart reached memory out of program order, which RVWMO allows, and it is printed
as a note. Store-buffer merging causes it: a store joins an older entry of its
line past entries of other lines. Preserved program order contains the same-address rules (a later store, and a
later load that returns another store), a load that returns the hart's own AMO
or SC, FENCE sets (R, W, I, O, and FENCE.TSO as R to RW and W to W), aq, rl,
RCsc between annotated AMO, LR and SC, an LR to its SC, and two I/O accesses of
one hart. The syntactic dependency rules are not needed, because the core model
issues every op with a base that depends on no load. Misaligned accesses are
not generated, because the memory model lets them split into parts that the
checker would order as one event.

The random runs refuse grants of the home at 5 per mille, and
mp_random_grant_error at 20 per mille (``+grant_error=<per mille>``). The
core model and the checker account for each refusal as listed below.

==============================  ============================================  ==============================================
Refused grant                   Made when                                     Outcome taken
==============================  ============================================  ==============================================
GrantData with error for a      at the rate                                   A load of the hart to that line, dispatched
ReadShared                                                                    before the grant arrived and completed after
                                                                              it, may take a load access fault (cause 5,
                                                                              tval its address). The load leaves no event
                                                                              and is fetched again after the trap.
GrantData or Grant with error   stores of the hart to the line are pending,   bus_error_o must pulse once with the line
for store-buffer ownership      none of them is in doubt, and no AMO or LR    address, after the refused grant has reached
                                of the hart waits on the line                 the block. The pulse drops every pending
                                                                              store of the line that reached the store
                                                                              buffer before the pulse cycle, whatever its
                                                                              entry, and keeps every store committed in
                                                                              that cycle or later. A dropped store is
                                                                              taken out of the coherence order and the
                                                                              lost-store rule. A later load of the hart
                                                                              dispatched before the pulse cycle may
                                                                              still return its bytes, when it is the
                                                                              youngest older store to the byte, and one
                                                                              dispatched in that cycle or later never
                                                                              does.
GrantData or Grant with error   no store of the hart is pending for the       The op must complete with a store access
for an AMO or LR                line, no pulse for the line is due, and the   fault (AMO, cause 7) or a load access fault
                                AMO or LR at the ROB head has issued and      (LR, cause 5), tval its address, without
                                names the line, so the request is its own     data, without raising nonint_o and without
                                                                              writing the line. It leaves no event and is
                                                                              fetched again. bus_error_o must pulse exactly
                                                                              once with the line address, and the pulse
                                                                              drops no store.
WriteAck with error for a       mp_random_io_error only, at the rate of       bus_error_o must pulse exactly once with the
WriteNoSnoop                    ``+io_error=<per mille>``                     address of the write. The store has
                                                                              committed, so the device log still holds it
                                                                              once, in program order, and the device keeps
                                                                              its old bytes.
==============================  ============================================  ==============================================

Any other access fault fails the run. A committed store reaches the store
buffer as it commits when no other committed store is left in the SQ.
Otherwise the SQ free count shows when it has gone. The SQ hands stores on in
commit order, so the committed ops still in the SQ are the youngest, and their
number is SQ_ENTRIES less the free count and the entries of ops not yet
committed. A store committed before a pulse that the free count has not yet
shown gone may have been dropped or kept, and the ports do not tell which. The
reference model holds such stores in doubt, in commit order, and settles how
many were dropped from the next load of their bytes or line data holding
them, or as dropped at the end of the run. A grant of a line with stores in
doubt is not refused. An AMO or SC write is made in the cache and is never
dropped. An ownership grant without error that reaches the hart between a
refusal of its line and the pulse fails the run, because the stores written
in between cannot be told from the ports. An AMO or LR faults
only on the refused grant of its own request, and a refused fill of its line
for a load gives it no fault. An SC is never refused, because it writes under
the held line and sends no request. Uncached reads are not refused in
four-hart runs. Every random run prints a ``MEASURE grant errors`` line with
the count of each kind, the dropped stores, the bytes read from them, the bus
error pulses and the faults, and fails when no grant was refused. A
``MEASURE refusal doubts`` line gives the pulses that left stores in doubt,
the doubts settled and the store bursts. A run given ``+grant_error`` also
fails unless every kind was made and a store was dropped. A run given
``+burst=<per mille>`` turns that share of its stores into bursts of 3 to 8
stores to one line, split now and then by a FENCE R. A run given
``+io_error`` prints a ``MEASURE uncached write errors`` line and fails when
no write was refused.

When a run stops on an error, the checker still judges the events logged so
far. It then leaves out the lost-store and final-memory rules and every read
that may have returned a store of the hart's own that had not left it yet.

6.4 Runs
--------------------------------------------------------------------------------

The runs of dv/tests.mk are listed below. Each prints its iteration or op
count in the log.

=====================  ===========  ==============================  ==========================================================
Run                    Build        Plusargs                        Stimulus
=====================  ===========  ==============================  ==========================================================
mp_rvwmo_selftest      default      +test=rvwmo_selftest            18 hand-built executions, 4 legal and 14 illegal, each of
                                                                    which must be judged as given
mp_rvwmo_alias         default      +test=rvwmo_selftest_alias      one legal execution in which an AMO result equals a later
                                                                    fresh store value, which the checker must allow
mp_random              default      +test=random +ops=1500          per hart: loads and stores of 1 to 8 bytes, AMO of every
                                                                    op, LR and SC pairs, FENCE, aq and rl, on six hot lines in
                                                                    random sets, twenty lines of one set and four private
                                                                    lines, with L2 latency 3 to 60 cycles, channel stalls and
                                                                    grants refused at 5 per mille (section 6.3)
mp_random_grant_error  default      +test=random +seed=3            as mp_random with grants refused at 20 per mille, each
                                    +ops=1500 +grant_error=20       kind of refusal required
mp_random_refusal      default      +test=random +seed=5            as mp_random_grant_error at 40 per mille, with one store
                                    +ops=1500 +grant_error=40       in five turned into a burst of 3 to 8 stores to its line
                                    +burst=200                      (section 6.3)
mp_random_plain        default      +test=random_plain +ops=1500    the same with loads and stores only
mp_min_random          smallest     +test=random +ops=1000          as mp_random at LQ 16, SQ 12, one pipe, 4 ways, 2 MSHRs,
                                                                    DTLB 16
mp_max_random          largest      +test=random +ops=1000          as mp_random at LQ 128, SQ 96, three pipes, 16 ways, 32
                                                                    MSHRs, DTLB 64
mp_random_io           default      +test=random_io +ops=1000       as mp_random with one op in twenty an uncached load or
                                                                    store, checked against the device log for exactly once
                                                                    and program order
mp_random_io_error     default      +test=random_io +seed=4         as mp_random_io with WriteNoSnoops refused at 60 per
                                    +ops=1000 +io_error=60          mille (section 6.3)
mp_counter_lrsc        default      +test=counter_lrsc              each hart adds 1 to one counter 25 times with an LR/SC
                                    +iterations=25                  retry loop, without flushes or kills. The counter must
                                                                    end 100 higher, and no increment may fail 100 times in a
                                                                    row.
mp_counter_amo         default      +test=counter_amo               the same with amoadd.d and random aq and rl, mixed with
                                    +iterations=25                  loads of the counter
mp_amo_owned_snoop     default      +test=amo_owned_snoop           hart 0 owns a line in M long past its fill and runs amoadd.d
                                    +iterations=16                  on it while hart 1 stores to the same word. The home holds
                                                                    hart 1's SnpInvalidate of hart 0 and releases it from 8
                                                                    cycles before to 7 cycles after the point where a first
                                                                    AMO alone raised nonint_o. The checker's AMO atomicity rule
                                                                    judges the run, and some snoop must be taken within two
                                                                    cycles of the AMO's read.
mp_cross_held          default      +test=cross_held                two pairs of harts in two sets per round. In a pair, A
                                    +iterations=12                  commits 8-byte stores to H and to DCACHE_WAYS - 2 lines P
                                                                    of one set and loads L1 once the P lines are installed,
                                                                    and B does the same with Y, its own P lines and X. A then
                                                                    loads Y and X and B loads H and L1. The home starts H and
                                                                    L1 for B first and Y and X for A first, so each hart is
                                                                    granted two lines while its set is kept or reserved and
                                                                    the other's requests wait for its GrantAcks. Once the
                                                                    stores have drained, each hart loads the other's head line
                                                                    again. Pairs, roles, start offsets and L2 latency (10 to
                                                                    60 cycles) change per round. Some pair must reach the
                                                                    state in which both harts hold such grants at once, the
                                                                    checker judges every load, and the run prints the longest
                                                                    wait of a request behind another hart's GrantAck.
mp_max_cross_held      largest      +test=cross_held +iterations=6  as mp_cross_held with 16 ways and 14 P lines per hart
mp_litmus_<name>       default      +litmus=<file>                  the litmus test of dv/tests/cases/litmus/<name>.litmus
                                    +iterations=30 +instances=6     (section 6.5), 30 instances, six at a time
mp_litmus_2p2w_long    default      +litmus=<file> +iterations=48   2+2W with 48 instances, which makes the drain after the
                                    +instances=6                    last batch long
=====================  ===========  ==============================  ==========================================================

The four-hart builds are compiled with C++ -O1. A random run of 300 ops per
hart took 4.4 s at -O1 and 28 s at -O0 on the same loaded machine, and the
compile takes longer in return.

Every run also keeps the checks of the L2 home on all four ports and the port
assertions of each hart.

6.5 Litmus tests
--------------------------------------------------------------------------------

The litmus tests are files in dv/tests/cases/litmus, read by the four-hart
testbench at run time and described, with their format, in the README of that
folder. Their expected outcomes come from the RVWMO memory model and its
litmus tests, never from the design. There are 40 files: MP, SB, LB, IRIW, 2+2W
and CoRR, each plain, with the fences that forbid the relaxed outcome (also
fence.tso) and with AMOs or aq and rl where the pattern allows, and WRC, ISA2,
R, S, CoWW, CoRW, CoWR, CoRR with two writers, and an LR/SC atomicity test.

A run takes 30 instances of its test, six at a time on disjoint locations, and
each hart interleaves its part of every instance at random. Locations take new
lines in random sets, and one in five shares a line with an earlier location.
The L2 latency of a batch is drawn from 3 to 60 cycles. Before each batch every
location is given a starting state: read at random by some harts, shared by
every hart, owned in M by a hart that writes it, untouched, or evicted. In one
instance in four a hart's first read misses while its later loads hit, which is
the load-load reordering that the relaxed outcomes of MP, IRIW, WRC and ISA2
need. Harts start within four cycles of each other or spread over up to 40
cycles plus three latencies, a hart may send no L2 request for a while after its
start, and a hart may first store to the free half of a location so that a
later store can merge ahead of an earlier one. The weights and the plusargs
that fix each choice are in the README of the litmus folder. A register reads 0
for the initial value and n for the write named n. After the last batch the run
waits until the home has seen no request for 400 cycles, then drains, and final
values are taken from the coherence order. A forbidden outcome, a value that
matches no write and an unreadable file each fail the run. The first relaxed or
forbidden outcome of a run is printed with the placement of its instance.

6.6 Deliberate test bugs
--------------------------------------------------------------------------------

dv/mp/checker_bugs.tsv holds deliberate test bugs, each a one-line change that
is applied only to a copy of rtl/, with the run that must catch it and the
text its failing log must hold. ``make mp-checker-bugs`` (outside CI) places
every row in one copy of rtl/ and chooses one per run with
``+checker_bug=<id>``, so the four-hart model is built once. The copy's
assertion macros are emptied, so only the testbench, the home, the reference
model and the checker can catch a row. A row is applied at its line, or at the
one line that reads as its old text, and may carry plusargs for its run. A
catch counts only when the same run, with the same plusargs, passes on that
copy with no row chosen. A row whose expected text is "no effect" plants a
fault that a second mechanism of the design hides. It counts as such only
while its run passes, and its reason is given below. The rows and the result
of the last full run of the target are listed below.

======  =====================================================  ======================  ==================================
Row     Fault                                                  Run                     Result
======  =====================================================  ======================  ==================================
b1      the store buffer never sees line events                mp_litmus_2p2w          caught by the home, and the
                                                                                       checker reports a lost store
b2      the load queue never sees line events                  mp_random_plain         caught (coherence)
b3      the load-load search disabled                          mp_random_plain         caught (coherence)
b4      FENCE does not wait for its predecessor set            mp_litmus_sb_fence,     caught (forbidden outcome)
                                                               lines shared, tight
                                                               start, one instance
b5      SC passes without its reservation                      mp_random               caught by the home (a snoop
                                                                                       answered with data from S)
b6      an AMO never raises nonint_o                           mp_random               caught (coherence order)
b7      an atomic drops its line lock between read and write   mp_amo_owned_snoop      see below
b8      aq ignored on AMO and LR                               mp_litmus_iriw_aq,      caught (ppo acquire cycle)
                                                               ordered, tight start,
                                                               one instance
b9      an AMO or SC with rl skips the drain                   mp_litmus_mp_rlaq       no effect
b10     drained ignores the store buffer                       mp_litmus_sb_fence, as  caught (forbidden outcome)
                                                               b4
b11     a load takes data from a younger store                 mp_random_plain         caught (coherence)
b12     an I/O load performed in the pipe                      mp_random_io            caught (I/O order)
b13     an I/O entry left open for merging                     mp_random_io            no effect
b14     an I/O store merges into a live I/O entry of its line  mp_random_io            caught (I/O device log)
b15     aq ignored on an SC                                    mp_litmus_sb_sc_aqrl,   caught (forbidden outcome)
                                                               as b4
======  =====================================================  ======================  ==================================

The last full run printed 12 caught, 1 not caught, 0 not applied and 2 with
no effect, so the target fails on b7. The reasons for the rows that are not
caught are listed below.

* b7: the row now runs mp_amo_owned_snoop, whose AMO line is held in M long
  past its fill, so no post-fill hold covers the AMO. Run alone with
  dv/mp/run_checker_bug.sh on the revision that added the miss queue, the row
  was caught by the checker's AMO atomicity rule. Under mp_counter_amo it was
  missed, because the AMO's read, operation and write fit in the post-fill
  hold that the MSHRs start when the AMO's line is installed.
* b9: rl is read nowhere in the design. Every AMO, LR and SC waits until
  drained whatever its bits, and the store buffer takes an atomic only when it
  is empty, so no one-line change can remove the release order.
* b13: every I/O store closes its entry and a closing store never merges, so
  the line that the row changes is redundant. b14 removes both rules.
* b5 is caught by the home and not by the checker's atomicity rule, because the
  SC writes its held way without owning the line and the other hart's store
  stays in that hart's cache, where the line images cannot show it.

6.7 Results
--------------------------------------------------------------------------------

``make test`` prints the outcome table of every litmus run (lines starting
``LITMUS``) and, after the summary, one table of all of them written by
dv/mp/litmus_table.py, with each outcome marked allowed, relaxed or forbidden
and each relaxed outcome marked seen or not seen. In the last run of ``make
ci`` no forbidden outcome was seen in the 42 runs. Relaxed outcomes were seen
in 2+2W, R and SB, and not in IRIW, ISA2, LB, MP, MP with a writer-side fence,
S, SB with fence.tso, WRC and the 2+2W run of 48 instances. Section 6.8 gives which of these the block can
produce at all. Runs with fixed placement, made on the revision before the
store-buffer ownership and snoop changes, showed more of them: IRIW gave its
relaxed outcome in 4 of 30 instances with ``+warm=ordered +start=tight
+hold=1000 +instances=1``, and 2+2W in 2 of 48 instances of
mp_litmus_2p2w_long. The event counts of the checker are printed for every
random run.

The RVWMO checker found no violation in the random and counter runs of this
revision. The random runs refused grants at 5 per mille, mp_random_grant_error
at 20 (79 refused, 55 stores dropped) and mp_random_refusal at 40 with bursts
of stores to one line (140 refused, 148 stores dropped). Both counter runs
reached 100 of 100.

6.8 Relaxed outcomes in this block
--------------------------------------------------------------------------------

Two properties of the block decide which relaxed outcomes it can show. Loads
to different lines are performed out of order, because the load-load search
flushes only younger loads of the same line. Stores of one hart reach memory
in program order, except that a store joins an older open entry of its line in
the store buffer. Whether each relaxed outcome can occur, and the timing that
produces it, is listed below. The outcomes allowed by RVWMO that the block
cannot produce are a property of the design, not a gap of the stimulus.

==============  =========  ======================================================================
Pattern         Can occur  How
==============  =========  ======================================================================
MP              yes        The reader's later load of x hits a shared copy before the writer's
                           Upgrade of x reaches the home, while its earlier load of y misses and
                           reaches the home after the writer's ReadUnique of y. A store merged
                           into an older entry of y's line gives it from the writer's side.
MP + fence.w    yes        As MP. The writer's fence does not order the reader's loads.
IRIW            yes        Both readers reorder as in MP in the same instance. Each holds its
                           second line in S and misses on its first.
WRC             rarely     The third hart's load of y must come at least one L2 round trip and
                           a snoop after its load of x, which needs that miss to wait for an
                           MSHR.
ISA2            rarely     As WRC, with two round trips between the third hart's loads.
2+2W            yes        Only by store merging: each writer needs an unowned older store on
                           the line of its second location when the instance starts.
SB, R, S        yes        A load performs while an older store waits in the store buffer.
SB + fence.tso  no         FENCE.TSO is executed as FENCE RW,RW, so it drains the store buffer
                           and holds back younger loads.
LB              no         The block never performs a store before an older load.
==============  =========  ======================================================================

7 Trace replay
================================================================================

Trace replay runs small RISC-V programs on an instruction-set simulator and
replays every load and store they make through ``tnl_top``. Spike is not
available as a package, so the simulator is QEMU's RISC-V CPU through the
Python package unicorn (2.1). The programs are freestanding C, built with
Debian's riscv64-unknown-elf-gcc for RV64IMAFD without the C extension and
linked at 0x8000_0000, which the testbench maps as cacheable memory in Bare
mode and M mode.

7.1 Trace files
--------------------------------------------------------------------------------

``dv/trace/gen_trace.py`` loads the program, runs it to its ``ebreak``, and
writes one trace file with a header naming itself and the commands used. It
decodes each memory instruction for its size, extension and kind, and takes a
load's value from the destination register after the instruction, so the
simulator's own sign extension and NaN-boxing are compared. Each AMO, LR and SC
is one record with its ordering bits, and each FENCE, FENCE.TSO and FENCE.I is
one record. The generator checks the memory word each AMO leaves against its
own RV64A arithmetic, and each SC's status against whether it wrote, and stops
with an error on a difference. A memory access made by an instruction that it
did not decode also stops the run. The records are listed below. Addresses and
values are hexadecimal.

======  ====================================================  ==================================================
Record  Fields                                                Meaning
======  ====================================================  ==================================================
I       line address, 64 bytes                                line contents before the program starts
L       index, pc, mnemonic, address, size, ext, value        load result in the register (ext ``z``, ``s``
                                                              or ``f`` for zero, sign or NaN-box)
S       index, pc, mnemonic, address, size, ``-``, value      bytes written, in the low ``size`` bytes
A       index, pc, mnemonic, address, size, order, data,      AMO, LR or SC. Order is ``-``, ``aq``, ``rl`` or
        old, result                                           ``aqrl``. Data is the AMO operand or the SC data,
                                                              old is the memory before the instruction, and
                                                              result is the register value (for SC 0 on
                                                              success, 1 on failure).
B       index, pc, mnemonic, predecessor set, successor set   FENCE, FENCE.TSO or FENCE.I, with each set written
                                                              as letters of ``iorw`` (``-`` when empty)
F       line address, 64 bytes                                line contents when the program ends
E       instructions, loads, stores, atomics, fences          end of file, with the counts for a check
======  ====================================================  ==================================================

I and F records are written for every line that the program accesses.

7.2 Replay testbench
--------------------------------------------------------------------------------

Replay runs in the top-level testbench, which takes ``+replay=<trace file>``
in place of ``+test``, and reuses its environment: the core model, the L2
home, the walker and the reference model. The memory behind the home
and the initial values of the reference model are loaded from the I records.
The replay driver in ``dv/trace/tnl_trace_pkg.sv`` feeds the accesses to the
core model in program order. The core model dispatches them, issues them in
random order, flushes and kills at random and fetches flushed ops again, and
commits them in order. The L2 home answers after 3 to 60 cycles, stalls its
channels and sends spurious snoops. It makes no other-hart writes and no grant
errors, and the block is not reset during the run, because each of these would
change what the program reads.

L and S records become loads and stores. A records become AMO, LR and SC ops
with their aq and rl bits, which the core model issues on a load port and the
block performs at the ROB head, and B records become FENCE ops. The interface
has no op for FENCE.I, so replay issues it as FENCE W,I. At commit the
writeback of every load, AMO and LR is compared with the simulator's result,
and the status of every SC with the simulator's.

The interface specification lets an SC fail where the simulator's passed,
after the reservation window, after a trap or interrupt kill, or after a snoop
to the held line. The program would branch back to its LR, and replay does the
same. When an SC writes back a failure against a passing record, dispatch is
held and the ops younger than the SC are flushed as after a mispredicted
branch. Once the SC commits, the records from the preceding LR up to the SC are
issued again ahead of the flushed ops, and the repeated LR must return the
recorded value. A run fails when one SC fails 16 times in a row. An SC that
passes where the simulator's failed is a mismatch.

A run fails on any of the following:

* a committed load, AMO or LR whose 64-bit writeback differs from the
  simulator's result, or an SC whose status differs (other than a failure
  that is retried as above), reported with its mnemonic, trace index, pc,
  address and size,
* any failure of the reference model or the top-level checks,
* a trace access that never commits, or commits twice,
* a line that differs from its F record after the end-of-test sweep has taken
  every line back to the home,
* a trace file without its E record or with counts that disagree with it.

Every run prints one line ``MEASURE trace replay <program> (<seed and sizes>)``
with the records, the loads and atomics compared, the fences committed, the SC
retries, the mismatches and the final lines that differ. ``make test`` repeats
these lines and adds one ``TRACE replay`` line with their totals, written by
``dv/trace/trace_summary.py``. ``make trace-checks`` (outside CI) replays three
copies of the atomics trace, each with one wrong AMO, LR or SC result, and
fails unless every one is reported as a mismatch.

7.3 Programs
--------------------------------------------------------------------------------

The programs are in dv/tests/cases/programs and their traces in
dv/tests/cases/traces. They are listed below with the size of each trace.

==========  ===========================================================  =====  ======  =====
Program     Contents                                                     Loads  Stores  Lines
==========  ===========================================================  =====  ======  =====
memcpy      28 copies of 1 to 191 bytes between buffers at random byte    2095     805     23
            offsets, with shifted 8-byte loads for unaligned sources
memset      40 fills of 0 to 300 bytes at start offsets of 1 to 256,       862     814     11
            checked at both edges
sort        quicksort of 160 doublewords and shell sort of 128 signed     3840    2335     29
            halfwords
list        six walks of a shuffled 96-node list that update each node,   3119    2721     27
            unlink some and insert them at the head
extend      every load width with sign and zero extension on values        609     357     17
            with the top bit set and clear, narrow stores into loaded
            doublewords
fp          single and double loads and stores, raw NaN patterns, and      652     653     42
            misaligned flw, fsw, fld and fsd
misaligned  misaligned loads and stores across 8-byte, line and page       228     177     10
            boundaries, and loads covered by several partial stores
evict       three passes over 96 KiB, with lines 32 KiB apart in one      2560    3073   1537
            set, so dirty lines are evicted
atomics     all nine AMOs at both widths with aq, rl and both, LR/SC      141     143     12
            add, maximum and increment loops, an LR/SC lock and an
            amoswap lock around plain accesses, every FENCE kind with
            FENCE.TSO and FENCE.I, and three SCs that must fail (no
            reservation, another word, a second SC). 174 atomics and
            21 fences.
==========  ===========================================================  =====  ======  =====

7.4 Runs
--------------------------------------------------------------------------------

The replay runs in ``make test`` are listed below. They use the committed
traces, so they need neither the cross compiler nor unicorn. ``make traces``
rebuilds the programs and writes the traces again, and needs both.

=========  ============================================================  ==========================  =====
Build      Sizes                                                         Programs                    Seeds
=========  ============================================================  ==========================  =====
top        default                                                       all                         1
top        default                                                       misaligned, list            2
top_min    LQ 16, SQ 12, one load pipe, 4 ways, 2 MSHRs, DTLB 16         misaligned, sort, memcpy,   1
                                                                         atomics
top_max    LQ 128, SQ 96, three load pipes, 16 ways, 32 MSHRs, DTLB 64   misaligned, list, evict     1
=========  ============================================================  ==========================  =====

The atomics runs raise the core model's kill rate to 8 per thousand cycles, so
that kills between an LR and its SC make the retry of section 7.2 happen.

7.5 Limits
--------------------------------------------------------------------------------

The CPU of unicorn 2.1.4 raises an illegal-instruction exception on flh and
fsh, so half-precision loads and stores cannot be traced, and gen_trace.py
stops with that message when a program holds one. FENCE.I is issued as
FENCE W,I, which is the replay's choice and not a rule of the interface.
Misaligned AMOs trap in the simulator and are not in the programs. A trace
holds a single hart, so replay does not check ordering as other harts observe
it, and an LR/SC retry is caused only by kills and by the home's spurious
snoops. The expiry of the reservation window is reached only with a slower
commit rate than the runs use.

8 Formal proofs
================================================================================

Each proof instantiates its unit at the proof sizes in a wrapper under
formal/, drives every input freely within the rules of the interface
specification, and checks the property against a small shadow model of its
own. ``make formal`` runs every ``formal/*.sby`` with SymbiYosys, prints one line
per proof (name, result, engine, bound, wall and CPU seconds) and fails unless
every line says PASS. A proof listed in the known failures may instead say
FAIL, which needs a counterexample. A crash, an sby error, a time-out
(FORMAL_LIMIT, 3600 s of wall time per proof) and an UNKNOWN result each fail
it, and ``make ci`` fails through the same report.
CI runs the proofs in its job pool, where the longest, fv_lrsc_block, took
487 s of wall time on a loaded machine. Every property is also written as
concurrent SVA, bound into a unit testbench and run by ``make test`` (runs
alloc_fv_sva, sq_fv_sva, sb_fv_sva, lq_fv_sva, amo_fv_sva, mshr_fv_sva and
mshr_4_2_2_64_q2).
The unit runs at the sizes of these builds run on them as well, so the
properties also check those runs and the mutant rows behind them. A
bounded proof checks every trace of its depth from reset, and its cover run
shows that the cases it names are reached within that depth. Whether the
depth also holds a full lap of each ring is stated for each proof below.
Each proof was shown to fail, with a trace, on a copy of the RTL with one
line broken (fv_free as a bounded proof at depth 9, before it was made
unbounded).

The proofs are listed below.

=========================================  ===========  ====================  =================  =========  ==========
Property                                   Unit         Proof                 Sizes              Engine     Bound
=========================================  ===========  ====================  =================  =========  ==========
per-byte SQ forwarding                     tnl_sq_fwd   fv_sq_fwd             SQ 4               abc pdr    unbounded
per-byte SB forwarding                     tnl_sb_fwd   fv_sq_fwd_sb          SB 4               abc pdr    unbounded
LQ and SQ entries freed once               tnl_alloc,   fv_free,              LQ 4, SQ 4         yices      unbounded
                                           tnl_sq       fv_free_sq                                          (k 2)
store buffer drains in order               tnl_sb       fv_sb_order           SB 4               abc bmc3   depth 11
store-buffer entries freed within a bound  tnl_sb       fv_free_sb            SB 2               abc bmc3   depth 45
at most DCACHE_WAYS - 1 entries of a set   tnl_sb       fv_sb_keeps           SB 4, 3 ways, 2    abc pdr    unbounded
keep or ask, one way of each set unkept                                       sets
same-line load order across a snoop        tnl_lq       fv_ll_snoop           LQ 4, SQ 4, one    yices      unbounded
                                                                              pipe                          (k 3)
LR/SC reservation check                    tnl_amo      fv_lrsc               LRSC_WINDOW 6      abc pdr    unbounded
LR after a snoop that waited on the hold   tnl_amo      fv_lrsc_block         LRSC_WINDOW 6      abc pdr    unbounded
SC progress within 10 cycles of the head   tnl_amo      fv_lrsc_progress      LRSC_WINDOW 18     abc bmc3   depth 25
line lock at most LRSC_WINDOW + 4 cycles   tnl_amo      fv_lrsc_lock          LRSC_WINDOW 12     abc bmc3   depth 26
MSHR snoop races                           tnl_mshr     fv_mshr_snoop         2 MSHRs, 2 sets    abc bmc3   depth 14
                                                                              of 2 ways, WBB 2,
                                                                              one pipe, SB 2
MSHR snoop races, WBB victim and Upgrade   tnl_mshr     fv_mshr_snoop_prefix  as fv_mshr_snoop   abc bmc3   depth 28
MSHR, victim and WBB entries freed once    tnl_mshr     fv_free_mshr          as fv_mshr_snoop,  abc bmc3   depth 21
                                                                              miss queue 2
=========================================  ===========  ====================  =================  =========  ==========

Each proof except fv_free_sq, fv_lrsc_block, fv_lrsc_progress and
fv_lrsc_lock has a cover run of the same name with ``_cover`` (smtbmc with
yices, boolector for fv_mshr_snoop and fv_mshr_snoop_prefix, at the depth of
its proof, depth 4 for forwarding, depth 9 for fv_free, depth 12 for
fv_free_sb, depth 14 for fv_sb_keeps, depth 16 for fv_ll_snoop). The bounds
and restrictions below apply.

* fv_sb_keeps: tnl_sb with the refusal pulse and the atomics inputs held at
  zero, at one size (3 ways). A copy with the ask limit one higher fails it.
  It also checks head_ready_o against the head of the cycle before.

* fv_free is unbounded, by k-induction over two steps (smtbmc with yices).
  Invariants, written as assertions in the harness and checked like the
  properties, make the induction close. They tie the pointers, counts, entry
  vectors and tag arrays of tnl_alloc and tnl_sq to the shadow entries,
  including the kill vectors during flush recovery and the allocations still
  on their way into the SQ, and they keep the ROB tag of every uncommitted
  entry in age order between the commit pointer less one retire group and the
  ROB tail. Committed stores are outside that window because their tags go
  stale, so the proof covers every lap of the LQ, SQ and ROB tag rings and the
  guard against killing a committed store after the ROB tags wrap past it.
  The checks are split in two jobs on one harness: fv_free proves those of
  the LQ and fv_free_sq those of the SQ and of the flush history. Each job
  assumes the other's checks one cycle late, that is in earlier cycles only,
  so the first failure of any check would fail the job that proves it, and
  the two together prove every check. The core model commits at most 4 ops a
  cycle and holds at most 256 between commit and tail, and its commit pointer
  may pass ops that have not completed. The store pipes and the SB are free,
  and forwarding requests are tied off. LQ freeing is checked against the
  counts of tnl_alloc. Store-buffer entries are proved by fv_free_sb, and
  MSHR, victim and WBB entries by fv_free_mshr.
  The cover run stays at depth 9 (a full LQ and SQ, LQ reuse across its wrap,
  and an SQ release after a flush).
* fv_sb_order: depth 11 takes two stores of one byte on either side of a
  barrier through commit, ownership and drain, fills all four entries, and
  takes the head pointer once round the ring and back to entry 0 (reached at
  step 9). Atomics and ownership errors are tied off, line addresses are drawn
  from eight lines around the chosen one, and one byte position is tracked.
  The cache grants a line in the way of its last grant until a line event for
  that line, as a real cache holds one line in one way. abc pdr did not close
  within 20 minutes, so orders that take more than 11 cycles, such as a store
  that loses its line and asks again, or a second lap of the head pointer,
  are left out.
* fv_free_sb: tnl_sb with models of the MSHRs, the cache, the atomics unit
  and tnl_io, written from the interface and architecture specifications.
  Checked: every entry waits at most QUEUE_WAIT cycles behind older entries
  (30 at SB 2), stays the head at most its tenure (29 cycles for a
  store, 41 for an atomic op, 3 for an I/O store) and is freed in the cycle
  after it leaves. An entry that the head passes without freeing it keeps
  counting. The tenure is one wait for a snoop that found the lock of the
  entry before it, then an ownership round and a drain attempt for the line
  and for each loss of it. The environment is bounded as listed below.

  ==============================  ==============================================================
  Input                           Rule
  ==============================  ==============================================================
  ownership request               taken after at most 1 cycle of waiting, answered within 2
                                  cycles with the line in M or E or with a refusal
  drain grants                    each bank refuses an offered word at most 2 cycles in a row,
                                  because the drain keeps two cycles in every four
  line events                     none on a locked set, on the set of a grant in the same cycle
                                  or on the line of a held atomic entry, and apart from the
                                  waiting snoop at most one that takes the line of a head entry
                                  before its first write
  lock waits                      name the locked line, one snoop at a time, and that snoop is
                                  performed within 2 cycles in which nothing holds it
  atomics                         the read word 2 cycles after its grant, the new word of an AMO
                                  within 2 cycles, an SC always held, no store committed while
                                  an atomic op is in the buffer
  I/O stores                      WriteAck within 2 cycles
  ==============================  ==============================================================

  Lines are drawn from eight (bit 7 selects an I/O page, bits 6 and 0 give
  two lines in each of two sets), stores write one byte of each word they
  cover, data is not followed and forwarding is tied off. The proof is
  bounded at depth 45, which holds the whole tenure of a store head that
  starts by step 14 and the whole wait of an entry allocated by step 13.
  abc pdr did not close within 8 minutes on the tenure counters, and each
  step past 46 took minutes. The proof found a hang in the store buffer: a
  snoop that finds the lock in the cycle after the head entry has left is
  charged to the next head of the same line, and when that snoop was
  performed before the next head left, a later entry of the line waited for
  a line event that nothing owed. The store buffer now ends the wait on the
  line event of the head's line (architecture specification, section 4), and
  the proof passes (190 s of wall time). On a copy of that RTL it caught an I/O
  entry left valid after it leaves the head (step 5) and a head that never
  asks again after its second loss (step 38). The SVA form checks the
  bounds only on entries whose environment kept these rules (98 entries in
  sb_fv_sva_4_1, 41 in sb_fv_sva_16_2) and the free after leaving on every
  entry, and it stopped sb_fv_sva_4_1 on the copy with the I/O entry left
  valid.
* fv_sq_fwd and fv_sq_fwd_sb prove the forwarding logic alone, with free entry
  state shaped as the queue keeps it. The hand-over between S1 and S2 is not
  modelled.
* fv_ll_snoop is unbounded, by k-induction over three steps (smtbmc with
  yices, about 60 s of CPU time). Invariants, written as assertions in the
  harness and checked like the property, make the induction close. They tie the
  pointers, ROB tags and entry copies of the core model to the LQ entries
  (valid bits, which drop one cycle after a retirement, tags, states and
  recorded words), place every pass from its claim to WB on one live entry
  that is not done, keep the mark of every done entry and of every pass in
  S3 or WB that an invalidation met, and keep a flush request held in the
  order unit within three retirements of the head. The proof therefore holds
  every lap of the LQ ring and of the ROB tags, over stale entries. The
  stimulus has loads only, on two lines of two words. An older load that
  reaches S2 one or two cycles after the younger load's S2 is left to the
  cache, which by then holds the line invalid. The cover run (depth 16)
  reaches a check due at step 11 and the first wraps of the LQ head and of
  the ROB tag at steps 12 and 13. On a copy of the RTL whose order unit does
  not mark a load in S2 that an invalidation meets, the induction fails, a
  bounded run from reset fails the invariant on marks in S3 at step 6, and
  with the invariants removed the property itself fails at step 11.
* fv_lrsc_progress assumes that the store-address pipe waits at most one cycle
  and the SQ head comes within 6 cycles, and fv_lrsc_lock that the store buffer
  answers a held access within 2 cycles. Both are bounded and have no cover
  run. At depth 25 fv_lrsc_progress holds the whole wait of an SC that
  reaches the ROB head by step 13, and at depth 26 fv_lrsc_lock the whole
  hold of a lock taken by step 9. Later ones are checked only for the cycles
  within the depth.
* fv_mshr_snoop: tnl_mshr with a model of the cache's coherence port and of an
  L2 home, both written from the interface specification. The cache starts
  with any contents a run can leave (index bits above the set at 0, because
  the MSHRs learn those bits from installs) and the home with a matching
  directory. The home lets other cores take lines with or without snooping
  this one, lets them write lines they own, grants in any order with any state
  its rules allow, refuses grants, and holds REQ and RSP off. The cache
  retries snoops and victim choices freely and takes stores into E and M
  lines. Lines are drawn from eight, in two sets, and two bits of each beat
  are followed, which stands for the beat because data moves as whole beats.
  Checked: every snoop is answered in order with the state and data of its line
  when it was performed, or with the data of a dirty victim whose WriteBack has
  not gone (then I, and the WriteBack becomes an Evict), and without data once
  it has; each dirty victim's data reaches the home exactly once; every cache
  copy holds the latest value of its line; a line is in E or M only while the
  home lists the core as its owner, and in one way at most; no request is sent
  for a line held in E or M, for a line with a request in flight, or for a
  victim before its WbAck; a grant beat never writes a valid way. The cover
  run at depth 14 reaches a snoop answered with M data (step 11), a snoop to a
  victim waiting for its WbAck (step 11), a snoop while a beat waits in an
  early-grant slot (step 9), a refused grant (step 5) and a snoop meeting a
  request of its line in flight (step 13). Two races need more cycles than
  this proof holds from reset: a snoop answered from a victim still in the
  WBB (first reached at step 15) and an Upgrade answered with GrantData (not
  reached by step 16). Each cycle costs about four times the one before (94 s
  of CPU time at depth 14), so these two are proved from a constrained start
  by fv_mshr_snoop_prefix instead.
  mshr_fv_sva reaches all three races in simulation.
  Uncached accesses, a second load pipe, wakes and ownership responses, tag
  rows and PLRU are not in the proof.
* fv_mshr_snoop_prefix runs the same harness and checks from a start that
  FV_PREFIX fixes. The cache holds line 0 in M and line 4 in E in set 0 and
  line 1 in S in set 1. For 16 cycles from reset the inputs are fixed:
  another core reads line 4, whose snoop response then waits on RSP, held
  off, a load miss to line 2 evicts line 0, whose WriteBack therefore stays
  in the WBB, and a store-buffer entry asks for line 1, which leads to an
  Upgrade. Every input is free for the 12 cycles that follow. The checks run
  in the fixed cycles too. Its cover run (boolector) reaches the end of the
  fixed cycles with the victim in the WBB and the Upgrade at the home at step
  20, and a snoop answered from the WBB and an Upgrade answered with
  GrantData after a snoop took its S copy, both at step 27. The proof is
  bounded at depth 28. It holds both races only from this start, with the
  other lines, the MSHR IDs and the timing of the first 16 cycles fixed.
* fv_free_mshr: tnl_mshr in a harness with the cache model and home of
  fv_mshr_snoop, without data, and with flushes and LQ kills driven freely.
  A shadow bit per MSHR, victim ID and WBB entry is set at its allocation and
  cleared at its free, and each MSHR counts its allocations. Checked: an MSHR
  is allocated only while free and by one requester per cycle, and freed only
  while allocated and once its grant is complete, with its GrantAck on ACK
  out in the cycle of the free or the next, because ACK out is a register;
  the MSHR valid bits match the shadow; a request leaves only under an
  allocated MSHR whose last GrantAck has gone, once per allocation, or twice
  when an Upgrade or a ReadUnique follows a ReadShared; every GrantAck
  answers a complete grant of the allocation that sent the request; a victim
  ID and a WBB entry are reserved only while free and filled or returned at
  most once; a victim ID is freed only by the WbAck of its WriteBack or
  Evict, which is sent once, or returned before any fill; a WBB entry is
  released only after its fill; the first free victim ID and WBB entry that
  the unit offers are free in the shadow. The proof is bounded at depth 21.
  abc pdr proved 2 of the 14 checks in 6 minutes and closed no more, and
  each cycle past 18 costs about twice the one before. The cover run reaches
  a queued request taking its MSHR (step 7), a victim returned and a WBB
  entry returned (step 8), a victim freed by its WbAck, a WBB entry released
  and an MSHR allocated again (step 10), a victim ID and a WBB entry taken
  again (step 11) and a second request under one allocation (step 12). Left
  out: a third allocation of one entry
  later than step 21, all four victim IDs in use at once, uncached accesses
  and a second load pipe. That every entry is freed in the end is not
  checked here, because this home may hold a grant or a WbAck back for ever
  (fv_live_mshr below adds the fairness rules). On a
  copy of the RTL whose victim table keeps a sent victim past its WbAck, the
  proof failed at step 11 (a_victim_state). The SVA form runs in
  mshr_fv_sva_2_1_1_2, mshr_fv_sva_16_4_2_64 and mshr_4_2_2_64_q2, which
  reuse an MSHR 700, 1,822 and 3,519 times, free a victim by its WbAck 501,
  326 and 2,405 times, and send a second request under one allocation 1, 14
  and 92 times.

``make formal-long`` runs the proofs of formal/long, which are outside
``make ci`` because they take longer than CI allows. They run one at a time
under FORMAL_LONG_LIMIT (7,200 s of wall time each) and report as ``make
formal`` does. Neither proof below closes yet, so their two lines fail and
only the cover run passes.

* fv_live_mshr is the fv_free_mshr harness with FV_LIVE: the home, the
  channels and the cache keep the fairness rules listed below, and every
  MSHR, victim ID and WBB line counts the cycles it is busy, which must stay
  below 512 for an MSHR and below 64 for a victim ID or a WBB line. The
  freeing checks of fv_free_mshr are off in this build. Engine abc pdr,
  unbounded.

  ==============================  ==============================================================
  Input                           Rule
  ==============================  ==============================================================
  REQ and RSP ready               low at most 2 cycles in a row while a message waits
  grants                          a request is due after 4 cycles in which the home may answer
                                  it, not counting cycles in which another core's transaction
                                  on the line waits for this core's snoop response, and a
                                  second beat is due at once. Every cycle with a due request
                                  answers one of them
  WbAck                           due 4 cycles after the last flit of its WriteBack or Evict,
                                  and every cycle with one due carries a due WbAck or a Grant
  victim choice                   a way outside the exclude mask whenever the set has one
  line locks                      retry a victim choice or a snoop at most once in a row
  ==============================  ==============================================================

  The bounds are sums of the longest wait of each step under these rules. A
  victim ID waits at most 3 cycles for its coherence response, then at most
  13 RSP flits of 3 cycles each (a second WriteBack flit, two snoop
  responses of two flits, the messages of the other three victim IDs and a
  GrantAck of its line), then at most 6 cycles for its WbAck, 48 cycles in
  all. A WBB line is released with the last flit of its WriteBack or of the
  snoop response that took its data, within the same 48 cycles. An MSHR
  sends at most two requests per allocation, and each round waits at most
  22 cycles for its coherence operations (two snoops, an install and the
  other MSHR ahead on the port, 3 cycles of latency, one retry and the
  8-cycle post-fill hold while every way is excluded), 48 for a free victim
  ID and WBB line, 48 for the WbAck of a victim of its line, 6 for the REQ
  channel, 54 for its grant (4 cycles, two other answers and a snoop response
  of its line), 22 for its install behind the snoops of its line and 6 for
  its wake, owner responses and GrantAck, 206 cycles. Two rounds give 412.
  The limits round these up to 64 and 512. They are not confirmed, because
  the proof does not close. abc pdr stopped at a limit of 900 s of wall time
  on a loaded machine with no counterexample and none of the 8 outputs
  proved, most of them timing out near frame 10. Its cover run,
  fv_live_mshr_cover (smtbmc with yices, depth 20, about 60 s of CPU time),
  shows that the fairness rules still let the home answer: a victim freed
  by its WbAck, a WBB line released and an MSHR allocated again (step 10),
  and an MSHR busy for 10 cycles (step 14).
* fv_free_mshr_induct runs the checks of fv_free_mshr by k-induction over
  ten steps (smtbmc with yices) with the invariants of FV_INDUCT, which tie
  the entry table, the victim table, the WBB, the snoop queue, the REQ, RSP
  and ACK out registers and the coherence pipe to the home, the cache model
  and the shadow entries. The base case holds at depth 10, but the
  induction fails (about 60 s of CPU time) on a start with a miss queue
  head for the line of a busy MSHR. The invariants still missing tie the
  miss queue and the ownership request register to the MSHRs, and the
  home's directory to the cache model. smtbmc stops with an error while it
  writes the witness of that induction trace, after the VCD, so the line
  says ERROR. The two builds give LQ kills only in a flush cycle, as tnl_top
  does, because a queue head chosen in the cycle its loads are killed would
  otherwise name a dropped entry.

9 Coverage
================================================================================

Every build of ``make test`` except mp carries Verilator line and user
coverage (``--coverage-line --coverage-user --coverage-per-instance``), and
each of its runs writes its own data file beside its log.
dv/coverage/coverage.vlt turns coverage off under dv/, so the line and branch
points come from rtl/ only. The cover modules are compiled into a build by
what it contains: tnl_tb_cover.sv into every build of tb_top,
tnl_tb_cover_row.sv and tnl_tb_cover_coh.sv into every build with tnl_dcache,
and tnl_tb_cover_state.sv
with tnl_tb_cover_toggle.sv into every build with tnl_top. A run added to
dv/tests.mk is therefore measured with no change to the coverage files.

``make ci`` merges and reports after its job pool. ``make coverage`` runs what
is out of date in ``make test`` and then does the same, and ``make
coverage-report`` only reports. dv/coverage/coverage_report.py merges the data
files with verilator_coverage and prints the line and branch figures of each
unit, the largest uncovered ranges, the toggle figures with the untoggled
bits, and the outcome of every cover point. The merged data, the annotated
sources and the full lists (uncovered.txt, untoggled.txt) are written to
<build>/coverage. The report fails on any of the conditions below.

* A run that fails and is not listed in dv/known_failures.txt, or a run
  without its data file.
* A line of the merged data that is neither its header nor a point with a
  file, a line, a type and a hierarchy.
* A point of a type other than line, branch or user, or an RTL file that
  belongs to no unit.
* A unit below 90 % of its lines or of its branches, or the whole below
  either.
* A cover point of sections 3, 4.1, 4.2 and 9.3 that is missed or absent from
  the data, unless dv/coverage/known_misses lists it with its reason.
* An exclusion that matches no point or is reached, or a row without its
  reason.
* No toggle point in the data.

A branch is one arm of an if, case or conditional operator. Verilator counts
only procedural code, so continuous assignments carry no point, and 2,098
lines of rtl/ are measured. Verilator 5.052 never counts a function arm whose
statement is a return, and its counts include the evaluation before the first
reset. Points are kept per instance and united over instances, builds and
runs.

9.1 Line and branch coverage
--------------------------------------------------------------------------------

The figures listed below are those of the last whole make ci run, on the RTL
of this revision, which merges every instrumented build (all but mp). Every
unit is at 100 % of lines. The branches missed are in
tnl_lq_order and tnl_lq_ctrl (6), tnl_mshr_entry, tnl_mshr_intake and
tnl_mshr_queue (3) and tnl_pipe_xlate (2). build/coverage/uncovered.txt lists them.

=======  ==================  ==================
Unit     Lines               Branches
=======  ==================  ==================
alloc    114/114 (100 %)     40/40 (100 %)
amo      114/114 (100 %)     100/100 (100 %)
dcache   177/177 (100 %)     98/98 (100 %)
dtlb     170/170 (100 %)     94/94 (100 %)
io       17/17 (100 %)       20/20 (100 %)
lq       404/404 (100 %)     120/126 (95.2 %)
mdp      78/78 (100 %)       56/56 (100 %)
mshr     543/543 (100 %)     397/400 (99.2 %)
pipe     178/178 (100 %)     90/92 (97.8 %)
sb       184/184 (100 %)     108/108 (100 %)
sq       159/159 (100 %)     70/70 (100 %)
top      10/10 (100 %)       8/8 (100 %)
total    2148/2148 (100 %)   1201/1212 (99.1 %)
=======  ==================  ==================

9.2 Exclusions
--------------------------------------------------------------------------------

Each line or branch that no legal input reaches is listed in
dv/coverage/exclusions with its reason. The rows are listed below.

=====================  ===============================================  ========================================
File                   Line                                             Reason
=====================  ===============================================  ========================================
tnl_mshr.sv            function set_of (all points)                     The function is never called in tnl_mshr.
tnl_mshr_entry.sv      if (entry_q[i].line == entry_q[j].line), the     It feeds only a_one_mshr_per_line, so
                       if arm                                           the arm runs only when that assertion
                                                                        fails.
tnl_mshr_victim.sv     if (u != v && entry_q[u].valid && ...), the if   It feeds only a_one_victim_per_line, so
                       arm                                              the arm runs only when that assertion
                                                                        fails.
tnl_io.sv              the four arms of mask_size and the four arms     Verilator 5.052 never counts a case arm
                       of extend, the case points                       whose statement is a return, although
                                                                        the arm runs.
tnl_lq_ctrl.sv         the four arms of is_barrier, the case points     As for tnl_io.
=====================  ===============================================  ========================================

9.3 State, replay and message cover points
--------------------------------------------------------------------------------

dv/tb/tnl_tb_cover_state.sv is bound into every tnl_top, so each point below
counts in the top-level, trace replay and four-hart runs (those of mp
excepted) and never in a unit testbench. Its groups are listed below. A point
is named by the group prefix and the value in lower case, for example
``lq_wait_mshr_full`` or ``l2_gnt_data_error``.

==================  ================================================================  ======
Group               Hit when                                                          Points
==================  ================================================================  ======
l2_req              REQ fires with ReadShared, ReadUnique, Upgrade, ReadNoSnoop or    5
                    WriteNoSnoop
l2_rsp              RSP fires with a snoop response with data or without, WriteBack   4
                    or Evict
l2_snp              SNP fires with SnpShared or SnpInvalidate                         2
l2_gnt              GNT fires with GrantData or ReadData, each with error clear and   4
                    set
l2_ack              ACK in carries Grant, WbAck or WriteAck, each with error clear    6
                    and set
l2_grant_ack        ACK out carries a GrantAck                                        1
lq_entry            some valid LQ entry is idle, in a pipe, waiting or done           4
lq_wait             a pipe result leaves a load waiting with each reason other        10
                    than WAIT_NONE
replay              the LQ replays a load whose last pass waited with each of those   10
                    reasons (the LQ itself turns a woken reason into WAIT_RETRY, so
                    the reason of each entry is kept by the cover module)
replay_sta_reissue  the store-address pipe reissues a store                           1
flush               a flush request with cause FLUSH_ORDER or FLUSH_LOAD_LOAD         2
amo_head            tnl_amo is in each of its 11 head states                          11
mshr                some valid MSHR is in each of its 9 phases                        9
victim              some valid victim entry is in each of its 4 states                4
snoop               the snoop queue head is active in each of its 3 states            3
sb_atomic           the store-buffer head of an atomic is in each of its 4 phases     4
sb_refusal          the MSHR of a younger SB entry is refused while the MSHR intake   2
                    holds the request of an older entry of the line (taken), and a
                    pulse drops the closed head and the entry behind it, allocated
                    with no barrier or uncached store between them (pair)
walk_slot           some DTLB walk slot is free, pending or busy                      3
mdp_train           the predictor training is in each of its 3 states                 3
mesi                the coherence pipe writes I, S, E or M, and a drained word turns  5
                    an E line into M (mesi_drain_to_m)
==================  ================================================================  ======

Every point of the list was hit in the make ci run that preceded this
revision. The head state enum then held a twelfth value that tnl_amo never
entered, and its cover point was the only one missed, so the value was taken
out of the package.

The two sb_refusal points came later. top_refusal_pair hits sb_refusal_pair
(13 cycles in 60 rounds). sb_refusal_taken is still missed and stays in the
known-misses list, because no run reaches it, top_refusal_taken included
(section 2.1).

9.4 Toggle coverage of the control state
--------------------------------------------------------------------------------

Line coverage sees no continuous assignment, so the control state is also
measured by toggles. tnl_tb_cover_toggle.sv places a rise and a fall cover
point on each bit of the signals listed below, read from tnl_top by
hierarchical reference. An edge counts when some top-level, trace replay or
four-hart run outside mp hits it, over every build size, so a bit that exists
only at the largest sizes counts once. The requirements set no toggle target,
so the figure is reported and not judged.

======  ==================================================================================
Unit    Signals
======  ==================================================================================
alloc   LQ and SQ head and tail, the SQ commit pointer (wrap bits included), the free
        counts and the flush recovery flag
pipe    the S1, S2 and S3 valid bits of every load pipe and of the store-address pipe
lq      valid bit, entry state and wait reason of every entry
sq      valid, address-valid, data-valid and completed bits of every entry, the head
sb      valid, owned and busy bits of every entry, head, tail, count, the atomic phase,
        atomic-active and urgent flags
amo     head state, non-interruptible, hold and block flags
io      busy, load-live, arm and store-done flags
dtlb    valid bit of every entry, state of every walk slot, the walk request valid
mdp     training state, training queue valid bits, head and tail, LFST valid bits
dcache  MESI state of every line
mshr    valid bit and phase of every MSHR, valid bit and state of every victim entry,
        WBB busy bits, post-fill hold valid bits, snoop queue valid bits, head, tail,
        state and active flag, the uncached busy flag
======  ==================================================================================

The last whole make ci run toggled 7,789 of 8,030 edges (97.0 %). Every edge
of alloc, pipe, lq, sq, sb, amo, io, mdp and dcache toggled. tnl_dtlb toggled
120 of 146 (its valid bits 52 and up exist only at larger sizes than the runs
reach in use), and tnl_mshr 529 of 744: the phases and valid bits of the
highest MSHRs and most victim entries of the largest build, and the fall of
the snoop queue's active flag, were not toggled. The
whole list is written to build/coverage/untoggled.txt.
