================================================================================
Tonbridge-LSU design review
================================================================================

1 Review of the plan
================================================================================

The plan was reviewed against the Tonbridge-LSU requirements before any design
work, by working concrete cases through it and recomputing its budgets. Only
faults shown by a failing case were kept. Each finding, its severity, the fix
and the test or run that covers it are listed below. A test marked not yet
written does not exist in the repository yet.

=====  ========================================  =============  ========================================  ==============================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ==============================
DR-1   Stores Sa (A+4), Sb (A+4, address         data           Each executed load records its oldest SQ  top-level test of this
       unknown) and Sc (A) come before a load L  corruption     source and whether it read the SB or the  sequence, not yet written.
       of A, which takes bytes 0 to 3 from Sc                   cache. An overlapping store flags the     Forwarding proof, not yet
       and 4 to 7 from Sa. When Sb resolves,                    load when it read the SB or cache or      written.
       the old rule saw that L used a store                     when the store is younger than that
       younger than Sb and let L keep the stale                 source.
       bytes of Sa.
DR-2   A load miss and a later store miss to     data           One MSHR per line. Same-cycle misses are  directed tests of the three
       line X, two pipes missing X in one        corruption     compared and the younger joins. A weaker  cases and MSHR unit test, not
       cycle, or two allocations in one set                     pending request gets an upgrade flag.     yet written. One-hot way-hit
       choosing the same way each left X in two                 One allocation per set per cycle, and     assertion.
       ways.                                                    the victim excludes reserved ways and
                                                                ways holding the line.
DR-3   In message passing, the reader's fence    ordering       A FENCE completes at the ROB head, after  MP litmus test with fences,
       r,r completed while its older load of y   violation      every older load, and also after the      not yet written (FENCE is not
       still missed, so the load of x read the                  drain when its predecessor set holds W.   built).
       old value and y=1, x=0 was seen.
DR-4   A load spinning on the bank of the SB     hang           The drain ranked above loads after 8      hang test with a spinning
       head starved the drain, which ranked                     refusals, or while a snoop, FENCE, AMO,   same-bank load, a snoop to the
       below loads. The drain held its line                     I/O access or sfence.vma waited on the    SB line and a watchdog, not
       lock meanwhile, so the in-order snoop                    SB, and the lock covers only the granted  yet written.
       queue stopped and several harts hung.                    writes. Since the array change, the
                                                                drain uses the bank write port, which
                                                                loads never use.
DR-5   An SB entry lost its line after its       hang,          SB entries track ownership, and the head  directed tests of both cases,
       early ReadUnique, and the head waited     coherence      re-requests it through the reserved       not yet written. L1-L2 message
       for M forever. Separately, an S line      violation      MSHR. An Upgrade reserves its S way,      model (make model).
       with an Upgrade pending was evicted, and                 which victim choice skips and which
       the core then held M without data.                       stays reserved after a SnpInvalidate.
DR-6   An SC or AMO performed at the ROB head    data           The non-interruptible flag is held from   interrupt kill inside that
       was killed by an interrupt before it      corruption     the SC reservation check, the AMO lock    window, not yet written
       committed and was performed a second                     or the I/O send until the op commits.     (atomics and I/O are not
       time.                                                                                              built).
DR-7   With the WBB full, a miss invalidated     data           A dirty victim needs a free WBB entry     full WBB with a snoop to the
       its dirty victim before the data was      corruption     first. Capture and invalidation are one   victim, not yet written.
       captured, and a snoop then answered I                    coherence operation, so a snoop finds
       without data, or the grant overwrote the                 the line in the cache or in the WBB.
       victim.
DR-8   A speculative store to a page with D      architectural  A store-type walk is sent only for the    walker-model check that D is
       clear asked for a walk, and the walker    error          oldest uncommitted op (see also DR-20).   set only for stores that
       set D for a store that was later                                                                   commit, not yet written.
       flushed.
DR-9   With a registered ready that meant four   weak proof     Registered free counts, and the core      allocation proof with a cover
       free entries, the proof configuration                    presents a group that fits them.          of a partly full queue, not
       could dispatch only into empty queues,                                                             yet written.
       so the proof never saw a partly full
       queue.
DR-10  A fill wrote its tag into a 64x256 row    data           Tag writes are a read-merge-write of the  back-to-back fills into one
       that holds every way, and with no write   corruption     row from the coherence copy, with a       set at 4, 8 and 16 ways, not
       mask it overwrote the tags of the other                  second write to the same set forwarded    yet written.
       ways.                                                    into the merge.
DR-11  Sixteen TOR PMP entries checked and       timing         The compares are registered in S2 and     make synth at PMP_ENTRIES 16
       applied in S2 left no margin at 2.5 ns,   failure        applied in S3, where a fault turns the    and 64, not yet run.
       and 64 entries needed about 2.95 ns.                     writeback into a cancel.
DR-12  On an L1-resident triad the drain wrote   missed target  The drain writes one word into every      L1-resident throughput test,
       one word per cycle below loads, so a                     bank its line still needs in each cycle,  not yet written.
       line took 9 cycles against 8.4 needed,                   and prepares the next head during the
       giving 0.89 stores per cycle.                            last write.
DR-13  With WbAck 40 cycles away a WBB entry     missed target  WriteBack and Evict travel on the         streaming-miss fill-rate test,
       was held about 44 cycles, so dirty                       ordered RSP channel, the WBB entry is     not yet written. L1-L2 message
       victims capped fills at about 0.27 per                   freed once the flits are taken, and the   model (make model).
       cycle.                                                   MSHR keeps the victim address until
                                                                WbAck. A snoop after the WriteBack
                                                                answers I without data.
DR-14  The SSIT needed 1,024-row macros, which   unbuildable    Four 6-bit IDs per row of                 make synth macro count and MDP
       do not exist, and the nearest made the                   fakeram7_256x32. Training is a            unit test, not yet written
       predictor larger than the data array.                    read-merge-write, and a lookup that       (the predictor is not built).
                                                                meets it returns no prediction.
=====  ========================================  =============  ========================================  ==============================

2 Second review of the plan
================================================================================

A second review worked the fixed plan through again. Its cases and their
dispositions are listed below.

=====  ========================================  =============  ========================================  ==============================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  ==============================
DR-15  A store completed to the ROB before its   data           Fixed. The completion of a store waits    top-level store-load violation
       LQ search had ended, so it could commit,  corruption     until its search has ended, and the       test, not yet written.
       and a younger load that had read stale                   flush request comes out no later than
       data retired before the flush request                    that completion.
       came out.
DR-16  A hart spinning on LR renewed the hold    hang           Rule in the specification, as the         spinlock acquire loop without
       on its line with every LR, so the snoop                  atomics unit is not built. An LR never    SC under a watchdog, not yet
       for the store that would release the                     extends a hold already running, and when  written.
       lock waited forever.                                     a hold ends a snoop waiting for that
                                                                line is served before any LR may lock it
                                                                again.
DR-17  AMO and SC addresses were never compared  data           Rule in the specification, as atomics     AMO and SC against younger
       with younger loads that had already       corruption     are not built. An AMO or SC address       executed loads, not yet
       executed, so such a load could keep data                 resolved in a load pipe is written to     written.
       older than the atomic write.                             its SQ entry and makes the same LQ
                                                                search as a store before the op
                                                                completes.
DR-18  An empty SB was taken to mean that every  ordering       Rule in the specification. Drained means  sfence.vma right after
       older store had drained, while committed  violation      the SB is empty and no committed store    committed stores, not yet
       stores could still be waiting in the SQ.                 is left in the SQ. sfence.vma uses it     written.
                                                                now, and AMO, LR, SC, I/O and FENCE will
                                                                when they are built.
DR-19  With dirty victims, each line needed a    missed target  Upheld and fixed. The data array keeps    streaming-miss throughput
       victim read, fill writes, drain writes                   4 banks by PA[4:3], each split by PA[5]   measurement in make test, not
       and load reads on the same one-port                      into halves of one-read one-write         yet written.
       banks, so four banks could not sustain                   register files. Fills and drains use the
       0.3 fills per cycle.                                     write port, victim and load reads the
                                                                read port, for a ceiling of 0.5 lines
                                                                per cycle.
DR-20  A speculative store that missed the DTLB  architectural  Fixed. A store or AMO miss that is not    top-level D-bit test and DTLB
       walked with the store type, so the        error          the oldest uncommitted op walks with the  unit test, not yet written.
       walker set D for a store that could                      load type. Only the oldest walks with
       still be flushed.                                        the store type.
=====  ========================================  =============  ========================================  ==============================

3 Review of the data array change
================================================================================

The change to eight one-read one-write banks was reviewed in the same way. Its
finding is listed below.

=====  ========================================  =============  ========================================  =============================
ID     Failing case                              Severity       Fix                                       Covered by
=====  ========================================  =============  ========================================  =============================
DR-21  A load reads a row in the cycle a drain   data           The SB entry stays visible to forwarding  top-level test of loads to a
       writes it and receives the old word. A    corruption     through the cycle after its last write,   draining line, not yet
       victim or snoop read in the cycle of a                   so the load takes the new bytes from the  written. Data cache unit test
       drain write would do the same, and a                     SB. The line lock covers every drain      of same-row read and write,
       fill beat and a drain word can meet on                   write, so a victim or snoop read never    not yet written.
       one bank.                                                meets one. A fill beat outranks the
                                                                drain, whose word waits.
=====  ========================================  =============  ========================================  =============================
