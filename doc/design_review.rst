================================================================================
Tonbridge-LSU design review
================================================================================

1 Review of the plan
================================================================================

The plan was reviewed against the Tonbridge-LSU requirements before any design
work, by working concrete cases through it and recomputing its budgets. Only
faults shown by a failing case were kept. Each finding, its severity, the fix
and the test or run that covers it are listed below. A test marked not yet
written does not exist in the repository yet. A name such as tb_top dr1 is the
top-level testbench run with ``+test=dr1``, and the tests are described in the
Tonbridge-LSU test plan.

=====  ========================================  =============  ========================================  ========================================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ========================================
DR-1   Stores Sa (A+4), Sb (A+4, address         data           Each executed load records its oldest SQ  tb_top dr1, tb_lq directed cases and
       unknown) and Sc (A) come before a load L  corruption     source and whether it read the SB or the  tb_sq corner case. The forwarding
       of A, which takes bytes 0 to 3 from Sc                   cache. An overlapping store flags the     proof fv_sq_fwd checks the bytes L
       and 4 to 7 from Sa. When Sb resolves,                    load when it read the SB or cache or      takes, with a cover of two sources and
       the old rule saw that L used a store                     when the store is younger than that       an unresolved store. The flag raised
       younger than Sb and let L keep the stale                 source.                                   when Sb resolves is not in a proof.
       bytes of Sa.
DR-2   A load miss and a later store miss to     data           One MSHR per line. Same-cycle misses are  tb_mshr (random misses from two pipes
       line X, two pipes missing X in one        corruption     compared and the younger joins. A weaker  and the SB), the one-hot way-hit
       cycle, or two allocations in one set                     pending request gets an upgrade flag.     assertion and tb_top dr2 (all three
       choosing the same way each left X in two                 One allocation per set per cycle, and     cases).
       ways.                                                    the victim excludes reserved ways and
                                                                ways holding the line.
DR-3   In message passing, the reader's fence    ordering       A FENCE completes at the ROB head, after  Four-hart litmus runs mp_litmus_mp_fence
       r,r completed while its older load of y   violation      every older load, and also after the      and mp_litmus_mp_rlaq, tb_top fence_sets
       still missed, so the load of x read the                  drain when its predecessor set holds W.   and the message-passing case of tb_lq.
       old value and y=1, x=0 was seen.
DR-4   A load spinning on the bank of the SB     hang           The drain ranked above loads after 8      Pipeline model (make model): snoop wait
       head starved the drain, which ranked                     refusals, or while a snoop, FENCE, AMO,   bound and drain liveness. tb_top dr4
       below loads. The drain held its line                     I/O access or sfence.vma waited on the    (spinning same-bank load, snoop to the
       lock meanwhile, so the in-order snoop                    SB, and the lock covers only the granted  SB line, cycle watchdog).
       queue stopped and several harts hung.                    writes. Since the array change, the
                                                                drain uses the bank write port, which
                                                                loads never use.
DR-5   An SB entry lost its line after its       hang,          SB entries track ownership, and the head  Message model (make model): Upgrade way
       early ReadUnique, and the head waited     coherence      re-requests it through the reserved       kept. Pipeline model (make model): head
       for M forever. Separately, an S line      violation      MSHR. An Upgrade reserves its S way,      re-request. tb_top dr5 (both cases).
       with an Upgrade pending was evicted, and                 which victim choice skips and which
       the core then held M without data.                       stays reserved after a SnpInvalidate.
DR-6   An SC or AMO performed at the ROB head    data           The non-interruptible flag is held from   tb_top atomic_kill (a kill at each point
       was killed by an interrupt before it      corruption     the SC reservation check, the AMO lock    of an AMO and an SC, nothing done twice
       committed and was performed a second                     or the I/O send until the op commits.     or lost) and the kill cases of tb_amo.
       time.
DR-7   With the WBB full, a miss invalidated     data           A dirty victim needs a free WBB entry     tb_top dr7 (WBB held full by RSP
       its dirty victim before the data was      corruption     first. Capture and invalidation are one   backpressure, snoops to dirty victims).
       captured, and a snoop then answered I                    coherence operation, so a snoop finds
       without data, or the grant overwrote the                 the line in the cache or in the WBB.
       victim.
DR-8   A speculative store to a page with D      architectural  A store-type walk is sent only for the    tb_top dbit and the D rule phase of
       clear asked for a walk, and the walker    error          oldest uncommitted op. A younger store    tb_dtlb.
       set D for a store that was later                         that finds D clear is translated and
       flushed.                                                 held, and the SQ issues it again once it
                                                                is the oldest (see also DR-20).
DR-9   With a registered ready that meant four   weak proof     Registered free counts, and the core      The entry proof fv_free (now
       free entries, the proof configuration                    presents a group that fits them.          unbounded) with its cover of a partly
                                                                                                          full queue (depth 9).
       could dispatch only into empty queues,
       so the proof never saw a partly full
       queue.
DR-10  A fill wrote its tag into a 64x256 row    data           Tag writes are a read-merge-write of the  Back-to-back install phase of tb_dcache
       that holds every way, and with no write   corruption     row from the coherence copy. The          at 4, 8 and 16 ways (make test) and
       mask it overwrote the tags of the other                  coherence port pauses one cycle after     tb_top dr10 at 8 ways.
       ways.                                                    each install, so the next merge reads
                                                                the written row.
DR-11  Sixteen TOR PMP entries checked and       timing         The compares are registered in S2 and     make synth at PMP_ENTRIES 16 and 64, not
       applied in S2 left no margin at 2.5 ns,   failure        applied in S3, where a fault turns the    yet run.
       and 64 entries needed about 2.95 ns.                     writeback into a cancel.
DR-12  On an L1-resident triad the drain wrote   missed target  The drain writes one word into every      tb_top tput_hit.
       one word per cycle below loads, so a                     bank its line still needs in each cycle,
       line took 9 cycles against 8.4 needed,                   and prepares the next head during the
       giving 0.89 stores per cycle.                            last write.
DR-13  With WbAck 40 cycles away a WBB entry     missed target  WriteBack and Evict travel on the         tb_top tput_miss and tput_dense,
       was held about 44 cycles, so dirty                       ordered RSP channel, the WBB entry is     mshr_stream, tb_top fr2 (WbAck held past
       victims capped fills at about 0.27 per                   freed once the flits are taken, and the   the next fill) and the message model
       cycle.                                                   MSHR keeps the victim address until       (make model).
                                                                WbAck. A snoop after the WriteBack
                                                                answers I without data.
DR-14  The SSIT needed 1,024-row macros, which   unbuildable    Four 6-bit IDs per row of                 tb_mdp (lookups that meet a training
       do not exist, and the nearest made the                   fakeram7_256x32. Training is a read-      read or write). make synth has not been
       predictor larger than the data array.                    merge-write, and a lookup that meets it   run on the predictor in this revision.
                                                                returns no prediction.
=====  ========================================  =============  ========================================  ========================================

2 Second review of the plan
================================================================================

A second review worked the fixed plan through again. Its cases and their
dispositions are listed below.

=====  ========================================  =============  ========================================  ========================================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ========================================
DR-15  A store completed to the ROB before its   data           Fixed. The completion of a store waits    tb_top sta_violation, and the completion
       LQ search had ended, so it could commit,  corruption     until its search has ended, and the       checks of tb_sq and tb_lq.
       and a younger load that had read stale                   flush request comes out no later than
       data retired before the flush request                    that completion.
       came out.
DR-16  A hart spinning on LR renewed the hold    hang           Built. An LR never extends a hold         tb_top spinlock under the cycle
       on its line with every LR, so the snoop                  already running, and when a hold ends a   watchdog, and the hold rules of tb_amo.
       for the store that would release the                     snoop waiting for that line is served
       lock waited forever.                                     before any LR may lock it again.
DR-17  AMO and SC addresses were never compared  data           Built. The AMO or SC address is written   tb_top amo_load (amoadd.d of A = 5
       with younger loads that had already       corruption     to its SQ entry through the               followed by a load of A that executes
       executed, so such a load could keep data                 store-address pipe and makes the same LQ  first returns 6) and amo_sc_search.
       older than the atomic write.                             search as a store before the op
                                                                completes.
DR-18  An empty SB was taken to mean that every  ordering       Built. Drained means the SB is empty and  tb_top sfence_after_stores. It found
       older store had drained, while committed  violation      no committed store is left in the SQ.     sfence.vma done in the cycle after its
       stores could still be waiting in the SQ.                 sfence.vma, FENCE, AMO, LR, SC and I/O    stores committed, before the SQ had
                                                                loads wait for it. sfence.vma reads       marked them. Fixed as shown.
                                                                drained from the second cycle of its
                                                                request, after the SQ has marked the
                                                                stores that committed with it.
DR-19  With dirty victims, each line needed a    missed target  Upheld and fixed. The data array keeps 4  tb_top tput_miss.
       victim read, fill writes, drain writes                   banks by PA[4:3], each split by PA[5]
       and load reads on the same one-port                      into halves of one-read one-write
       banks, so four banks could not sustain                   register files. Fills and drains use the
       0.3 fills per cycle.                                     write port, victim and load reads the
                                                                read port, for a ceiling of 0.5 lines
                                                                per cycle.
DR-20  A speculative store that missed the DTLB  architectural  Fixed. A store or AMO miss that is not    tb_top dbit and the D rule phase of
       walked with the store type, so the        error          the oldest uncommitted op walks with the  tb_dtlb.
       walker set D for a store that could                      load type. Only the oldest walks with
       still be flushed.                                        the store type.
=====  ========================================  =============  ========================================  ========================================

3 Review of the data array change
================================================================================

The change to eight one-read one-write banks was reviewed in the same way. Its
finding is listed below.

=====  ========================================  =============  ========================================  ========================================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ========================================
DR-21  A load reads a row in the cycle a drain   data           The SB entry stays visible to forwarding  Pipeline model (make model): drain write
       writes it and receives the old word. A    corruption     through the cycle after its last write,   never lost to a snoop or victim read.
       victim or snoop read in the cycle of a                   so the load takes the new bytes from the  tb_sb (entry visible for a cycle after
       drain write would do the same, and a                     SB. The line lock covers every drain      its last write). tb_top
       fill beat and a drain word can meet on                   write, so a victim or snoop read never    draining_line_loads. A tb_dcache
       one bank.                                                meets one. A fill beat outranks the       phase of loads on the row and bank of
                                                                drain, whose word waits.                  each drain word in its write cycle and
                                                                                                          one cycle later.
=====  ========================================  =============  ========================================  ========================================

4 Integration findings
================================================================================

The cases below were found while the units were integrated and measured. Each
row gives the failing case, its severity, the fix and what covers it.

=====  ========================================  =============  ========================================  ========================================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ========================================
DR-22  A younger store whose page has D clear    hang           The store is translated and written to    tb_top dreissue, tb_top dbit and the D
       waited in the store-address pipe until                   the SQ with its completion held. Once it  rule phase of tb_dtlb.
       it was the oldest op, but an older store                 is the oldest op the SQ issues it again
       could then never issue its address, so                   through the store-address pipe, whose
       neither completed.                                       lookup walks with the store type.
DR-23  An age compare against a boundary tag a   data           The age compare counts the same index     tb_sq at 4 entries (full queue).
       full lap ahead (a load's SQ boundary      corruption     with the other wrap bit as older.
       when the SQ was full) called the oldest
       store younger.
DR-24  The fill-rate budget counted MSHR         missed target  None yet. Shorter replays after a fill    tb_top tput_miss (0.135 line fills per
       occupancy only. On a dense streaming                     and fewer refused passes while fills      cycle).
       kernel a load takes 2.65 pipe passes and                 install are the candidates.
       stays about 88 cycles in the LQ, so
       pipes and LQ cap fills near 0.14 per
       cycle.
=====  ========================================  =============  ========================================  ========================================

5 Review of the fill-path revision
================================================================================

The fill-path revision of the architecture specification (acknowledgment
channels, victim handling, the coherence tag port and MSHR reuse) was reviewed
by working cases through it. Its four findings and their fixes as built are
listed below.

=====  ========================================  =============  ========================================  ========================================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ========================================
FR-1   With the WBB full of dirty victims and    data           A grant beat never writes a way whose     tb_top fr1 (RSP held off, WBB full, a
       REQ sent before the victim was read, GNT  corruption     line is valid. A load miss still sends    home that grants within a few cycles),
       (never held) wrote beat 0 of X into the                  its REQ at allocation, so beats that      tb_mshr rsp_held runs, and the beat-
       way that still held V in M. A load of V                  arrive before the victim way is invalid   write assertion in every run.
       then returned bytes of X, and V was                      wait in one of four early-beat slots and
       later written back half overwritten.                     are copied in afterwards. Without a free
                                                                slot the REQ waits until the victim is
                                                                captured. An assertion in tnl_dcache
                                                                checks every beat write.
FR-2   With the MSHR freed 4 cycles after its    coherence      Each victim has its own victim ID,        tb_top fr2 (WbAck held past the next
       fill, its ID was reused by Y while the    violation      carried by WriteBack and Evict and        fill, then a miss on the victim's line),
       WbAck of the earlier victim V was still                  returned by WbAck, and keeps its address  tb_mshr wback_late runs and the message
       due. That WbAck lifted the guard on Y's                  guard until that WbAck, apart from the    model with victim IDs.
       victim W, and ReadShared W left while                    MSHR, which is freed at install.
       W's WriteBack was unsent.
FR-3   The budget counted MSHR busy time (48     missed target  The MSHR is freed when its install is     mshr_stream and mshr_stream_mix (fill
       cycles), but reuse also lost cycles to                   accepted, at most 3 cycles after the      rate and reuse time), tb_top tput_miss.
       GNT queueing and to the replayed miss                    last beat. release_o also pulses in the
       reaching S3 about 4 cycles after the                     cycle after the last beat, and the LQ
       release, and the reserved MSHR sat idle,                 replays a load waiting for an MSHR in
       so reuse came to about 52 cycles and                     the cycle of the release. Every SB
       0.29 fills per cycle.                                    ownership request may take the reserved
                                                                MSHR.
FR-4   The revision measures the target with     target         Kept, with the reason written in the      tb_top tput_miss (streaming miss kernel)
       one access per line after the dense       definition     architecture specification. At 8-byte     and tb_top tput_dense, both printed by
       kernel missed, which looks like                          accesses 0.3 fills per cycle needs 2.4    make test.
       narrowing the kernel after the results.                  accesses per cycle, and with each access
                                                                holding an LQ or SQ entry for about 46
                                                                cycles that needs 110 of the 112 entries
                                                                for any microarchitecture. The dense
                                                                kernel is still measured and reported
                                                                with its bound.
=====  ========================================  =============  ========================================  ========================================

6 Integration of atomics, the uncached path and the predictor
================================================================================

The cases below were found while tnl_amo, tnl_io, tnl_mdp and the revised fill
path were integrated and run at the top level, and later by the four-hart
litmus tests, the directed tests and the SymbiYosys proofs. Each row gives the
failing case, its severity, the fix and what covers it.

=====  ========================================  =============  ========================================  ========================================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ========================================
DR-25  An AMO, LR or SC that missed the DTLB     hang           lq_replay_t carries the op type, and the  tb_top random_atomic and the atomics
       ended its pass with WAIT_WALK, but the                   LQ replays AMO, LR and SC until they      tests on the smallest, largest and odd
       LQ replayed only plain loads, because a                  wait at the ROB head.                     builds.
       replay carried no op type, so the op
       waited forever.
DR-26  A store-set prediction can arrive in the  missed         The allocation clear is applied before    tb_top storeset (a violating pair stops
       cycle its LQ entry is written. The LQ     function       the prediction is taken, and a            violating after training).
       cleared the entry's prediction on                        prediction is accepted for an entry
       allocation after taking it, so no load                   written in the same cycle.
       ever waited and a trained pair kept
       violating.
DR-27  nonint_o rose in the cycle an I/O load's  I/O access     The window opens one cycle before the     tb_top io_random, io_reset and reset
       ReadNoSnoop was first offered. A core     lost           send, as for an AMO, and a kill or flush  (kills in mid-traffic).
       that decides a kill from the previous                    in that cycle cancels the load before
       cycle's flag could kill the load after                   anything is sent.
       it had left.
DR-28  The load-load search started when the     ordering       The search starts when the older load     tb_top snoop_loadload and the load-load
       older load finished. The flush request    violation      reaches S2, so the request comes out no   cases of tb_lq.
       then came two cycles after that load                     later than that load's completion.
       completed, by which time the younger
       load it named could have committed.
DR-29  The snoop wait bound of the interface     specification  The bound is stated with the LR hold      tb_top lrsc_snoop and lrsc_window.
       specification (128 cycles) is below the   fault          included.
       longest LR hold (LRSC_WINDOW up to 255
       cycles).
DR-30  An I/O load whose ReadData carries an     hang           The core may kill the load for its own    tb_top io_error.
       error never commits, so the non-                         fault while the window is open. The rule
       interruptible window would never close.                  is in the interface specification.
DR-31  An AMO raised nonint_o and was entered    atomicity      The AMO sends its read-modify-write       tb_amo_snoop (another hart writing the
       as performed before it owned its line. A                 request first and raises nonint_o in the  AMO's line), tb_top random_atomic and
       snoop from another hart could then take                  cycle after its old word returns with     io_random, and the four-hart runs.
       the line and write the word before the                   the line locked. A kill before that
       AMO read it, so the AMO returned a newer                 cycle writes the old word back
       value than the one it replaced in the                    unchanged.
       order the other harts saw.
DR-32  A store-type walk was tagged when the     architectural  A flush or kill of the op turns its       tb_top random_atomic and io_random (the
       oldest op asked for it, and a kill did    error          store-type walk that has not left into a  walker checks the store type against the
       not cancel it, so the walk left after                    load-type walk.                           oldest op).
       the kill and the walker could set D for
       a store that never committed.
DR-33  A load predicted to depend on a store     missed         The SQ blocks a predicted load while the  tb_top storeset and storeset_mix, tb_lq
       set waited only for the last store of     function       named store or any older store has no     and tb_sq.
       the set. Stores of one set that resolved                 address, and the LQ keeps the prediction
       out of order let the load run ahead of                   until the named store leaves. A search
       an older set store without an address,                   hit is dropped when the load has gone
       and loads that were blocked in the pipe                  back to wait without data.
       were still named by the store-address
       search.
DR-34  An SC with aq was not a barrier for       ordering       An AMO, LR or SC with aq is a barrier     Litmus test sb_sc_aqrl, checker bug b15
       younger loads, so a load after an         violation      for younger loads until its result has    and tb_lq (SC with aq in the random
       SC.aqrl could read before the SC's                       completed.                                mix).
       store was performed.
DR-35  A hold ended with a snoop waiting on its  atomicity      A new block wins over the clear of the    Proof fv_lrsc_block (unbounded).
       line in the cycle a line event cleared                   old one in the same cycle.
       the block of the line before. The new
       block was set and cleared in one edge,
       so an LR took the line before the
       snoop was performed.
DR-36  Every new SB entry probed for ownership,  snoop bound    A new entry of a line held by an older    tb_top drain_spin_snoop,
       even of a line it held in M. The probe                   entry or by the last drained entry is     drain_snoop_wait and
       blocked snoops of the line and started                   owned at allocation. Only an install      lock_between_entries, tb_sb phase 5.
       the post-fill hold, and a snoop that                     starts the post-fill hold. A snoop of a
       met the drain lock was retried, so a                     set refuses the drain of that set as it
       snoop waited up to 13 cycles past the                    enters the coherence pipe.
       bound and returned stores committed
       after it.
DR-37  A Grant with its error bit set, which     hang           The MSHR marks the entry in error, keeps  tb_top drain_from_s_refused, tb_mshr
       refuses an Upgrade, stopped the block on                 the line in S, sends GrantAck, drops the  (refused Upgrades, line in S at the
       an assertion, while the interface                        waiting SB entries and pulses             GrantAck, every bus error seen).
       allows it.                                               bus_error_o.
DR-38  With a register that chose the MSHR       false report   The checker places a pending store at a   mp_rvwmo_alias (the same execution built
       coherence operation a cycle ahead,                       line image only when the image also       by hand, which failed before the fix).
       mp_max_random reported that a lh of one                  holds the store's other bytes in that     mp_max_random failed this way on the
       hart read byte 5 of another hart's sd                    line, or a younger pending store of the   revision with the register (seed 1).
       and the older value of byte 4. No store                  hart to them, because a store is written
       was split. Both bytes came from one                      whole.
       word, written earlier by an AMO whose
       result byte 5 equalled the fresh value
       later given to the sd, and the checker
       placed that byte of the sd at a line
       image taken before the sd drained.
DR-39  One to four stores and an I/O load        interrupt      drained counts a store passed by the      tb_top io_window on the default,
       dispatched together, committed at once.                  commit pointer in the same cycle          smallest and largest builds, assertions
       nonint_o rose for one cycle when the                     (sq_committing_o of tnl_alloc), so it is  a_window_held and
       commit pointer reached the load and                      exact for every reader.                   drained_without_late_store.
       fell the next, about 20 cycles before
       the ReadNoSnoop, because drained lagged
       the commit pointer by one cycle.
DR-40  A load to a page with an invalid leaf     architectural  The fault travels on the walk's done      tb_top fault_not_kept, tb_dtlb fault
       took its page fault, the PTE was made                    event to the ops waiting on it, each      phase.
       valid without sfence.vma, and the load                   taking the cause of its own access type,
       faulted again with no walk: the DTLB                     and no entry is filled.
       kept a 4 KiB fault entry.
DR-41  Sixteen committed stores to lines of one  performance    A way holding a line that a store-buffer  tb_top sb_one_set (N = 4, 7, 8, 12
       8-way set, grants 40 to 80 cycles late.                  entry owns is kept from victim choice,    and 16, one round trip per
       Younger entries' fills evicted lines                     with the rule of DR-44, and the one-set   DCACHE_WAYS - 1 lines), tb_dcache and
       granted to older entries before they                     drain bound of the interface              tb_sb keep phases, assertion
       drained, and the drain fell to one line                  specification, section 9, counts a round  victim_spares_kept_way.
       per round trip (343 to 1,209 cycles).                    trip per DCACHE_WAYS - 1 lines.
DR-42  The walker held a store-type walk off     architectural  A store, AMO or SC that walks with the    tb_top store_walk_kill on three builds,
       for 20 cycles and the core killed or                     store type is non-interruptible from the  tb_dtlb window phase.
       flushed the store meanwhile. The                         cycle before its request is offered
       request stayed valid and the walker set                  until it commits (interface
       D for a store never performed.                           specification, section 3.6).
DR-43  A GrantData beat arrived before the       protocol       Not changed in the RTL. The interface     The home's GrantAck watchdog in every
       victim choice of its MSHR, or in its      timing         specification, section 3.8, gives no      tb_top run, which also prints the
       cycle, and was parked in an early-grant                  cycle bound for GrantAck and names what   longest GrantAck delay, and
       slot. Its GrantAck came 5 cycles after                   the install waits for, none of which is   tb_home_check.
       the later of the two, and up to 69                       a grant to the block.
       cycles while other grants' beats arrived
       back to back (bound 4).
DR-44  Committed stores to lines of one set      protocol       An entry behind the head asks for its     tb_top sb_set_loads (three runs and
       filled the SB while loads and younger     timing         line only while at most DCACHE_WAYS - 2   sb_set_loads_sv39), tb_sb (ask limit per
       entries missed in that set. Every way                    older entries of the SB are of its set,   set), tb_dcache, assertions
       whose line an SB entry held was kept                     and only such entries keep their ways,    a_ask_set_room, a_set_keeps,
       from every victim choice but the head's,                 so one way of every set is free of        victim_spares_kept_way and
       so the grants of loads and younger                       keeps. The head has no fallback of its    kept_ways_leave_one.
       entries were parked, with their                          own, and the 511-cycle lift of every
       GrantAcks held, until the head drained.                  keep is removed. A kept way is a victim
       The head's own choice fell back to kept                  only as DR-46 allows.
       ways and evicted lines that younger
       entries held, which then asked for them
       again.
DR-45  A younger load missed the DTLB in the     interrupt      The slot for which the window opened      tb_top store_walk_younger on three
       cycle the store-type window opened. The                  goes first in the cycle after nonint_o    builds, the top-level check of the
       window was armed on the lowest pending                   rises, ahead of any lower slot.           request after each rise of nonint_o, the
       walk slot, and the younger miss could                                                              window slot case of tb_dtlb, assertion
       take a lower slot in that cycle, so its                                                            window_slot_first.
       load-type walk was offered first and the
       store-type request waited behind it with
       nonint_o already high.
DR-46  Two harts. On each, the SB head and a     hang           At most DCACHE_WAYS - 1 ways of a set     tb_top held_grants, held_grants_loads
       load miss reserved the two ways of a set                 are reserved by requests that have had    and max_held_grants, tb_mshr and
       not kept by six younger SB entries, and                  no grant, so a granted request finds a    tb_dcache cases, assertions
       their grants were held by the home                       way that is neither kept nor waiting on   a_waiting_leaves_one,
       behind the other hart's GrantAcks. The                   a grant, or takes a kept way when the SB  victim_leaves_waiting_room and
       grants of two further loads of the set                   head does not hold its line. The entry    probe_leaves_waiting_room.
       then found no way and were not                           that loses the line asks again. No
       acknowledged, and those were the                         GrantAck waits for a grant to the block.
       GrantAcks the other hart's grants waited
       for. Eight reserved ways with no keeps
       hang the same way.
DR-47  Random traffic with grants withheld       hang           Victim choices of granted requests go     tb_top random_held_dense and the other
       behind the block's own GrantAcks. Two                    ahead of the probes and victim choices    random_held runs, tb_mp cross_held,
       requests without their grants, in two                    of requests without their grants, after   planted fault row 53.
       sets, retried their victim choices in                    installs.
       turn, and each retry left the
       round-robin pointer just past the other.
       Four granted requests of one of the sets
       never reached the coherence port, so
       their GrantAcks, which the withheld
       grants waited for, were never sent.
=====  ========================================  =============  ========================================  ========================================

7 Review of the miss queue
================================================================================

The miss queue of ``tnl_mshr`` (misses and ownership requests that find no
MSHR wait inside the unit, and an ownership request is looked up before it
takes an MSHR) was reviewed before it was built by working cases through its
proposal. The four findings and their fixes as built are listed below.

=====  ========================================  =============  ========================================  ========================================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ========================================
MQ-1   Allocation from the queue was triggered   hang           The oldest eligible entry allocates in    tb_mshr queue_idle_sb (SB request into
       by an MSHR freeing. An SB request queued                 every cycle that is not a flush cycle     an idle MSHR file) and queue_flush_free
       for its lookup while every MSHR was                      whenever the free count allows it, 1 for  (flush in the cycle after a free),
       idle, or a load whose allocation cycle                   an entry with SB owners and 2 for a load  random flushes of tb_mshr, assertions
       after the last free was a flush cycle,                   entry. No free event is involved.         a_queue_level_own and a_queue_level_load.
       then waited for a free that never came.
MQ-2   A victim response for the line of a       coherence      The moving entry takes blocked and        tb_mshr random runs (victims of queued
       queued SB request came in the cycle the   violation      blocker from its queue entry with the     SB lines), assertion a_req_not_victim_line
       entry moved to an MSHR. The queue                        victim response and the WbAck of that     and the REQ-before-WbAck check of the
       entry's update was lost and the MSHR                     cycle applied, as a new ownership         unit's home.
       was not blocked, so its ReadUnique could                 allocation does.
       leave before the Evict's WbAck.
MQ-3   The WbAck of a queued SB request's        hang           As MQ-2: a WbAck of the blocker in the    tb_mshr wback_late runs and random runs,
       blocker came in the cycle it moved. The                  cycle of the move clears blocked.         the SB watchdog of tb_mshr.
       MSHR copied blocked and waited for a
       WbAck that had already passed.
MQ-4   The direct REQ path sent every direct     wrong outcome  The queue head is the first requester of  tb_mshr random runs (refused grants of
       REQ as ReadShared and did not look at     on an error    the direct path, with its own op and its  queued SB lines), assertion
       blocked, so a queued SB line would leave  grant          blocked bit.                              a_req_direct_op.
       as ReadShared while its MSHR held
       ReadUnique, and a refused grant dropped
       committed stores.
=====  ========================================  =============  ========================================  ========================================
