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
       unknown) and Sc (A) come before a load L  corruption     source and whether it read the SB or the  tb_sq corner case. Forwarding proof, not
       of A, which takes bytes 0 to 3 from Sc                   cache. An overlapping store flags the     yet written.
       and 4 to 7 from Sa. When Sb resolves,                    load when it read the SB or cache or
       the old rule saw that L used a store                     when the store is younger than that
       younger than Sb and let L keep the stale                 source.
       bytes of Sa.
DR-2   A load miss and a later store miss to     data           One MSHR per line. Same-cycle misses are  tb_mshr (random misses from two pipes
       line X, two pipes missing X in one        corruption     compared and the younger joins. A weaker  and the SB), the one-hot way-hit
       cycle, or two allocations in one set                     pending request gets an upgrade flag.     assertion and tb_top dr2 (all three
       choosing the same way each left X in two                 One allocation per set per cycle, and     cases).
       ways.                                                    the victim excludes reserved ways and
                                                                ways holding the line.
DR-3   In message passing, the reader's fence    ordering       A FENCE completes at the ROB head, after  MP litmus test with fences, not yet
       r,r completed while its older load of y   violation      every older load, and also after the      written (FENCE is not built).
       still missed, so the load of x read the                  drain when its predecessor set holds W.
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
DR-6   An SC or AMO performed at the ROB head    data           The non-interruptible flag is held from   Interrupt kill inside that window, not
       was killed by an interrupt before it      corruption     the SC reservation check, the AMO lock    yet written (atomics and I/O are not
       committed and was performed a second                     or the I/O send until the op commits.     built).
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
DR-9   With a registered ready that meant four   weak proof     Registered free counts, and the core      Allocation proof with a cover of a
       free entries, the proof configuration                    presents a group that fits them.          partly full queue, not yet written.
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
DR-13  With WbAck 40 cycles away a WBB entry     missed target  WriteBack and Evict travel on the         Message model (make model): victim
       was held about 44 cycles, so dirty                       ordered RSP channel, the WBB entry is     address held until WbAck, snoop after
       victims capped fills at about 0.27 per                   freed once the flits are taken, and the   the WriteBack. tb_top tput_miss and
       cycle.                                                   MSHR keeps the victim address until       tb_mshr in streaming mode. Directed test
                                                                WbAck. A snoop after the WriteBack        request_after_wback, not yet written.
                                                                answers I without data.
DR-14  The SSIT needed 1,024-row macros, which   unbuildable    Four 6-bit IDs per row of                 make synth macro count and MDP unit
       do not exist, and the nearest made the                   fakeram7_256x32. Training is a read-      test, not yet written (the predictor is
       predictor larger than the data array.                    merge-write, and a lookup that meets it   not built).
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
DR-16  A hart spinning on LR renewed the hold    hang           Rule in the specification, as the         Spinlock acquire loop without SC under a
       on its line with every LR, so the snoop                  atomics unit is not built. An LR never    watchdog, not yet written.
       for the store that would release the                     extends a hold already running, and when
       lock waited forever.                                     a hold ends a snoop waiting for that
                                                                line is served before any LR may lock it
                                                                again.
DR-17  AMO and SC addresses were never compared  data           Rule in the specification, as atomics     AMO and SC against younger executed
       with younger loads that had already       corruption     are not built. An AMO or SC address       loads, not yet written.
       executed, so such a load could keep data                 resolved in a load pipe is written to
       older than the atomic write.                             its SQ entry and makes the same LQ
                                                                search as a store before the op
                                                                completes.
DR-18  An empty SB was taken to mean that every  ordering       Rule in the specification. Drained means  Directed test sfence_after_stores, not
       older store had drained, while committed  violation      the SB is empty and no committed store    yet written.
       stores could still be waiting in the SQ.                 is left in the SQ. sfence.vma uses it
                                                                now, and AMO, LR, SC, I/O and FENCE will
                                                                when they are built.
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
       drain write would do the same, and a                     SB. The line lock covers every drain      its last write). Directed test
       fill beat and a drain word can meet on                   write, so a victim or snoop read never    draining_line_loads and a tb_dcache
       one bank.                                                meets one. A fill beat outranks the       cover of a same-row read and write, not
                                                                drain, whose word waits.                  yet written.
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
