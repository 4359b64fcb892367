================================================================================
Tonbridge-LSU microarchitecture
================================================================================

1 Design
================================================================================

Tonbridge-LSU (``tnl_top``) is the load-store unit and L1 data cache of a
64-bit RISC-V out-of-order core, built for ASAP7 at 400 MHz (2.5 ns). Loads run
speculatively and out of order on ``LOAD_PIPES`` load pipes. Store addresses
run on one store-address pipe, and store data arrives on its own port. A store
waits in the store queue (SQ) until it commits, moves into a line-combining
store buffer (SB), and drains from there into a write-back, VIPT,
MESI-coherent data cache. Misses, victims and snoops meet the L2 home on four
valid/ready channels. The signals, timing and outcomes seen at the ports are
given in the Tonbridge-LSU interface specification, and this document describes
how the block produces them.

The units and their main connections are shown below.

::

                       dispatch x4
                            |
                     +-------------+
                     |  tnl_alloc  |
                     +-------------+
                       |         |           issue std
                       v         v          /
                  +--------+ +--------+ <--+    commit   +--------+
                  | tnl_lq | | tnl_sq |------------------>| tnl_sb |----- ownership ------+
                  +--------+ +--------+                   +--------+                     |
          replay,   |    ^        | forward       forward  |      | drain, lock            |
          search    v    |        v                        |      v                        v
                 +------------------------------+ <-------+  +------------+  fill  +------------+  REQ, RSP
  issue load --> |  tnl_pipe x P (loads)        | load read  | tnl_dcache |<------>|  tnl_mshr  |<=========> L2
  wakeup, wb <-- |                              |----------->|            |  coh   |   + WBB    |  SNP, GNT
  completion <-- +------------------------------+            +------------+        +------------+
  issue sta ---> |  tnl_pipe (store address)    |
                 +------------------------------+
                       |
                 +------------+
                 |  tnl_dtlb  |<=====> walker
                 +------------+

2 Units
================================================================================

The units are listed below. The queues are circular, and their entries are
named by an index with a wrap bit.

==========  ==============================================================  =================  =====
Unit        Function                                                        State              Built
==========  ==============================================================  =================  =====
tnl_alloc   LQ and SQ allocation for up to four ops per cycle, free         pointers, counts   yes
            counts, head and commit pointers, tail recovery after a flush
tnl_pipe    address add, split at 8-byte boundaries, DTLB and tag lookup    stage registers    yes
            in parallel, forwarding merge, alignment and extension. One
            instance per load pipe and one for store addresses.
tnl_dtlb    fully associative DTLB with LOAD_PIPES+1 ports, 4 KiB, 2 MiB    flops              yes
            and 1 GiB pages with ASID and global bit, walk table, PMP and
            PMA, sfence.vma, translation input register
tnl_lq      load state and wait reasons, replay scheduling, store-address   flops              yes
            search for ordering violations
tnl_sq      store address and data, byte-masked youngest-older forwarding,  flops              yes
            blocking-store tracking, in-order hand-over to the SB
tnl_sb      committed line entries, write-combining, early ownership,       flops              yes
            in-order drain, forwarding
tnl_dcache  data and tag arrays, MESI state, PLRU, per-bank arbitration,    RAM macros, flops  yes
            coherence operations, line locks
tnl_mshr    MSHRs with load merging, victim choice, write-back buffer       flops              yes
            (WBB), L2 channels, snoop queue and races
tnl_mdp     store-set predictor (1,024-entry SSIT, 64-entry LFST)           RAM, flops         yes
tnl_amo     AMO, LR and SC at the ROB head under a line lock                flops              yes
tnl_io      uncached and MMIO accesses at the ROB head                      flops              yes
tnl_top     instances and wiring, result filter after a flush               none               yes
==========  ==============================================================  =================  =====

3 Load pipeline
================================================================================

3.1 Stages
--------------------------------------------------------------------------------

A load issued in cycle t passes one stage per cycle and writes back from a
register in t+4, so a dependent op can issue in t+4. The work of each stage is
listed below.

========  ================================================================================
Stage     Work
========  ================================================================================
S0 (t)    Add base and offset, detect an 8-byte crossing, pick the bank from VA[5:3]. A
          replay claimed by the LQ in the cycle before takes the slot instead of a new
          issue. The LQ tag of the op is sent to the LQ, which answers with its store-set
          prediction in the same cycle.
S1        DTLB lookup and permission check. Compare the LQ tag with the oldest barrier.
          Read the pipe tag copy at set VA[11:6]. Request the data bank, which reads all
          ways at that row. Compare the SQ and SB on PA[11:3] and byte mask, which equal
          the virtual bits, and send the registered prediction with the SQ request.
S2        Tag compare against the DTLB PPN and way select. Confirm SQ and SB matches on
          the PPN and pick the youngest older source per byte. Register the PMP and PMA
          compares. Decide hit, miss or block, and register the wakeup.
S3        Apply the PMP and PMA result, which turns a fault into a cancel and an exception
          completion and sends an I/O load to the ROB head. Merge bytes with priority SQ,
          SB, cache. Align, sign- or zero-extend, NaN-box. Send a miss to the MSHRs.
          Drive the wakeup.
WB (t+4)  Drive writeback and completion from registers and write the outcome of the pass
          into the LQ entry.
========  ================================================================================

The wakeup goes out in t+3 for a load that reached S2 with nothing known to
fail. One cycle later the same tag appears as a writeback or as a cancel,
whatever happened in between, so a flush never leaves a wakeup open. A split
load takes two passes on consecutive cycles and writes back in t+5. A pass
that cannot finish records in the LQ entry why it stopped and what it waits on
(an SQ index, a walk ID or an MSHR ID), using the wait reasons of
``wait_reason_e``. The LQ replays the oldest ready load for each pipe, claiming
the slot a cycle ahead by dropping the registered issue ready.

``tnl_pipe`` is a wrapper around three stage modules, listed below. The store-address
pipe uses the same modules with ``IS_STORE`` set.

===================  ======  ===================================================================
Module               Stages  Contents
===================  ======  ===================================================================
``tnl_pipe_agu``     S0      source select, address add, split, second-pass and held-pass
                             registers, issue ready, store re-issue buffer
``tnl_pipe_xlate``   S1, S2  DTLB, barrier and alignment checks, bank and forwarding requests,
                             PMP request, byte-source select, wakeup decision
``tnl_pipe_result``  S3, WB  PMP and PMA outcome, miss request, byte merge, split hold, align
                             and extend, writeback, completion, LQ result or SQ update
===================  ======  ===================================================================

3.2 Outcome of a pass
--------------------------------------------------------------------------------

Every pass ends in exactly one outcome. The rows below are checked in order, and
the first that applies decides. A plain load is a ``UOP_LOAD`` that is not a
head result. AMO and SC take the store causes and LR the load causes.

===  ===========================================================  ===================================
Row  Condition                                                    Outcome
===  ===========================================================  ===================================
1    replay with ``exc`` set                                      completion with its cause and tval
2    head result (``done``)                                       completion, writeback when ``wb``
3    first pass sent back because a replay claimed the slot       ``WAIT_RETRY``
4    AMO, LR or SC off its natural alignment                      misaligned (AMO, SC 6, LR 4)
5    plain load younger than the oldest barrier                   ``WAIT_BARRIER``
6    DTLB page fault                                              page fault (13, 15)
7    DTLB access fault                                            access fault (5, 7)
8    DTLB miss                                                    ``WAIT_WALK``, ``WAIT_WALK_SLOT``
9    PMP fault, PMA no memory, or PMA I/O for an AMO, LR, SC or   access fault (5, 7)
     for an access off its natural alignment
10   AMO, LR or SC                                                ``WAIT_HEAD``, ``io`` = 0
11   bank or tag port lost                                        ``WAIT_RETRY``
12   SQ block: no data, partial cover or atomic source, or        ``WAIT_STORE_DATA``,
     predicted store without an address                           ``WAIT_STORE_LEAVE``,
                                                                  ``WAIT_STORE_ADDR``
13   PMA I/O                                                      ``WAIT_HEAD``, ``io`` = 1
14   cache miss                                                   ``WAIT_MSHR``, ``WAIT_MSHR_FULL``
                                                                  or ``WAIT_RETRY``
15   plain load cancelled in S3 by the store-address search       ``WAIT_RETRY``
     (section 5.1)
16   none of the above                                            writeback and completion
===  ===========================================================  ===================================

The tval of a fault is the first address of its pass, so the second part of a
split load reports the start of its word. The misaligned check of an AMO, LR or
SC ranks above translation faults and needs no DTLB lookup. For a plain load,
rows 9, 13 and 15 are only known in S3, after the wakeup of t+3, so they end
with a cancel in t+4.
The barrier and every other row that turns a plain load into a wait are known
by S2, so no wakeup is sent for them. A load stopped by the barrier is not
translated and reports no address, so it is not seen by the store-address
search or by a line event until it runs again.

3.3 Ops at the ROB head
--------------------------------------------------------------------------------

AMO, LR and SC are issued on a load port. They translate with the AMO access type
(LR with the load type), are checked against PMP and PMA, and leave the pipe
with ``WAIT_HEAD`` and the word address and byte mask of the access. They make no
cache access, no forwarding request and no miss request, take no second pass,
and send no wakeup. An aligned plain load to an I/O region leaves in the same
way with ``io`` set, after a cancel in t+4. ``tnl_amo`` and ``tnl_io`` perform
these ops once they reach the ROB head.

A result produced at the head comes back from the LQ as a replay with ``done``
set. It takes the slot like a replay and makes no access, and its data rides in
the address field of the stage registers. Its events are listed below, for a
claim in t-1.

=====  ==========================================================================
Cycle  Event
=====  ==========================================================================
t      the result enters S0
t+3    wakeup, when ``wb`` is set and no exception is carried
t+4    writeback with ``cancel`` clear and the extended data, completion with
       ``exc``, ``cause`` and ``tval``, LQ result with ``WAIT_NONE`` and
       ``completed`` set
=====  ==========================================================================

A flush that kills the result in any stage removes it like a load. In S3 that
turns the writeback of t+4 into a cancel and suppresses the completion.

The store-address pipe applies the I/O rule of row 9 to stores. A misaligned
store to an I/O region completes with a store access fault, and an aligned one
writes its SQ entry with the attribute ``PMA_IO``.

4 Store path
================================================================================

The store-address pipe is an instance of ``tnl_pipe``. It adds, splits,
translates and checks PMP and PMA like a load, then writes the SQ entry in S3
with the word address and byte mask of each part and the PMA attribute. In the
same cycle the LQ compares the address with the younger loads that have
executed or are in the load pipes, and it selects the oldest load that
returned stale data a cycle later. The flush request and the end of the search
come out together, and the SQ completes the store only after the search has
ended and both address and data are present. A load that read stale data can
therefore not commit.

A store that misses the DTLB while it is not the oldest uncommitted op is
walked with the load access type, so that a store which is later flushed does
not make the walker set D. A store that hits an entry with D clear while it is
not the oldest is translated anyway and writes its SQ entry with the address
and a flag that holds its completion. It forwards and is searched like any
other store. Once the commit pointer reaches it, the SQ issues it again
through the store-address pipe, whose DTLB lookup now walks with the store
access type. The walker sets D, and the store completes, or completes with a
store page fault, when that walk returns.

AMO and SC entries receive their data on the store-data port like stores and
keep it as issued, because they never forward and the atomics unit reads it
from the head entry. Their address is written only at the ROB head, when
``tnl_amo`` asks for an address pass. The SQ sends that pass on the same claim
as a store re-issue, ahead of any store, with the virtual address and size
given by the request, and the pipe then writes the entry and starts the LQ
search as for a store. The head entry is shown to ``tnl_amo`` with its address
state, its data and the cause and tval of a fault on the pass. An AMO or SC
entry leaves at commit without entering the SB, because memory has already
been written or the SC failed.

A load whose store-set prediction names a store that is still in the SQ under
the same tag, older than the load, and without an address is answered with
``FWD_BLOCK_ADDR`` and that store's tag. The check uses the address state in
S2, so a store whose address arrives while the load is in S1 does not hold it.
The atomic, partial-cover and missing-data blocks take precedence.

Once the commit pointer passes a store, the SQ hands it to the SB, one store
per cycle in order. The store merges into an SB entry of the same line that is
not draining and is not behind a barrier, or allocates a new entry. A new
entry whose line is held by an older entry, or by the last entry that drained,
is owned at allocation in that way and sends no request. Any other new entry
probes the coherence tag copy, and when its line is not in M or E it asks the
MSHRs for ownership (ReadUnique, or Upgrade from S) once it has room in its
set, as described below. A probe blocks snoops of its line while it is in
flight, so a probe for every entry would keep a snoop waiting behind a run of
stores committed after it. A snoop or eviction of the line clears the
ownership of every entry and of the remembered line. An entry that loses a
line it was granted asks for it again at once, but only once, because two
harts that store to the same lines would otherwise take them from each other
without end. After a second loss the entry waits until it is the head, which
re-requests its line through the MSHR kept for the oldest requester.

The head asks at once. An entry behind the head has room in its set while at
most DCACHE_WAYS - 2 older entries of the SB are of its set, counting every
entry that is neither lingering nor uncached, and it asks only while it has
room. The entries of a set that hold or ask for lines are therefore among its
DCACHE_WAYS - 1 oldest, and only those keep their ways from victim choice
(section 6.3). An entry that was owned at allocation from the last drained
entry without room keeps nothing, so it may lose the line, and it then asks
again once it has room. The SB also shows the victim choice whether its head
holds its line (``head_ready_o``, from a flop).

Asking for the further lines of a set ahead of the drain was built and met
the one-set drain target of the interface specification, section 9. Their
lines then had to be installed unkept whenever the head waited for its own
grant, and loads of the set evicted them (27 store lines requested twice in
top_sb_set_loads).

Several entries of one line can have requests in flight at once (merged
into one MSHR, waiting in the MSHR intake or in the miss queue), so a refused
grant is dropped by line and not by entry. With each bus_error_o pulse of a
refused ownership grant the MSHRs show its line to the SB (``own_drop``), from
the same register stage as the pulse. In that cycle every entry that is not
lingering, uncached or atomic compares its line with it, and a hit clears the
entry's byte mask and closes it. The SQ hands a store to the SB in the cycle
after it commits, so a store of the line handed over in the pulse cycle
committed before the pulse and is dropped too. Its bytes merge into an entry
that is cleared, or it starts an entry that is formed empty and closed. A
store handed over later starts a new entry, which asks for the line. The
compares read registers only, and a hit also takes the entry out of
forwarding in S1 and S2 of the pulse cycle, so no load is given a dropped
byte from the pulse cycle on.

The answer to an entry and the pulse of its refusal come from two arbiters
in the MSHRs and can arrive in either order. An entry answered with an error
before its pulse keeps its stores and asks no more until the pulse drops it.
A dropped entry whose request is still in flight keeps its place until the
answer, because the MSHRs name it by its index until then. The answer only
ends that wait, and a grant is taken without a write. At the head a dropped
entry leaves without a write once no request of it is in flight. A line is
never in M or E while a refusal of it is owed, so a pulse never meets an
owned or draining entry.

The head entry drains when its line is in M or E. In each cycle it offers one
word to every bank it still needs, with the byte mask, and each bank grants or
refuses its word independently, so a full line can drain in one cycle. The
line is locked from the first granted write to the last, which keeps the lock
a few cycles long. The entry stays visible to forwarding through the cycle after
its last write, because a load that read the same row in the cycle of the
write received the old word. The next head is prepared during the last write.
A snoop of the set refuses the drain in the cycle it enters the coherence
pipe, so it finds no lock taken in that cycle when it reads the state. It is
still retried on the lock when the head entry was granted only some of its
words in the cycle before (a fill beat refuses the banks of its half of the
line), because the lock then stays up until the last word. Only one snoop is
in the pipe at a time, so the drain keeps at least two cycles in every four.

The kinds of SB entry and how each leaves the head are listed below.

==========  ===============================================  ===========================================
Entry       At the head                                      Leaves when
==========  ===============================================  ===========================================
store       masked words into the banks while the line is    the last word is granted
            in M or E
uncached    shown on ``io_store_o`` to ``tnl_io``, with no   ``io_store_done_i`` pulses
            ownership request
AMO         ownership, one-bank read, then the new word      the new word is granted
            written as a masked drain
LR          ownership, one-bank read                         the word returns
SC          masked write of one word into the held way       the word is granted
==========  ===============================================  ===========================================

An uncached store takes its own entry, which is closed at allocation, and it
closes every older entry, so nothing merges across it in either direction. An
atomic request is taken only into an empty SB, so its entry is the head at
once, and no store commits until it has left. The read of an AMO or LR is a
drain request with ``read`` set and one bank valid, and it locks the line from
its grant. The AMO entry keeps the lock until its new word is granted. The LR
entry keeps the lock for one cycle after its word returns, which is the cycle
in which the hold of ``tnl_amo`` takes over. An SC, and an LR to a line already
held, arrive with the held way and skip the ownership request. Atomic entries
rank above loads and are not visible to forwarding. A refused ownership
request ends an atomic entry at once with an error response. The data array
must return the word of a read no earlier than the cycle after its grant,
because the entry starts waiting for it only then.

When a snoop reports that it found the head entry's line locked, the drain
becomes urgent, and when that entry leaves, the SB remembers the line. No later
entry of that line drains or reads until the line event of the snoop has been
seen, so the SB never carries its lock from one entry to the next while a
snoop waits. A held atomic entry is exempt, because its line cannot be snooped
until the hold ends. Only the most recent such line is remembered, so a second
one before the first snoop is served lifts the wait on the first. A snoop that
finds the lock in the cycle after the head has left is charged to the next
head of its line, and the line event of that snoop ends the wait even when it
comes before that head leaves. Otherwise a head that is refused in the cycle of
the snoop would leave the line remembered with no snoop owed, and the next
entry of the line would wait for a line event that never comes.

5 Forwarding and memory ordering
================================================================================

Each byte of a load takes the youngest older store to that byte, searching the
SQ, then the SB, then the cache. In the SQ each byte comes from the youngest
older store whose mask covers it. The load waits on a blocking store when that
store has no data yet, when the SQ stores together cover only part of the load
(until the youngest overlapping store has left the SQ), or when the overlap is
an AMO or SC. A store that moves from the SQ to the SB, or from the SB into the
array, stays visible to any load that sampled its old location.

The ordering rules and the mechanism behind each are listed below.

======================  ================================================================  =====
Rule                    Mechanism                                                         Built
======================  ================================================================  =====
store-load order        Every executed load records the oldest SQ store it forwarded      yes
                        from and whether it read the SB or the cache. A resolving store
                        flags an overlapping younger load that returned data when the
                        load read the SB or cache, or when the store is younger than
                        that oldest source. The oldest flagged load is sent as a flush
                        request. A younger overlapping load that searched the SQ before
                        the address was written and has not returned data is cancelled
                        in S3 and replays.
drained                 The SB is empty and no committed store is left in the SQ. A       yes
                        store that the commit pointer passes in the current cycle
                        already counts as left in the SQ. ``tnl_alloc`` flags it on
                        ``sq_committing_o`` and ``tnl_top`` holds drained low for it.
                        sfence.vma reads the SB and SQ flags only from the second
                        cycle of its request, when such a store already shows in the
                        SQ. Drained is therefore exact in the commit cycle for I/O
                        loads, FENCE, AMO, LR, SC and sfence.vma, which all wait for it.
predicted dependence    The SSIT gives a store set at dispatch and the LFST names its     yes
                        last store. The LQ keeps that store for the load and the load
                        pipe asks the SQ to block on it. The load waits until the store
                        has an address or has left the SQ.
same-address load-load  Snoop invalidations and evictions mark loads of the line. Each    yes
                        load pass in S2, and each AMO or LR taken at the ROB head,
                        flushes the oldest younger completed load to its line that is
                        marked.
FENCE                   An LQ entry that is shown to tnl_amo at the ROB head and          yes
                        completes through pipe 0. Predecessor W also waits until
                        drained. Successor R or I makes it a barrier for younger loads.
aq                      An AMO, LR or SC with aq is a barrier for younger loads until     yes
                        its result has completed.
AMO, LR, SC             Executed at the ROB head once drained. An AMO or SC address       yes
                        resolved in a load pipe is written to its SQ entry and makes the
                        same LQ search as a store before the op completes.
LR hold                 An LR never extends a hold already running. When a hold ends, a   yes
                        snoop waiting for that line is served before any LR may lock it
                        again.
I/O                     At the ROB head once drained, exactly once, and not replayed      yes
                        after it is sent.
======================  ================================================================  =====

5.1 Ordering in the load queue
--------------------------------------------------------------------------------

The load queue holds its own part of every rule above. The other parts sit in
tnl_amo, tnl_io, tnl_mdp and the load pipe.

**Ops at the ROB head.** A FENCE is never issued. AMO, LR and SC resolve their
address in a load pipe and end the pass with ``WAIT_HEAD``, as does an aligned
I/O load. When the LQ head entry is such an op and its ROB index equals the
commit pointer, the LQ shows it on ``head_op_o`` with the fields that tnl_amo
and tnl_io need. FENCE.TSO is shown with both sets equal to RW. The op stays
shown until its result is taken. The result is taken only in a cycle in which
pipe 0 carries no replay claim and is not owed to the second pass of the
replay claimed one cycle earlier. While a result waits, pipe 0 selects no new
replay, so a result is taken at most two cycles after it is offered. The
entry then passes through pipe 0 as a replay with ``done`` set, completes, and
frees at commit like a load.

**Barriers.** A FENCE whose successor set holds R or I, and an AMO, LR or SC
with aq, is a barrier from allocation until its own result has completed through
pipe 0, five cycles after the result is taken. Holding it past the taking of
the result keeps every younger load completing after the barrier, never in the
same cycle. ``barrier_o`` names the oldest barrier one cycle after the entry
state that produced it. The rise is never late, because a load issues at least
two cycles after its dispatch and checks the barrier in S1. A load that ended
``WAIT_BARRIER`` wakes as soon as ``barrier_o`` no longer names an older entry,
which is a level test because barriers only leave or get younger.

**Load-load order.** Each line event of kind ``LINE_EVENT_INVAL`` marks every
entry that holds an address in that line (both parts of a split load count),
and the loads shown on ``probe_i`` (S2) and ``result_i`` (S3) in that cycle.
Marks are cleared when an entry is picked for replay or allocated. The search
is launched by every load pass that reaches S2 with a translated address, and
one cycle after the result of an AMO or LR is taken at the ROB head. It hits
younger entries that have completed, are marked and hold the same line. The
search runs earlier than the completion of the older load on purpose, because
a younger load may be committed as soon as that completion is seen. Launching
on every pass rather than on the finishing one only adds flushes that the
finishing pass would have caused anyway.

**Flush choice.** The store-address search and the load-load search each give
at most one request per cycle. The older ROB index is sent. The other is kept
and sent later unless a flush removes it, and on equal indices the kept request
goes first, then the ordering flush. ``mdp_train_o`` pulses for every ordering
violation whether or not its request is sent in that cycle.

**Predicted store.** The prediction from ``mdp_pred_i`` is written into the
entry when its tag matches a live entry, and a prediction that arrives in the
cycle of the lookup is bypassed to ``pred_o``. A prediction is dropped when the
named store is no longer between the SQ head and the load's boundary (it left,
or it was never older than the load), or when the entry is allocated again. It
is kept after the address of the named store is written, so that a replay
still waits for older stores without an address. A load that ended
``WAIT_STORE_ADDR`` wakes when the address of the store named in the SQ answer
is written, which is two cycles ahead of ``sta_done``. A load replayed in that
gap is still in the pipe or recorded when the search runs, so a late overlap
is caught as an ordering violation.

**Store-address search.** The store is compared in its S3 cycle (cycle c)
with every younger entry that has finished or is in the pipe, on both parts
of each, and with the loads shown on ``probe_i``. In cycle c+1 a hit is a
violation only if the load has returned data older than the store's data,
that is, it read the SB or the cache, or it took bytes from a store older
than this one, and it did so without an exception. How each load is judged
depends on where its pass was in cycle c, as listed below.

==========  ====================================================================
Cycle c     Judged by
==========  ====================================================================
done        its recorded outcome
WB          its recorded outcome in c+1, or dropped if the entry waits again
S3          the result it writes in c+1, or dropped if that result is a wait
S2          cancelled in S3 (``order_cancel_o``), so it ends in ``WAIT_RETRY``
S1          cancelled in S3 when it is shown on ``probe_i`` in c+1 and overlaps
S0          reads the SQ in c+1, after the address is written
==========  ====================================================================

The cancel of a load in S2 in cycle c covers the pass of every entry hit in
that cycle, so the second pass of a split load whose first part was hit is
cancelled as well. A cancelled pass returns no data and is never named,
and its replay searches the SQ again. A load that waits at the end of its pass
is dropped for the same reason. A load blocked on a predicted store is often
in this position. Only a pass that would have written back data is cancelled,
and the cancel drives row 15 of the outcome table, so a pass that already
stops for another reason keeps its own wait. The flush request and
``mdp_train_o`` therefore name only loads that have written back data, and
they still come out in cycle c+2 with ``sta_done_o``.

**Cancel training.** The SQ tag of the store behind each S3 cancel is held
for one cycle, until the pipe writes the result of the cancelled pass. When
that result is ``WAIT_RETRY`` and the entry is live and not being flushed,
``mdp_cancel_o`` names the load and the store in the next cycle. For a load in
S2 in cycle c this is cycle c+3, and for one in S1 it is c+4. A pass that ended
in another wait sends nothing. When several pipes qualify in one cycle, only
the lowest is sent, because a pair that keeps colliding is cancelled again.

**Full MSHR file.** A load that ended ``WAIT_MSHR_FULL`` is selected in the
cycle of ``mshr_release_i``, bypassing the ready register, oldest first on its
pipe. Its replay is in S0 two cycles after the release and in S3 five cycles
after it. With a release raised 3 cycles before the MSHR can take a miss, the
MSHR therefore stands free for 2 cycles.

**Timing.** The paths of the LQ side are listed below with the register that
closes each one.

==========================  ================================================================
Path                        Stages
==========================  ================================================================
Line-event marks            The registered event is compared with two 38-bit lines per entry
                            and ORed into the mark flops in one cycle.
Store-address search        The store from the store pipe's S3 is compared with two parts per
                            entry and port into a hit register. In the next cycle the
                            outcome of each hit load is compared with the held SQ tag and
                            the oldest one goes into the request register.
S3 cancel                   The hit register, read at the index registered from ``probe_i``,
                            and the registered late compare feed the pipe's S3 outcome.
Load-load search            The S2 line from the pipe registers is compared with two lines
                            per entry and port into a hit register. In the next cycle the
                            oldest hit from the head goes into a request register. The head
                            op port registers its line one cycle before its compare.
Flush choice                Three registers feed the output, with no input in the path.
Barrier                     The oldest barrier from the head is registered into
                            ``barrier_o``.
Head op                     The head entry is selected from flops and its ROB index compared
                            with the commit pointer.
Prediction lookup           The entry is selected from flops, with a bypass of four dispatch
                            slots.
==========================  ================================================================

**Area.** ``tnl_lq`` is built as two halves, so that each can be laid out
on its own below 40,000 cells. ``tnl_lq_ctrl`` holds the entry state with its
write ports, the replay read and the scheduler, and it contains
``tnl_lq_head``, ``tnl_lq_wake`` and ``tnl_lq_pred``. ``tnl_lq_addr`` holds
the two recorded address parts of every entry with their write ports, and it
contains ``tnl_lq_cam`` and ``tnl_lq_order``. Only the per-entry state that
the searches read crosses between the halves, about 420 bits at LQ 16, because
the address parts (1,600 bits at LQ 16) stay with the searches that compare
them. ``tnl_lq`` itself holds only wiring.

The cut follows the pins. Cut along the sub-modules instead, ``tnl_lq_head``
alone has 3,441 port bits for 6,348 cells, and a trial layout of it at LQ 16
stopped in pin placement with 1,540 pin positions on the die that its cells
fill at 40 % utilization.

The cells of each module at the layout sizes are listed below, from ``make
synth-unit UNIT=tnl_lq UNIT_PARAMS="LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1"``.
The same target gave 50,679 cells on the revision before the split, whose
modules differed only in the head part read, 1,596 cells that moved from
``tnl_lq_head`` into ``tnl_lq_addr``. The default sizes were not synthesized
after the split. The scheduler is flattened into ``tnl_lq_ctrl``. The cells
below are of the revision before the predictor was trained on S3 cancels
(section 5.3.2). Since the head op is selected through a decode of the head
pointer, ``tnl_lq_head`` comes to 2,471 cells and ``tnl_lq_ctrl`` to 24,374
(``make pnr-unit PNR_RUN=lq_ctrl``).

========================  ==========  =========  ==========================================
Module                    Cells       Per entry  Contents
========================  ==========  =========  ==========================================
``tnl_lq_ctrl``           16,510      1,032      control state and payload (2,587 flops
                                                 with the replay register), write ports,
                                                 replay read, scheduler
``tnl_lq_head``           4,752       297        head-op read, barrier search
``tnl_lq_pred``           2,544       159        predicted store per entry
``tnl_lq_wake``           2,314       145        wake conditions
``tnl_lq_ctrl`` total     26,120      1,633
``tnl_lq_addr``           8,705       544        address parts (100 flops per entry),
                                                 their write ports, head part read
``tnl_lq_order``          7,936       496        load-load CAM, marks
``tnl_lq_cam``            6,243       390        store-address CAM
``tnl_lq_addr`` total     22,884      1,430
``tnl_lq``                49,004      3,063
========================  ==========  =========  ==========================================

The three largest contributors are the entry control state with its write
ports and replay read (1,032 cells per entry), the address parts with their
write ports (544 per entry) and the load-load CAM (496 per entry). The
store-address CAM comes fourth. It compares two parts of each entry with two
parts of the store, four 41-bit word compares per entry, and it was left as
it is, because a narrower compare would name loads that do not overlap.

At the default sizes (``make synth-unit UNIT=tnl_lq``, LQ 64, SQ 48, two
load pipes), synthesized only on an older revision, before the ordering
change of this section and before the head result slot, the result address
write and the replay read were narrowed, the unit came to 262,127 cells. The
entry state took 148,138 (2,315 per entry, of which 253 are flops),
``tnl_lq_order`` 37,958 (593 per entry), ``tnl_lq_head`` 32,577 (509 per
entry), ``tnl_lq_cam`` 22,411 (350 per entry), ``tnl_lq_pred`` 11,385 and
``tnl_lq_wake`` 8,692. Each pipe now searches and reads only its own rows for
its replay, because entry i replays only on pipe i % LOAD_PIPES, which makes
that mux LOAD_PIPES times narrower at these sizes.

5.2 Atomics
--------------------------------------------------------------------------------

``tnl_amo`` takes the op shown by the LQ at the ROB head when it is an AMO, LR,
SC or FENCE and works through it in the steps listed below. Only one op is at
the head at a time, so the unit holds one op and no queue.

================  ==========================================================================
Step              Work
================  ==========================================================================
drain             Wait until the SB is empty and no committed store is left in the SQ, with
                  ``drain_wait_o`` raised so that the SB drain ranks above loads. A FENCE
                  waits only when its predecessor set has W or O. An LR also waits while
                  its line is blocked, and first releases a hold on another line.
address           AMO and SC: request the address pass and wait until the SQ head shows the
                  pass and the LQ search done and the data present. A fault on the pass
                  completes the op with that fault.
check             SC: pass when the hold runs and the reservation names the same word and
                  size. Either way the reservation ends. A failing SC completes with 1.
send              One atomic request to the SB (RMW, READ or WRITE), held until taken. An
                  AMO sends its RMW request straight after the address step, and a passing
                  SC after the arm step.
read              The old word returns from the SB, which has taken the line and locked
                  it. An LR starts its hold here.
arm               AMO (after its read) and passing SC (after its check): ``nonint_o``
                  rises. A kill in this cycle still cancels the op. An AMO computes its
                  new word in this cycle, into a register.
write             AMO: the new word is sent back and the SB writes it under its lock.
result            Head result to the LQ, held until the pipe-0 slot takes it.
commit            ``nonint_o`` stays high until the commit pointer passes the op.
================  ==========================================================================

The core takes the rise of ``nonint_o`` as the point at which an AMO is
performed. The AMO therefore raises it only when its old word is back and its
line is locked in the SB, and no snoop can take the line between that point
and the write. An AMO killed before its arm cycle, or in it, still finishes
its read and then writes the old word back unchanged, because an RMW entry in
the SB cannot be dropped once its read has been granted. The line is left in
M with its bytes as they were, and no result is sent. An AMO or SC that walked
with the store type at the head is already inside the DTLB window of section 7
at its arm step, so ``nonint_o`` shows no rise there and the core must not
kill the op.

The AMO arithmetic works on 64-bit operands. For a .w op both operands are the
sign-extended 32-bit values, which gives the right sum, logic results and both
signed and unsigned order in the low half, and the result is written to both
halves of the word under the op's byte mask. The old word is registered before
the arithmetic, and the new word after it, so the adder and comparator have a
full cycle.

The registers of the reservation and hold are listed below.

============  ===============================================================
Register      Content
============  ===============================================================
hold_q        The reservation is valid and the line is held.
lock_q        ``amo_lock_o``: set and way of the held line. Valid while the
              hold runs and while a held access (passing SC, LR to the held
              line) is in the SB.
hold_line_q   Line of the hold, compared with ``lock_wait_i`` and line events.
timer_q       Cycles left in the window, loaded with LRSC_WINDOW - 1.
resv_word_q   Word address of the reservation.
resv_size_q   Size of the reservation.
waited_q      A snoop found the held line, or the line of the LR in flight,
              locked.
block_q       An LR may not take ``block_line_q``, because a snoop waited on
              it when its hold ended. Cleared by a line event for that line.
block_line_q  Line that ``block_q`` guards.
============  ===============================================================

The hold ends when the window runs out, on a kill, on any SC check, and before
an LR to another line. A held access keeps the lock past that point until the
SB reports it done, because it relies on the line staying in M. A kill in the
cycle of the arm step withdraws the held access before it is sent.

5.3 Store-set predictor
--------------------------------------------------------------------------------

``tnl_mdp`` names, for each dispatched load, the last store of its store set
that was dispatched before it and whose address is still unknown. The LQ keeps
that SQ tag in the load entry, and the SQ answers a forwarding request of the
load with ``FWD_BLOCK_ADDR`` while the store is in the SQ and older than the
load, and it or any older store has no address. The answer names the youngest
of those stores. Older stores are included because the stores of one set
write their addresses in any order, and a load that waited for the last store
of its set alone would still pass the others. A prediction is only a hint,
because the SQ checks these conditions itself.

The store-set ID table (SSIT) has 1,024 entries and is indexed by a hash of the
PC (PC[10:1] ^ PC[20:11] ^ PC[30:21]). Its entries are held in four replicas
of a 256-row by 32-bit ``tnl_ram_1rw``, which maps to one fakeram7_256x32 each,
so that every dispatch slot has its own read port. Hash bits [9:2] select the
row and bits [1:0] the entry inside it. Entry s of a row holds a valid bit and
a 6-bit ID at row bits [7s+6:7s], and row bits [31:28] are unused. One live
bit per row is kept in flops, and an entry is valid only while its row is
live, so the table can be cleared in one cycle. The last fetched store table
(LFST) has 64 entries in flops, one per ID, each holding a valid bit and the
SQ and ROB tags of the store. The PC hash of every load and store in flight is
kept by LQ and SQ index for training.

The first layout kept a valid bit for each of the 1,024 entries in flops, so
each of the four lookups and the two training reads selected one of 1,024
flops. The valid bits were moved into the RAM rows beside the IDs to save that
logic. Only the 256 live bits stay in flops, which keeps the one-cycle clear
and leaves the lookup and training results unchanged. Both layouts were
synthesized as ``tnl_mdp`` alone at the default sizes, with the flow settings
and port budgets of the project's synthesis configuration, and the results are
listed below. The worst path of the second layout runs from ``flush_i`` to
``mdp_pred_o``.

=================================  ============  ==================  ======================
Layout                             Cells         Area (µm², macros)  Worst setup slack
=================================  ============  ==================  ======================
valid bits in 1,024 flops          45,259        6,830 (1,376)       +275 ps at floorplan
valid bits in RAM, 256 live bits   33,082        5,503 (1,376)       +338 ps at floorplan
=================================  ============  ==================  ======================

The state of the predictor is listed below for the default build.

===================  ========================================  ===================
State                Organization                              Storage
===================  ========================================  ===================
SSIT entries         4 replicas of 256 x 32 bits               4 x fakeram7_256x32
SSIT live bits       256, one per row                          flops
LFST                 64 x (valid, SQ tag, ROB tag)             1,216 flops
PC hashes            10 bits per LQ and per SQ entry           1,120 flops
Training queue       TRAIN_DEPTH x two 10-bit hashes, intake   357 flops
Held cancel pair     two 10-bit hashes and a valid bit         21 flops
Clear counter        20 bits                                   flops
===================  ========================================  ===================

5.3.1 Lookup
~~~~~~~~~~~~

Loads, stores, AMOs and SCs look the table up. An AMO or SC is treated as a
store, so a load can be predicted to wait for its address. LR and FENCE take no
part. The lookup of an op dispatched in cycle d takes the steps listed below.

=====  ============================================================================
Cycle  Step
=====  ============================================================================
d      The replica of the slot reads the row, and the live bit of the row is read
       from the flops. A slot whose replica is taken by a training gets no
       lookup.
d+1    The ID is selected from the row. A load takes the youngest store of its set
       from earlier slots of the same group, and otherwise the LFST entry of its
       ID, and ``mdp_pred_o`` carries the prediction in this cycle. The youngest
       store of each set in the group is written into the LFST at the end of the
       cycle. Ops removed by a flush in this cycle are ignored.
=====  ============================================================================

The prediction leaves combinationally from the RAM output, so that the LQ
entry holds it by d+2, the earliest cycle in which the load can issue. The path
is the RAM clock to output (about 0.22 ns), a 4:1 ID select, a 64:1 LFST
select and the compares within the group, followed by the write decode of the
LQ entry.

A group dispatched in the cycle after another sees the stores of that earlier
group in the LFST, because they were written at the end of d+1. Stores of the
same group have not reached the LFST and are taken from the group itself.

5.3.2 Training
~~~~~~~~~~~~~~

Every ordering violation sends ``mdp_train_i`` with the LQ tag of the load and
the SQ tag of the store. Every load pass that the store-address search
cancels in S3 sends ``mdp_cancel_i`` with the same two tags. A cancelled load
costs no flush, but it replays, and without training the pair would collide
again on every later run of the same code. Both kinds of pair are trained by
the same engine under the same ID rules.

The PC hashes of the load and the store are read from the flops into an
intake register. A violation takes the intake, and a cancel takes it only in a
cycle without a violation. In the next cycle the pair is compared with every
queued pair, with the held cancel pair and with the pair in the training
engine. A pair that is already there is dropped, because training it again
writes the same rows. Any other violation is put into a queue of
``TRAIN_DEPTH`` entries (16 by default). Any other cancel is put into a single
held register beside the queue. The engine takes the queue head first and the
held cancel only when the queue is empty, so cancels never take a queue entry
or an engine cycle from a violation.

The queue is sized for a burst of violations from the store-address pipe,
which can raise one per cycle while the engine takes two or three cycles per
pair. A violation that finds the queue full and not moving is lost. This costs
a prediction, never correctness, and is flagged by an assertion
(``a_train_kept``). A dropped cancel costs only time, because a pair that keeps
colliding is cancelled and sent again. What is kept and what is dropped when
pairs meet is listed below.

============================================  ==========================================
Pairs                                         Outcome
============================================  ==========================================
violations in consecutive cycles              each is queued, or lost to a full queue
several cancels in one cycle                  the LQ sends the lowest pipe, the others
                                              are dropped
a violation and a cancel in one cycle         the violation is taken, the cancel is
                                              dropped
a cancel while a cancel is held               dropped, unless the engine takes the held
                                              pair in that cycle
a pair already queued, held or in the engine  dropped
============================================  ==========================================

The training engine takes one pair at a time through the cycles listed below.

======  ==========================================================================
Cycle   Step
======  ==========================================================================
read    Replica 0 reads the row of the load and replica 1 the row of the store.
        Dispatch slots 0 and 1 get no lookup.
merge   When both entries are valid and hold the same ID, nothing is written
        and every slot gets its lookup. Otherwise the new ID is chosen and merged
        into the row of the load, and into the same row for the store when both
        share it. The row is written into all four replicas and made live. No
        slot gets a lookup.
write   Taken only when the rows differ and the merge wrote. The row of the
        store is written into all four replicas and made live. No slot gets a
        lookup.
======  ==========================================================================

The ID is chosen by the rules below. A load and a store that already share a
set keep it. Two sets are joined under the lower ID, and the other members of
the higher set stay where they are until they are trained again.

================================  =====================================
Entries with a valid ID           ID written into both entries
================================  =====================================
neither                           next value of a 6-bit counter
load only                         ID of the load
store only                        ID of the store
both                              lower of the two IDs
================================  =====================================

Because every replica is written in the same cycle and no slot reads in that
cycle, a lookup returns either the rows before a training or the rows after
it, or no prediction. The read of a pair comes after the last write of the
pair before it, so a merge never starts from a stale row. A write changes the
entries of its own pair and, in a row that was not live, the valid bits of
the others. When a row that is not live is written, the valid bits of
its other entries are cleared, because they hold whatever the RAM held. A
store whose lookup was lost to
the engine is not written into the LFST, so a later load of that set may name
an older store of the set or none.

5.3.3 Release and clearing
~~~~~~~~~~~~~~~~~~~~~~~~~~

An LFST entry is released at the end of the cycle in which ``sta_done_i``
names its store, because the SQ no longer blocks on a written address and the
SQ tag could otherwise be reused by a later store. A flush releases every
entry whose ROB tag it removes, so an entry never names a killed store. An
entry is never written back to an earlier store of the set.

All SSIT live bits and all LFST entries are cleared at the end of every
``CLEAR_INTERVAL`` cycles after reset (1,048,576 cycles, about 2.6 ms at 400
MHz). Merged sets only grow and hash aliases only add false dependences, so
the tables are cleared at a period long enough for a trained pair to pay off
many times and short enough to shed stale sets soon after a program phase
changes. The RAM contents are not cleared. A training whose merge cycle meets
the clear still leaves its load and store valid, and one whose second write
meets it leaves nothing. A training of a pair already in one set writes
nothing, so a clear in its merge cycle removes the pair. Reset clears the live bits, the LFST, the queue, the
held cancel pair and the counters, so the random contents of the RAM after power-up are never
used.

5.3.4 Ports
~~~~~~~~~~~

The ports of ``tnl_mdp`` are listed below.

==================  ===  ====================  =================================================
Signal              Dir  Type                  Meaning
==================  ===  ====================  =================================================
dispatch_valid_i    in   logic [3:0]           dispatch slot k carries an op
dispatch_uop_i      in   dispatch_uop_t [3:0]  op of slot k (type, ROB tag, PC)
dispatch_lq_i       in   lq_tag_t [3:0]        LQ tag of slot k from the allocator
dispatch_sq_i       in   sq_tag_t [3:0]        SQ tag of a store, AMO or SC in slot k
flush_i             in   flush_t               merged flush and kill
sta_done_i          in   sta_search_done_t     the address of this store has been written
mdp_train_i         in   mdp_train_t           ordering violation, one-cycle pulse
mdp_cancel_i        in   mdp_train_t           load cancelled in S3 by the store, one-cycle pulse
mdp_pred_o          out  mdp_pred_t [3:0]      prediction for the load of slot k, in cycle d+1
==================  ===  ====================  =================================================

The parameters are ``LQ_ENTRIES``, ``SQ_ENTRIES``, ``CLEAR_INTERVAL`` (from 16)
and ``TRAIN_DEPTH`` (a power of two from 2, 16 by default).

5.4 Uncached accesses
--------------------------------------------------------------------------------

``tnl_io`` performs loads and stores whose PMA is IO, one access at a time,
through the uncached request port of ``tnl_mshr``. The rules seen at the ports
of the block are given in the Tonbridge-LSU interface specification, section
Uncached and I/O accesses.

An I/O load passes through a load pipe like any load, finds PMA IO in S3 and
ends its pass with ``WAIT_HEAD`` and ``io`` set, without data. When it is the
oldest uncommitted op the LQ shows it on ``head_op_o``. ``tnl_io`` sends it as
a ReadNoSnoop once the block is drained and no other uncached access is
outstanding, and from then on the load is non-interruptible. The ReadData is
aligned, sign- or zero-extended or NaN-boxed, and returned to the LQ as a head
result, which takes a slot on load pipe 0 and leaves as a writeback and a
completion. A ReadData with its error bit set returns a load access fault with
the virtual address as tval and no writeback.

An I/O store executes in the store-address pipe like any store, commits, and
moves into its own SB entry, which no later store merges into. When that entry
is at the SB head the SB shows it on ``io_store_o``, and ``tnl_io`` sends it as
a WriteNoSnoop with its byte mask. The entry is freed by ``io_store_done_o``
when the WriteAck arrives, so every later SB entry, cacheable or not, waits for
it. A WriteAck with its error bit set frees the entry as well, and
``tnl_mshr`` pulses ``bus_error_o`` with the address of the write.

The cycles of an uncached access are listed below, for a decision taken in
cycle c.

================  ==============================================================
Event             Outputs
================  ==============================================================
arm (load only)   ``nonint_o`` rises in c+1. A kill or flush of the load in
                  c+1 sends nothing.
start             ``io_req_o.valid`` rises in c+2 for a load, in c+1 for a
                  store. The request is held until ``io_req_ready_i``.
ReadData in r     ``io_result_o`` is valid from r+1 until ``io_result_ready_i``.
WriteAck in w     ``io_store_done_o`` is high for the one cycle w+1.
commit            ``nonint_o`` falls in the cycle after the one in which
                  ``commit_ptr_i`` has passed the load.
================  ==============================================================

A load is started in cycle c when all of the conditions below hold in c. A
store is started when ``io_store_i`` is valid, no access is outstanding and
``io_store_done_o`` is low, and a store takes priority over a load. An access
is outstanding from the cycle its request is raised through the cycle its
response arrives.

* ``head_op_i`` is valid with ``io`` set, ``uop_type`` LOAD and ``rob`` equal
  to ``commit_ptr_i``.
* No flush in c removes it.
* ``drained_i`` is high.
* No uncached access is outstanding and ``io_store_i`` is not valid.
* No earlier I/O load is still waiting to commit (``nonint_o`` is low).

The last condition makes a head op that is still shown after its result was
taken harmless, because it is the load that is waiting to commit.
``drain_wait_o`` is high in c+1 when every condition except ``drained_i`` held
in c, and it makes the SB drain urgent.

A flush or kill never cancels an access whose request has been raised. A load
removed before that sends nothing. A load removed after it (only its own
exception should cause this) clears ``nonint_o``, and its ReadData is taken and
dropped when it arrives. A load fetched again after such a kill is sent again
once that ReadData has arrived. Reset forgets the access in flight, which is
safe only because the L2 is reset together with the block.

The ports of ``tnl_io`` are listed below.

==================  ===  =============  ===================================================
Signal              Dir  Type           Meaning
==================  ===  =============  ===================================================
head_op_i           in   head_op_t      oldest LQ op waiting for the ROB head
commit_ptr_i        in   rob_tag_t      oldest uncommitted op
flush_i             in   flush_t        merged flush and kill
drained_i           in   logic          SB empty and no committed store left in the SQ
nonint_o            out  logic          a sent I/O load has not yet committed
drain_wait_o        out  logic          an I/O load waits for the SB to drain
io_result_o         out  head_result_t  result of the I/O load, held until ready
io_result_ready_i   in   logic          the LQ takes the result into a pipe 0 slot
io_req_o            out  io_req_t       ReadNoSnoop or WriteNoSnoop, held until ready
io_req_ready_i      in   logic          ``tnl_mshr`` takes the request
io_rsp_i            in   io_rsp_t       ReadData or WriteAck
io_store_i          in   io_store_t     I/O store at the SB head, held until done
io_store_done_o     out  logic          one-cycle pulse, the WriteAck of that store arrived
==================  ===  =============  ===================================================

``io_store_i`` must show the next SB entry, or nothing, from the cycle after
``io_store_done_o``. The request carries the byte address of the first byte,
the size, the byte mask and, for a write, the 64-bit data with its bytes in
place. The size of a write is taken from its mask, which holds one naturally
aligned run of 1, 2, 4 or 8 bytes because a misaligned I/O store faults in the
store-address pipe.

``tnl_io`` synthesized alone, with the same settings as the predictor, takes
2,128 cells (306 µm²) and has 1,215 ps of setup slack at floorplan.

6 Cache and coherence
================================================================================

6.1 Arrays
--------------------------------------------------------------------------------

The cache holds ``DCACHE_WAYS`` ways of 4 KiB in 64 sets of 64-byte lines. Its
arrays are listed below.

=====  ==================================================================  ======================
Array  Organization                                                        Default macros
=====  ==================================================================  ======================
data   4 banks selected by PA[4:3], each split by PA[5] into two           64 x fakeregfile_64x64
       halves that are arbitrated separately, so every 8-byte word of
       the line has its own half-bank (PA[5:3] in the RTL). Each half
       has one fakeregfile_64x64 per way (row = set, one 64-bit word,
       one read and one write port, bit write mask), so one way is 8
       macros and 4 KiB.
tag    One copy per load pipe and one coherence copy. Each is              3 x fakeram7_64x256
       fakeram7_64x256 (row = set, 32-bit tag per way), so a copy takes
       DCACHE_WAYS/8 macros, rounded up.
state  MESI state, PLRU bits, way reservations and line locks              flops
=====  ==================================================================  ======================

The four banks of the Tonbridge-LSU requirements are kept, and each is split
into two halves because a bank of one-port macros cannot take the fill beats,
the dirty victim read and the store drain of 0.3 lines per cycle. With four
one-port banks, fills were capped below 0.25 lines per cycle once victims were
dirty. The only ASAP7 macro with separate read and write ports and a write mask
holds 64 words of 64 bits, which is one word for each set, so a half-bank holds
exactly one word of each line per way. The write mask also removes the
read-merge-write that partial-word drains needed before. In the RTL and in the
rest of this document each half-bank is called a bank, numbered by PA[5:3], so
bank *k* of the requirements is made of banks *k* and *k*\ +4.

Each macro's write mask is gated by its own way select. One shared gate per
mask byte drove the mask pins of every way of the bank (about 320 fF), which
missed the clock at the slow corner.

6.2 Port arbitration
--------------------------------------------------------------------------------

Reads and writes are arbitrated separately in each bank. The users of each
port are listed below in priority order.

==================  ================================================================================
Port                Users, highest first
==================  ================================================================================
bank write          fill beat (beat 0 writes banks 0 to 3, beat 1 banks 4 to 7), AMO, SB drain
bank read           victim or snoop data (one way, all 8 banks in one cycle), then a drain read of one
                    word for an AMO, then loads by age. Two loads to the same row share the read.
load tag copy       tag write, then the load of its own pipe
coherence tag copy  tag write, then coherence operations in order of acceptance
==================  ================================================================================

A drain request with ``read`` set asks for one bank and writes nothing. Its
word is returned on drain_rdata_o two cycles after the grant, and the SB
holds the line lock from before the read until its write.

A fill beat is written in the cycle after it arrives, into the way reserved by
its MSHR, and is not refused. A read of a row written in the same cycle
returns the old word. The cases where that matters are closed by the line lock
(victim and snoop reads never meet a drain), by the reserved way (a load cannot
hit a line that is being filled), and by SB forwarding (a load that reads a row
during its drain takes the new bytes from the SB). A load that loses its bank
or tag port replays without a wakeup. Because loads only read and the drain
only writes, a spinning load cannot hold off the drain. The drain yields only
to fill beats, AMO writes and a snoop, victim or state change on its set in the
same cycle. Fill beats in flight are bounded by the MSHR count, and a
coherence operation blocks the drain for one cycle. When that operation takes
the head's own line, which it can do only before the lock is set, the head
requests the line again.

A tag write replaces the whole row of a set, because the tag macros have no
write mask. Each MSHR keeps the row of its set from its probe or victim read,
and every install accepted since is merged into that row, so the install
writes all copies in one cycle without reading the coherence copy again.
An MSHR keeps only the DCACHE_WAYS tags of the cache's ways, and the install
sends the row's other ways as zero.
Probe and victim reads still in the coherence pipe take the same merge in
stages B and C, and the MSHRs merge an install accepted in the cycle their
response arrives. A fill therefore takes two coherence tag port cycles (the
victim read and the install write), and a new SB line adds one probe. MESI
state, PLRU and locks are flops, so an invalidation does not write a tag RAM.

6.3 Misses and victims
--------------------------------------------------------------------------------

A load that misses in S2 asks the MSHRs in S3. A line has at most one MSHR.
Misses to one line in the same cycle, from several pipes or from the SB, are
compared and the younger joins the older. A request that needs ownership the
pending request will not give sets a flag, and the MSHR follows a grant in S
with an Upgrade, after probing the line again. One allocation per set is made
per cycle. The MSHR chooses a victim by PLRU among ways that are not locked,
not reserved, not held after a fill, not kept and do not hold the line, and
reserves it. A way is kept while an SB entry with room in its set (section 4)
owns its line and has not drained it. A choice that finds no way retries. An
Upgrade reserves the way of its S copy, which stays reserved if a snoop
invalidates it.

A grant that waits for a way must never wait for a grant to the block,
because the home may hold that grant until another core's GrantAck, and that
core may be waiting for this one. Ways reserved by requests that have had no
GrantData beat or Grant are therefore capped at DCACHE_WAYS - 1 per set. The
MSHR sends with each probe and victim choice the mask of such ways of the set
(``coh_req_t.waiting``), and the coherence pipe answers retry to a victim
choice of a request without its grant, or to a probe that finds its line in S,
when the mask holds DCACHE_WAYS - 1 ways. Probes and victim choices of one set
go through the port one at a time, so the mask is exact when it is used. A
request that has its grant (``coh_req_t.granted``) then always finds a way
that is neither kept nor waiting, or every such way is kept. In that case it
takes a kept way, unless the head of the SB holds its line, because the head
then drains without help and frees a way of its own set or moves on. The SB
entry that loses its line asks again.
Loads leave one MSHR free, which any ownership request of the SB may take,
because every such request comes from a committed store or the ROB head.

A miss that finds no MSHR it may take waits in the miss queue of
``tnl_mshr`` (MISS_QUEUE_ENTRIES entries, 8 by default) instead of going back
to the LQ. A queue entry holds the line, the SB entries that asked for it, and
the LQ index of its oldest load. The load is told to wait on the entry, under
an ID whose top bit is set. Later misses to the line join the entry, as they
join an MSHR. In every cycle that is not a flush cycle the queue chooses its
next head, which is the oldest entry with SB owners when an MSHR is free, or
else the oldest load entry when two are free, so a waiting speculative load
never takes the MSHR kept for committed stores. The MSHR that the previous
head takes in that cycle does not count as free. The intake of the choice
cycle leaves one free MSHR for the chosen entry, and the entry takes it in
the next cycle as the first requester of that cycle, so the one allocation
per set and the victim rules apply to it as to a new miss. Its REQ is loaded
into the REQ register in the same cycle when the register is idle and an
early-grant slot is free. An MSHR frees in the cycle its install is accepted,
the next cycle carries its GrantAck and the choice of a waiting entry, the
entry allocates in the cycle after, and its REQ is on the channel one cycle
later. In that cycle the unit also announces the entry and its MSHR ID to the
LQ, whose loads waiting on the entry then wait on the MSHR and are woken by
its fill like merged loads. A miss to a line whose entry allocates in the same
cycle is answered with the MSHR ID, so no result can be written with an entry
ID that has already been announced. A head whose allocation cycle is a flush
cycle does not allocate and stays in the queue. Its MSHR is still held back
from the other requesters of that cycle, and a load to its line is sent back
to replay. Loads may hold all queue entries but two.
With the queue full a load is refused as before and replays on a release,
which also pulses when a queue entry leaves.

A flush removes a suffix of program order, so a queue entry whose oldest load
is flushed has lost all its loads. It leaves the queue in the flush cycle,
using the kill vector of the LQ, and keeps only its SB owners if it has any.
No entry is chosen or takes an MSHR in a flush cycle.

Every ownership request of the SB enters the queue and first looks its line up
in the coherence tag copy, at the lowest priority of the coherence port. The
coherence pipe answers a fixed number of cycles after it accepts an operation,
so the answer is matched to its queue entry by position. A miss cannot become
wrong while the entry waits, because a line enters the cache only through an
MSHR fill and every request to the line joins the entry. Such an entry takes
its MSHR straight into victim choice with its ReadUnique, so a store line's
MSHR is taken when its REQ can leave. A line that was present is looked up
again by the MSHR, which handles S, E and M as before, since the first answer
may have gone stale. A load entry is known to be absent at once. A victim
response or WbAck for a queued line updates the entry's victim guard, and the
MSHR takes the guard with it, including an update in the cycle of the move.
Only with the queue full does an ownership request take an MSHR directly and
probe from there.

A victim choice needs a free WBB entry and a free victim entry. The victim's
data is read into the WBB and its state cleared in one coherence operation, so
a snoop finds the line either in the cache or in the WBB. The line then takes
its own victim ID and is sent on RSP as a WriteBack (dirty) or an Evict
(clean), straight from the coherence response when RSP is free. The WBB entry
is freed once both flits are taken. The victim entry holds the line address
until the WbAck with its ID, and no request for that line is sent before it.
There are 2 x MSHR_ENTRIES victim entries, because a victim lives about one L2
round trip beyond the fill that evicted it while its MSHR is reused at once.

A grant beat never writes a way whose line is valid. A load miss sends its REQ
at allocation when the REQ register is idle, before its victim is chosen, and
holds one of up to five early-grant slots. A beat that arrives before the way
is reserved is parked in that slot and copied into the way once the victim
operation has invalidated it. Without a free slot the REQ waits for the victim
response, which is the cycle the line is invalidated or, for a dirty line,
captured into the WBB. A REQ also waits while another victim choice is in
flight in its set, because that choice may be evicting its own line. An
assertion in the data cache checks every beat write against the line state.

After the last beat the MSHR asks for the install at once, ahead of probes and
victim choices, or once its beats are in the way when they were parked in an
early-grant slot. A granted request that still needs a way asks for its
victim choice ahead of the probes and victim choices of requests without
their grants. Two such requests in two sets, retried in turn, would otherwise
keep the round-robin pointer from it while its GrantAck is awaited. The install is complete when the cache accepts it, since it
never retries: GrantAck leaves on ACK out and the wake is broadcast in the
next cycle, and the MSHR is free. This is 3 cycles after the last beat when
the way was reserved before it and no snoop holds the coherence port. The line
is then held against snoops for 8 cycles so that the woken loads can hit.
release_o is raised in the cycle after the last beat, so that a load replayed
from WAIT_MSHR_FULL reaches S3 about when the MSHR frees, and again when it
frees. An MSHR whose install has started answers later merges with a retry, so
a load never waits on a wake that has already passed.

6.4 Snoops
--------------------------------------------------------------------------------

Snoops are taken in order from one queue and run as coherence operations with
a fixed latency of three cycles. Because the home serializes each line and
never snoops before GrantAck, a snoop that finds an MSHR for its line was
ordered ahead of that grant and is answered from the present state. A snoop to
a victim whose WriteBack has not been sent takes the data from the WBB and
answers I, and the WriteBack becomes an Evict, which is still sent and
acknowledged. A snoop to a clean victim, or to a victim already sent, answers I
without data. RSP is in order, so the home has any data sent before. A snoop
to a line locked by the SB drain or an AMO, or just filled, waits, and
lock_wait_o names the line when a lock was the cause. Locks and holds are
bounded, so the snoop queue always drains. GNT, RSP and both acknowledgment
channels never wait on REQ. No RSP message for a line leaves before the
GrantAck of its latest grant.

An install is never issued while a snoop for its line is queued or offered on
SNP. Queued snoops are excluded in the arbitration of the coherence port. An
offered snoop is compared with the chosen install only, and a match leaves the
port idle for that cycle, which keeps the SNP input off the arbiter. A home
that keeps the rules of the interface specification never makes the two meet,
so the check guards against a home that breaks them.

7 Translation
================================================================================

The DTLB holds VPN, ASID, global bit, page size, PPN and permission bits in
flops and is looked up in S1 by each pipe. A miss allocates one of
``PTW_WALKS`` walk slots, and later misses to the same page wait on its walk
ID. An entry with A clear is not used and the access walks again. A store
that finds D clear walks with the store type when it is the oldest uncommitted
op, and is otherwise held as described in section 4. A store-type walk leaves
only inside a non-interruptible window of its op, because the walker may set D
from the cycle after the request is offered. Walk requests leave from the
lowest pending slot. ``tnl_dtlb`` opens the window in a cycle in which its
request register is free, and in the next cycle it offers the walk of the slot
that the window opened for, ahead of any lower slot that a younger miss took in
the opening cycle. ``nonint_o`` therefore rises one cycle before the request is
offered. PMP and PMA are compared on the physical address in S2 for all
accesses, including Bare mode, and applied in S3. Every lookup and PMP check
reads ``satp``, the privilege, MXR, SUM, PMP and PMA from a
register that ``tnl_dtlb`` loads from the ports at each edge (section 10).
sfence.vma waits until the block is drained, invalidates the matching entries
(keeping global entries for an ASID-specific fence), marks the walks in flight
stale so that their responses are dropped, and is forwarded to the walker.

A change of ``satp`` also marks every walk in flight stale, because the walker
may answer it from the new root while its slot holds the old ASID. The change
is found by comparing the port with the register, so a walk allocated in the
cycle of the change is stale from the start. The mark stays when ``satp``
changes back, because the walker may already have read the other root. A
later miss to the same page may join a stale walk, and then replays on its
response and walks again.

An AMO or SC needs both read and write permission. The DTLB checks W, which a
valid leaf never has without R, and the PMP checks both bits. The walker sets
D for an AMO exactly as for a store, so an AMO that walks as the oldest op is
sent with the store access type and the walker never sees the AMO type. An SC
walks with the store type as well, so an SC that then fails its reservation
check leaves D set. The walk must come before the check, which needs the
physical address. An AMO that finds D clear before it is the oldest op is
translated and waits for the head as usual. Its address pass through the
store-address pipe at the head then walks with the store type and sets D.

8 Flush, kill and reset
================================================================================

A flush removes each op whose ROB tag is the given one or younger. A kill is a
flush at the commit pointer, so committed stores survive it. ``tnl_alloc``
merges ``flush_valid_i``, ``flush_rob_i`` and ``kill_i`` and registers the
result once. The load pipes, the store-address pipe, the LQ, the SQ and the
store-set predictor act on this registered flush, in the cycle after the core
presented it, so the flush inputs never reach their searches. Ops in the pipes,
waiting loads and their wakeups are cancelled. A miss queue entry whose loads
are all flushed leaves the queue (section 6.3). MSHRs, fills, evictions and the
SB are never cancelled.

The rules of the interface specification that take effect in the flush cycle
itself are kept by short paths that use the inputs directly:

* ``tnl_alloc`` drops the dispatch group, takes its own kill vectors and sets
  the free counts to zero. It restores the LQ and SQ tails two cycles after
  the flush and holds the free counts at zero meanwhile.
* ``tnl_amo`` and ``tnl_io`` check the head op and the op in their window.
* ``tnl_dtlb`` holds a store-type walk until the op's non-interruptible
  window is open, turns the pending walk of an op removed in the window's
  first cycle into a load-type walk, and closes the window on the op's commit
  or on a kill or flush that removes it. No walk gets the store type in the
  flush cycle or the cycle after it, because a removed store can still reach
  S1 in that cycle.
* ``tnl_top`` keeps the dispatch group of the flush cycle from the predictor.

The result registers of the load pipes, the SQ completion and the LQ flush
request are loaded in the flush cycle, before the units know of the flush, so
in the next cycle they may still name a removed op. ``tnl_top`` compares them
with the registered flush. A removed load's data writeback becomes a cancel,
which still closes its wakeup, and its completion or flush request is dropped.
A wakeup that a removed load carries into S3 in that cycle is dropped in S3
together with its writeback. The block therefore shows the port behaviour of
the interface specification, section 3.3, unchanged.

Reset clears the control registers, valid bits, MESI states and locks, and
leaves the RAM contents as they are.

9 Errors
================================================================================

Page faults and access faults are found in the pipe and complete the op
precisely with its virtual address, as listed in the Tonbridge-LSU interface
specification, section Errors. A GrantData with its error bit set completes
the loads waiting on that MSHR with a load access fault and leaves the reserved
way invalid. A Grant with its error bit set refuses an Upgrade and leaves the
line in S, and the loads waiting on that MSHR replay and hit the S copy. A
refused ownership request pulses the bus error output, and the pulse drops
every store of its line in the SB (section 4), because the stores have already
committed. The MSHR entry keeps each refused ownership grant until its pulse
has been sent, and a refused WriteNoSnoop takes the pulse first when both fall
in one cycle. An L2 message that no state expects fails an assertion.

10 Timing budget
================================================================================

The stage loads below were first estimated for the slow corner at 2.5 ns,
where a 64-bit add takes about 1.3 ns. The measured figures come from the
OpenROAD flow's synthesis and a timing of the netlist at the slow corner
before placement, with ideal clocks and no wires. ``make synth-unit`` times one
unit alone and gives each of its ports 30 % of the period, so its figures are
the logic between the unit's ports or registers only. ``make synth`` times the
whole default build.

==========================================================================================================  ===============  ======================================  ====================
Path                                                                                                        Estimate         Measured                                Make target
==========================================================================================================  ===============  ======================================  ====================
S0 add and bank select                                                                                      1.4 ns           0.58 ns, issue port to register         synth-unit tnl_pipe
S0 LQ tag to the store-set lookup                                                                           none             0.27 ns, issue port to ``pred_lq_o``    synth-unit tnl_pipe
S1 DTLB CAM (48 entries, 27-bit VPN and ASID), hit, walk need and walk-slot choice to ``walk_id``           1.6 ns           0.96 ns, request to response            synth-unit tnl_dtlb
S1 bank read arbitration (loads by age, victim read) to register-file address                               1.0 ns
S2 tag macro clock to output (0.22 ns), 32-bit tag compare, 8:1 way mux of the data word                    1.3 ns
S2 PMP compares (16 TOR entries, 42 bits) and PMA compares, registered, then priority and permission in S3  1.4 ns + 0.9 ns  0.54 ns + under 1.0 ns; met at 64       synth-unit tnl_pmp
                                                                                                                             entries with 0.48 ns to spare
S2 SQ PPN confirm and per-byte youngest-older select over 48 entries                                        1.6 ns           1.41 ns, PPN in to response out         synth-unit tnl_sq
S3 byte merge from SQ, SB and cache, align and extend                                                       1.2 ns
STA search over 64 LQ entries, then oldest select in the next cycle                                         1.0 ns + 1.0 ns  met with 0.63 ns to spare, register     synth-unit tnl_lq
                                                                                                                             to register
Flush (trap kill) from the ROB through the flush merge into the LQ searches                                 none             -1.10 ns slack before the fixes below   synth
Flush (trap kill) through the flush merge, the STA pipe's S3 kill and the LQ wait update, layout build      none             -188.8 ps before the registered         synth-small, synth
                                                                                                                             flush, not among the failing paths
                                                                                                                             after it on either build
Data-bank write mask, fill register to the macro pins of every way                                          none             -0.8 ps slack before the fix below,     synth, synth-unit
                                                                                                                             +0.71 ns after, unit alone              tnl_dcache
MSHR response to a miss, from the coherence response register to the pipe's S3 register                     none             about 0.33 ns to spare, with arrival    synth-unit tnl_mshr
                                                                                                                             times assumed from the driving
                                                                                                                             registers; met in the whole default
                                                                                                                             build
Miss-queue allocation: free MSHR count, queue head choice, intake over the requesters, queue entry write    none             -789.7 ps (default build), -96.0 ps     synth, synth-small,
                                                                                                                             (layout build); -232.0 ps and           synth-unit tnl_mshr
                                                                                                                             -135.8 ps with the age compares
                                                                                                                             moved ahead; +65.9 ps and +153.8 ps
                                                                                                                             with the head chosen a cycle ahead,
                                                                                                                             unit alone, register to register;
                                                                                                                             +96.2 ps in the whole default build
PMP input through the DTLB's PMP check, the load pipe's miss request and the MSHR intake into the wake-up   none             -30.2 ps, whole default build, the      synth
release register                                                                                                             only failing endpoint, before the
                                                                                                                             translation input register
==========================================================================================================  ===============  ======================================  ====================

The flush of a trap kill arrives late in the cycle (``kill_i`` with 30 % of the
period as input delay) and used to reach every queue in that cycle. Each
oldest-entry search in the LQ and the SQ is made on the set without the flush,
and only its winner is checked against the flush. A flush always removes the
youngest ops from its ROB index on, so a killed winner means that every
candidate is killed. Measured on ``tnl_lq`` alone, this took the flush path
from -251.9 ps to -17.8 ps. On the layout build (``make synth-small``) the
path from ``kill_i`` still failed by 188.8 ps. It ran through the flush merge
of ``tnl_alloc`` (a high-fanout inverter of 251 ps), the kill compare of the
store-address pipe's S3 and the LQ wait-reason update into an LQ entry state
register, and ``commit_ptr_i`` failed by 178.0 ps through the same merge, the
LQ head op and ``tnl_amo``. The units other than ``tnl_alloc``, ``tnl_amo``,
``tnl_io`` and ``tnl_dtlb`` now take the registered flush of section 8, so
these paths start at a register and no input reaches an LQ or SQ search.
With that change both builds, timed whole, fail only inside ``tnl_mshr``.

The miss queue added a path that closes in one cycle through four steps: the
count of free MSHRs over the entry table, the choice of the queue head
against that count, the intake's loop over the queue head and every
requester (each one taking an MSHR or a queue slot that the next may not
take), and the write of the chosen queue entries, with an age compare of LQ
tags for merged loads. It grows with the number of requesters, which is why
the default build with two load pipes fails by 789.7 ps and the layout build
with one by 96.0 ps. The age compares now run ahead of the intake's choice,
and with that ``tnl_mshr`` alone (``make synth-unit``) still fails by
232.0 ps at the default sizes and by 135.8 ps at the layout sizes, on a path
of the same start that ends, after the intake's allocation, in the release
register of the wake-up logic.
A free count registered from the next state moved the failing path into the
coherence-port arbiter, which decides the valid bits of the next state, and
was not kept.

The queue head is now chosen one cycle ahead of its allocation (section 6.3),
and the intake of the choice cycle only keeps one free MSHR for it. The head's
queue index and line come from a register, and its MSHR ID is the first free
entry of the table, so the head choice no longer runs ahead of the intake's
loop. The free count is a thermometer code (bit k set for at least k free
MSHRs), merged in a balanced tree over the entries, and the intake shifts it
by one for each allocation instead of subtracting from a binary count. The
victim check of a coherence response compares each requester's index with
the line of every MSHR ahead of the response's ID, which then only selects,
because with 64 sets the victim's index is the index of the MSHR that chose
it. With these changes ``tnl_mshr`` alone meets setup register to register
with 65.9 ps to spare at the default sizes (``make synth-unit
UNIT=tnl_mshr``) and with 153.8 ps at the layout sizes (the same target with
``UNIT_PARAMS="LOAD_PIPES 1 DCACHE_WAYS 4"``), where every path group of the
unit meets setup and the worst path ends in the claim flags of the write-back
buffer. The worst path at the default sizes still has the same four steps,
now 0.57 ns in the free count, 0.41 ns in the head choice, 0.71 ns in the
intake and 0.66 ns in the queue entry write. The head's allocation one cycle after its choice costs one cycle of
MSHR reuse (section 11.3).

In the whole default build (``make synth``) every path group of the block
meets setup at both corners before placement. Its worst in-to-register
(+105.7 ps) and register-to-register (+167.2 ps) paths end in the release
register of the wake-up logic.

The core changes the translation inputs only while no memory op is in flight
(the interface specification, section 3.5), so all seven are registered at the
block's edge. The register sits in ``tnl_dtlb``, the only unit that reads them,
so that the unit's layout run holds its 1,404 flip-flops. A unit of its own
would need two port bits for each of them. A path that started at
``pmp_cfg_i`` now starts at that register and has the whole cycle. An op
dispatched in the cycle of a change makes its first DTLB lookup three cycles
later at the earliest, so the ports behave as before. ``priv_i``
is registered with the PMP inputs because it feeds the same priority chain in
S3, and ``satp_i``, ``mxr_i`` and ``sum_i`` follow so that every lookup sees
one consistent set. Reset loads Bare mode, M mode, every PMP entry off and
every PMA region invalid, and the register takes the port values at the first
edge after reset, three cycles before the first op can reach a lookup. An op
removed by a flush can still look up in the cycle of the flush and the one
after it (section 8), and with the register such a lookup uses the values from
before a change made in those cycles. Its result is dropped, and a walk it
starts carries the old ASID and is stale (section 7). The whole default build
with the register in ``tnl_top`` met setup at both corners before placement
(+122.1 ps in to register at the slow corner), and it has not been
synthesized since the register moved into ``tnl_dtlb``.

The data-bank write mask was driven by one gate per byte for every way of a
bank, which loads the gate with about 320 fF of macro pins. Each way now gets
its own gated mask. The SQ forwarding path takes 1.41 ns of the pipe's S2
cycle inside ``tnl_sq``, and with the pipe logic around it meets setup in the
whole default build. The slowest DTLB output, the walk ID of the last port, passes the
CAM, the permission check and the walk-slot choice of every port before it.
It exceeds the 0.95 ns that the port budgets leave a unit by 13 ps, and it only
feeds a mux into the pipe's S2 register, so the whole path has about 1.4 ns to
spare.

11 Performance budget
================================================================================

11.1 Targets
--------------------------------------------------------------------------------

The targets of the Tonbridge-LSU requirements and the design behind each are
listed below for the default build.

===========  ===================  ======================================================================
Target       Resource             Estimate
===========  ===================  ======================================================================
load-to-use  load pipe            4 cycles for an aligned DTLB and L1 hit, forwarded or not, by
                                  construction (section 3)
1.9 loads    load pipes, banks    Two pipes with their own tag copies. Each bank reads one row per
                                  cycle, and loads do not share a bank port with the drain. Two loads
                                  conflict only on one bank with different sets, and a single stream
                                  walks the banks in order.
0.95 stores  SQ, SB, drain        SQ to SB at one store per cycle, 8 stores merged per line. The drain
                                  writes up to 8 words per cycle on the write ports, so a line needs
                                  about one write cycle per 8 stores, with no load conflict.
0.3 fills    every fill resource  section 11.3
===========  ===================  ======================================================================

11.2 Streaming miss kernel
--------------------------------------------------------------------------------

The fill target is taken on the streaming miss kernel. It runs two load
streams and one store stream of 8-byte accesses at default sizes. The k-th
access of each stream is at its base + 64 x k, and the k-th accesses of the
three streams follow each other in program order, loads first. The three
bases lie in one set at the same offset in their lines, so every access
touches a new 64-byte line at one fixed offset. The footprint is at least four
times the cache, so every fill evicts a valid line and every stored line later
leaves as a dirty victim. The core dispatches and commits up to four ops per
cycle and issues the oldest ready op first. The L2 model presents the first
GrantData beat 40 cycles after it accepts a REQ for a line that is idle at the
home, and each acknowledgment 40 cycles after the message it answers. The
figure is GrantData completions per cycle over at least 20,000 cycles after
warm-up.

On this kernel two fills in three are load lines, which leave as Evicts of E
lines, and one in three is a store line, which takes a probe, a ReadUnique and
later leaves as a two-flit WriteBack. Every fill sends one REQ, two GrantData
beats, one GrantAck, one WriteBack or Evict and receives one WbAck.

The 0.3 target applies to this plain 64-byte stride. A variant moves each
access to the next word of its line (offset 8 x (k mod 8) from the base),
which spreads the loads over the eight banks. ``make test`` measures both, the
kernel in the top_tput_miss_fixed run and the variant in the top_tput_miss
run.

The 0.3 target is a memory-level-parallelism figure. A dense kernel, with two
8-byte load streams and one store stream touching every word, needs 8
accesses per line, so 0.3 fills per cycle needs 2.4 accesses per cycle. Each
access holds an LQ or SQ entry from dispatch to commit, at least the 40-cycle
L2 latency and about 6 cycles of pipeline, so 2.4 x 46 = 110 entries would be
needed against 112 in the LQ and SQ together, with the store pipe also near
saturation. Its bound at default sizes is therefore just under 0.3 fills per
cycle for any design, and it has no target of its own.

11.3 Fill resources
--------------------------------------------------------------------------------

Every shared resource that a fill uses is listed below with its use per fill
and its ceiling on the variant of the streaming miss kernel with offsets
spread over the words, for the design as built. A ceiling is the fill rate at
which the resource would be busy in every cycle. At one fixed offset the load
passes and drain words of every line use one bank, whose read port then has a
ceiling of 0.60 and its write port 0.75. The other ceilings do not depend on
the offset.

=======================  ===========================================  =======
Resource                 Use per fill                                 Ceiling
=======================  ===========================================  =======
MSHRs (16)               reuse of 50.4 cycles: REQ to first beat      0.32
                         40.3, beats 1, last beat to GrantAck 3.0,
                         GrantAck to the next REQ 6.1 (free to
                         allocation 5.1, allocation to REQ
                         1.2 for a load line and 2.6 for a
                         store line). Loads may use 15.
Victim entries (32)      about 46 cycles from eviction to WbAck       0.70
WBB (4 lines)            about 7 cycles per dirty victim, 1 in 3      1.7
Bank write ports (8)     one fill beat write per bank, and one drain  0.96
                         word on one bank in 8 for a store line
Bank read ports (8)      dirty victim read on all banks (1 in 3),     2.0
                         two load passes on one bank in 8 for a load
                         line
Coherence tag port       victim read, install write, and one probe    0.43
                         for a store line
REQ                      one request                                  1.0
GNT                      two GrantData beats                          0.5
RSP                      two flits for a WriteBack (1 in 3), one for  0.75
                         an Evict
ACK out                  one GrantAck                                 1.0
ACK in                   one WbAck                                    1.0
Load pipe passes (2)     a miss pass and a replay pass for a load     1.5
                         line
Store-address pipe       one pass for a store line                    3.0
LQ occupancy (64)        a load held about 50 cycles, dispatch to     1.9
                         commit
SB occupancy (16)        a store line held about 50 cycles, early     0.96
                         ReadUnique to its drain
=======================  ===========================================  =======

Only the MSHRs are below 0.4, as planned, and the coherence tag port is next at
0.43. The MSHR figures are measured by ``make test`` in the top_tput_miss run,
which prints each part of the reuse and reaches 0.316 line fills per cycle.
With every access at word 0 (top_tput_miss_fixed) the kernel reaches 0.323
with a reuse gap of 5.3 cycles. A waiting miss is chosen in the cycle after
the install that frees an MSHR, takes the MSHR one cycle later, and its REQ
leaves one cycle after that, so GrantAck to the next REQ is 2 cycles when a
miss waits that may take the MSHR. The budget of the MSHRs is a gap of at
most 3 cycles on average from GrantAck to the next REQ of the same MSHR,
which a waiting miss that takes a freed MSHR within one cycle meets. Most of
the measured gap above 2 cycles comes from the one MSHR that loads leave to
the SB. It stays free while only loads wait, and its idle cycles count in the
reuse of whichever MSHR it is. The MSHRs alone reach 0.326 line
fills per cycle on a streaming miss pattern with the L2 at 40 cycles, in the
mshr_stream run of ``make test``. The other ceilings are computed from the
use per fill and are not measured.

12 Area
================================================================================

The layout build places each unit as its own design (``make pnr``), and a unit
above 40,000 cells after synthesis cannot be laid out whole. The cell counts
below come from the hierarchical synthesis statistics of the unit runs, which
keep every sub-module apart (``make pnr-synth PNR_RUN=<run>``, which prints
cells and flip-flops per sub-module with ``syn/unit_cells.py``).

12.1 Store queue
--------------------------------------------------------------------------------

At the layout build's sizes (SQ 12, one load pipe), ``tnl_sq`` synthesized to
27,671 cells (``make pnr-synth PNR_RUN=sq``), and at SQ 24 to 56,888 cells
(``make pnr-synth PNR_RUN=sq24``). Its three largest contributors are listed
below, with their cells at SQ 12 and their cost per entry, which is the growth
from SQ 12 to SQ 24 divided by the 12 added entries.

=================  ======  =========  ==============================================
Contributor        Cells   Per entry  Content
=================  ======  =========  ==============================================
Entry logic        20,259  1,834      Write and hold selection of the payload bits,
                                      tag compares of STA, STD, done and commit,
                                      and buffers (248 per entry)
Forwarding search  4,044   348        ``tnl_sq_fwd``, one per load pipe
Entry registers    3,368   253        Payload flip-flops without reset, and the
                                      entry state with reset
=================  ======  =========  ==============================================

The entry logic costs about seven cells per register bit, and it grows faster
than the entries, because 12 more entries added 22,007 cells to a logic of
20,259 at SQ 12.

12.2 MSHRs
--------------------------------------------------------------------------------

At the layout build's sizes (16 MSHRs, a miss queue of 8, a WBB of 4 lines,
4 ways, one load pipe), ``tnl_mshr`` synthesized to 116,221 cells (``make
pnr-synth PNR_RUN=mshr``), and at 8 MSHRs with a miss queue of 4 to 77,602
cells (the same target with ``PNR_PARAMS_mshr`` given on the command line). Its three largest contributors are listed below, with their cells at
16 MSHRs and their cost per MSHR in cells, which is the growth from 8 to 16
MSHRs divided by the 8 added MSHRs. The miss queue size does not enter these
three.

====================  ======  ==========  ========  ===================================
Contributor           Cells   Flip-flops  Per MSHR  Content
====================  ======  ==========  ========  ===================================
``tnl_mshr_l2``       25,757  2,832       664       Early-grant slot data (2,048
                                                    flip-flops), REQ, RSP and fill
                                                    registers, the arbiters of REQ,
                                                    RSP, GrantAck and slot copies, and
                                                    the compares of every MSHR line for
                                                    an owed GrantAck
``tnl_mshr_coh``      24,897  2,253       1,458     Tag row of each MSHR with its
                                                    install merge (128 flip-flops at 4
                                                    ways), compares of queued and
                                                    offered snoops, victim way
                                                    exclusion and the request register
``tnl_mshr_entry``    15,163  1,584       945       Entry state (99 flip-flops per
                                                    MSHR) and its next-state logic
====================  ======  ==========  ========  ===================================

The write-back buffer (``tnl_wbb``, 14,552 cells) comes next.

Each MSHR keeps the tag row of its set for its install (section 6.2). The
row used to hold all 16 ways that the package allows, 512 flip-flops per
MSHR, of which the install writes only the cache's ways. It now holds
DCACHE_WAYS tags, which took ``tnl_mshr_coh`` from 75,046 to 24,897 cells and
``tnl_mshr`` from 166,294 to 116,221 cells at the sizes above. The block
still grows by about 11 cells per row bit, because every row takes both the
read of its own MSHR and each install into its set.

The write-back buffer, the early-grant slots of ``tnl_mshr_l2`` and the
snoop response register of ``tnl_mshr_snoop`` hold line data and do not
depend on the MSHR count. At the smallest sizes of the range (2 MSHRs, a
miss queue of 2, the same target) ``tnl_mshr`` still came to 44,210 cells,
14,654 of them in ``tnl_wbb``, 11,522 in ``tnl_mshr_l2`` and 4,261 in
``tnl_mshr_snoop``. It is laid out whole at those sizes, so that the paths
between its sub-modules keep their whole cycle, and the snoop, wake-up, miss
queue and victim sub-modules are also laid out alone at the layout build's
sizes.

12.3 Store buffer
--------------------------------------------------------------------------------

At its default 16 entries with one load pipe, ``tnl_sb`` synthesized to
68,254 cells on the revision before the refusal rule (``make pnr-synth
PNR_RUN=sb16``), and at 8 entries to 36,182 cells
(``make pnr-synth PNR_RUN=sb`` with ``PNR_PARAMS_sb`` set to 8 entries). Its three largest
contributors are listed below with their cells at 16 entries. The cost per
entry is the growth from 8 to 16 entries divided by the 8 added entries.

===================  ======  ==========  =========  ==========================================
Contributor          Cells   Flip-flops  Per entry  Content
===================  ======  ==========  =========  ==========================================
``tnl_sb_data``      32,129  8,192       2,040      Line data (512 flip-flops per entry), its
                                                    byte write selection and the head line
                                                    read
Entry control        25,070  2,031       1,249      Byte masks, line addresses and entry
                                                    state, the line compares of merging,
                                                    ownership and line events, ownership
                                                    requests and the drain, all in
                                                    ``tnl_sb`` itself
``tnl_sb_fwd``       11,055  152         720        Forwarding search and data read, one per
                                                    load pipe
Total                68,254  10,375      4,009
===================  ======  ==========  =========  ==========================================

Before the changes below, the unit came to 100,563 cells at 16 entries in the
same synthesis, of which 80,307 were in ``tnl_sb`` with its line data and
20,256 in ``tnl_sb_fwd``. Four structures cost more than their function
needed and were changed.

* Each byte of each entry chose among the committed line, the word of a new
  atomic request and the new word of an AMO, which took three selections per
  data bit. A commit, a new atomic entry and the new word of an AMO never
  arrive in the same cycle, so one shared line now writes every entry, and
  each bit keeps a single write selection.
* The words already written were kept for every entry, although only the
  head drains, and every entry tested its 64 mask bits for an empty mask
  before asking for ownership. The head now keeps one written-word register,
  and each entry keeps a flag that its mask is not empty.
* The forwarding read took the load's word out of every entry, an 8-to-1
  multiplexer per entry and data bit, before the youngest entry of each byte
  was chosen. The entry and the word are now chosen together in one AND-OR,
  from the youngest-entry vector of the byte and a registered one-hot word.
  The byte mask of the load's word is read the same way in S1.
* The head line was read through a multiplexer tree on the head index. It is
  now an AND-OR on the one-hot head vector that the entries already decode.

The changes were synthesized one after another, each at one size only, as
listed below.

==============================================  ==========  =========
After                                           16 entries  8 entries
==============================================  ==========  =========
(before the changes)                            100,563
Shared write line, written words, filled flag   86,665
Forwarding read as one AND-OR                               40,209
Head line read on the one-hot head              68,254      36,182
==============================================  ==========  =========

The line data cannot go into the ASAP7 RAM macros, because every entry takes
byte-masked writes while all of its words are read for the drain and for
forwarding. The unit stays above the 40,000 cells of one layout run at 16
entries. It came to 40,367 cells at 9 entries before the per-set ask limit,
and comes to 37,414 at 8 (``make pnr-unit PNR_RUN=sb``), so it is laid out at
8 entries.

13 Implementation flow
================================================================================

13.1 Synthesis
--------------------------------------------------------------------------------

``make synth`` synthesizes the default build and ``make synth-small`` the
layout build with the OpenROAD flow, from the flow configuration and SDC of
the layout runs, and ``syn/unit_cells.py`` lists the cells of each unit. The
netlist is then timed before placement at the slow (WC) and fast (BC)
corners, with ideal clocks and no wires. The report gives the worst slack of
each path group (input to register, register to register, register to
output and input to output) and the ten worst setup paths at WC. Hold is not
judged before clock-tree synthesis. The reset recovery group is not judged
either, because the reset net has no buffer tree before placement. ``make
synth-unit`` takes one unit alone through the same steps (section 10).

**Results of the last runs.** ``make synth`` (default build) and ``make
synth-small`` (layout build) ran on the RTL before the PMP verdict tree and
the decoded head selects of ``tnl_lq_addr`` and ``tnl_lq_head``. Each of these
three modules was proved equal to its previous RTL by Yosys's equivalence
checks, and neither build was run again after them. Their worst setup slack
per path group is listed below.

======================  ===========  ===========  ===========  ===========
Path group              Default, WC  Default, BC  Layout, WC   Layout, BC
======================  ===========  ===========  ===========  ===========
in to register          +85.3 ps     +926.8 ps    +271.6 ps    +1,025.7 ps
register to register    +125.0 ps    +1,344.3 ps  +110.1 ps    +1,338.8 ps
register to out         +781.6 ps    +1,255.4 ps  +734.5 ps    +1,249.5 ps
in to out               +326.2 ps    +650.9 ps    +359.5 ps    +666.3 ps
======================  ===========  ===========  ===========  ===========

The default build came to 802,350 cells and the layout build to 409,171. The
worst register-to-register paths of both builds run from the MSHR entry table
through the coherence-port arbiter to the release register of
``tnl_mshr_wake``. The worst in-to-register path of the default build ends in
the load queue's address half, and that of the layout build in the same
release register.

13.2 Layout runs
--------------------------------------------------------------------------------

``make pnr`` takes every unit that ``tnl_top`` instantiates through the stock
OpenROAD flow as its own design, from the project's one flow configuration
and SDC. A run is named by ``PNR_UNIT_<run>`` and ``PNR_PARAMS_<run>``, and
runs at the layout build's sizes (LQ 16, SQ 12, one load pipe, 16 KiB in 4
ways) unless the unit is above 40,000 cells there. The load pipe and the
store-address pipe are two runs of ``tnl_pipe``. The macros of the other
runs are placed by the flow's macro placer with a halo of 2 um on each side.
The 34 data register files and tag RAMs of ``tnl_dcache`` take a halo of 4 um
at 30 % utilization, because at 2 um the channels between them were too
narrow for the bank data and way masks and global route overflowed, at 40 %
and at 30 %, and a 6 um halo left the macro placer no tiling at 40 %.

``make pnr`` runs two flows at once (``PNR_JOBS``), each on three cores
(``PNR_CORES``). A detailed route of 20,000 cells or more took 5 to 22 GB
here, and two of them side by side were ended by the kernel on a machine of
24 GB, so the eight large runs follow each other in the order ``mdp``,
``dtlb``, ``sq``, ``lq_ctrl``, ``lq_addr``, ``sb``, ``dcache`` and ``mshr``,
while the smaller runs take the second job. The flow's own make of each run
is started without the flags of ``make pnr``. A run that fails leaves its
log and no figures, and the runs after it go on.

The units that are laid out otherwise are listed below, with the reason for
each.

============  ================================================  ===============================================
Unit          Laid out as                                       Reason
============  ================================================  ===============================================
tnl_mshr      whole at 2 MSHRs and a miss queue of 2, and four  above 40,000 cells at every size of its range,
              sub-modules alone at the layout build's sizes     because of its line data (section 12.2)
tnl_lq        its two halves, tnl_lq_ctrl and tnl_lq_addr       above 40,000 cells whole (section 5.1)
tnl_dtlb      32 entries                                        above 40,000 cells at its default 48 entries
                                                                (43,214 when last synthesized at that size)
tnl_sb        8 entries                                         above 40,000 cells at 9 entries (40,367) and
                                                                at its default 16 (section 12.3)
============  ================================================  ===============================================

Every net between two runs has one boundary time, counted from the clock
edge at a register. The sending run must deliver the net by that time and the
receiving run has the rest of the cycle, so a path between two units is met
in the block when both runs are met. A net takes 1,250 ps unless
``syn/port_budget.txt`` gives its sending port another time, which is needed
where a run's port-to-port path or a long path on one side does not fit the
even split. A port fed through gates of the parent module takes the latest
time of its sources or a later one from the table. The ports of ``tnl_top``
itself keep an external budget. The port delays of a run follow from these
times as listed below.

======================  =====================  =============================
Port                    Maximum delay          Minimum delay
======================  =====================  =============================
Input between runs      boundary time          55 ps
Output between runs     period less the time   -35 ps
Input of ``tnl_top``    750 ps                 55 ps
Output of ``tnl_top``   750 ps                 -35 ps
======================  =====================  =============================

The delays are counted from the clock at a register of the unit, which
stands for the register at the other end of the path in the neighbouring
unit on the same balanced tree. Delays counted from the ideal clock at the
port failed hold on every input after clock-tree synthesis, because the
registers see the tree's insertion delay and the port does not.

The minimum output delay is minus the largest flip-flop hold in the BC
library (34.6 ps for ``DFFASRHQNx1``), so the sender alone covers a net that
runs straight from its register into one of the receiver's. The receiver
counts on that hold and the hold uncertainty. Every input is driven by a
``BUFx2_ASAP7_75t_R`` and every output carries 3 fF, about four gate inputs
and their wire.

``syn/port_budget.py`` reads the connections by name in ``tnl_top``,
``tnl_lq`` and ``tnl_mshr`` and writes the times of each run. ``make pnr``
first checks that both ends of every net have the same time, that no port
fed through gates comes before its sources, and that every port-to-port path
listed in the table fits between the times of its ports with the setup
uncertainty to spare. ``syn/port_budget_solve.py`` (``make pnr-solve``)
solves the times from the port slacks that ``make pnr-synth`` prints for
every run. Before placement at WC, the times leave 150 ps on each side of
every net and every port-to-port path, except on three chains. The chain from
the drain request of ``tnl_sb`` through the grant of ``tnl_dcache`` and the
atomic response of ``tnl_sb`` into ``tnl_amo`` keeps 34 ps. The chain from
the PMP response of ``tnl_dtlb`` through the store-address pipe into the
scheduler of ``tnl_lq_ctrl`` keeps 105 ps. The chain from the commit pointer
of ``tnl_alloc`` through the commit of ``tnl_sq``, the commit handshake of
``tnl_sb`` and the release of ``tnl_sq`` back to ``tnl_alloc`` keeps 143 ps.
Before placement every data path group of every run but ``sb`` has positive
setup slack at both corners. On this RTL ``sb`` has -7.2 ps on
``drain_gnt_i`` to ``atomic_rsp_o`` and -20.4 ps from ``head_q`` to
``drain_o`` before placement, where the head pointer reaches the control
bits of the head entry through seven buffers of the fanout tree of the wide
data select. The port buffers that the flow inserts and the routed wires
take more than the margin of the drain chain. The store-address pipe's part
of the PMP chain meets in layout, and ``tnl_dtlb`` left +1.5 ps on
``pmp_rsp_o`` after global route, now that the lowest matching PMP entry is
found by a tree of pairwise merges rather than a chain of 16 muxes.

The glue logic of ``tnl_top`` (the flush filter of the result ports,
``drained`` and the predictor's dispatch filter) is in no layout run. The
sub-modules of ``tnl_mshr`` that are not laid out alone send at an assumed
time of 200 ps, not a measured one.

The clock carries 50 ps of setup uncertainty and 20 ps of hold uncertainty.
Jitter does not count between a launch and a capture on the same edge, and
after clock-tree synthesis the skew is in the propagated clocks. Hold is
repaired after clock-tree synthesis and again after global route, on
estimated parasitics, and the flow does not repair it after detailed route.
Each repair therefore leaves 5 ps beyond the uncertainty
(``HOLD_SLACK_MARGIN``), because the routed wires moved the worst fast-corner
hold path of ``tnl_io`` by about 3 ps. With 50 ps of hold uncertainty and a
margin of 20 ps, nearly every path from an input straight into a register was
short of hold, and the repair stopped at the flow's limit of added buffers.

Pins sit two tracks apart on M4 and M5, about 10 per um of die perimeter. A
sub-module with more port bits than its die has pin positions at 40 %
utilization gets a lower utilization in the flow configuration, which sizes
the die for its ports with about a tenth of the positions spare. The settings
are listed below.

===================  =========  =============  ===========
Sub-module           Port bits  Slots at 40 %  Utilization
===================  =========  =============  ===========
``tnl_mshr_snoop``   2,081      1,552          17 %
``tnl_mshr_wake``    2,223      about 1,780    20 %
``tnl_mshr_intake``  4,194      about 2,210    9 %
``tnl_mshr_l2``      5,543      about 3,690    14 %
===================  =========  =============  ===========

At the end of each run the flow's final report adds the worst and total
negative setup and hold slack at WC and BC, the cells, their area and the
unrouted nets. ``syn/pnr_report.py`` prints them per run with the router's
violation count, and fails when a run, a report or a figure is missing, when
a line does not parse, or when a unit misses.

**Results of the last runs.** The figures of each run from
``syn/pnr_report.py`` (``make pnr-unit PNR_RUN=<run>``) under the table of
``syn/port_budget.txt`` are listed below. ``io``, ``amo``, ``alloc``,
``pipe``, ``sta_pipe``, ``lq_ctrl``, ``mshr_queue``, ``mshr_snoop`` and
``mshr_wake`` ran on this revision, the first five of them under ``make pnr``
before its large runs were put in order, and the others with ``make
pnr-unit``. ``dtlb``, ``lq_addr``, ``mdp`` and ``dcache`` were started on
this revision and did not finish, as their rows say. ``sq``, ``sb``,
``mshr`` and ``mshr_victim`` were not run again, and their figures are of
earlier revisions whose RTL of these units is the same as this one's. The
table of boundary times has not changed since any of these runs. ``make pnr``
as a whole was not run to its end on this revision. The Sizes column gives
the reduced sizes or the parts in which the units above are laid out. The cells are those after synthesis,
from ``make pnr-synth`` or the run itself, and the area is that after layout.
A run marked met has no negative setup or hold slack at WC and BC, no
unrouted net and no router violation.

===============  ====================  ==================  =======  ===========  ==================  =================  ============================================
Run              Unit                  Sizes               Cells    Area         WC setup / hold     BC setup / hold    Result
===============  ====================  ==================  =======  ===========  ==================  =================  ============================================
``io``           ``tnl_io``            none                2,027    340.2 um2    +200.0 / +30.3 ps   +584.2 / +6.7 ps   met
``amo``          ``tnl_amo``           LRSC window 64      7,063    1,002.9 um2  +8.1 / +25.1 ps     +177.2 / +3.2 ps   met
``alloc``        ``tnl_alloc``         LQ 16, SQ 12        8,074    1,091.0 um2  +89.1 / +14.8 ps    +329.6 / +4.2 ps   met
``dtlb``         ``tnl_dtlb``          32 entries, 2       36,377   5,561.5 um2  -24.4 / +24.7 ps    +329.0 / +3.1 ps   missed (third attempt): WC setup -24.4 ps
                                       ports                                                                            (total -114.7 ps) on ``priv_q`` to
                                                                                                                        ``pmp_rsp_o``, the PMP chain, on the RTL
                                                                                                                        that chose the lowest matching PMP entry
                                                                                                                        through a chain of 16 muxes. A fourth
                                                                                                                        attempt, with the entries reduced in
                                                                                                                        parallel, left -48.7 ps after global route
                                                                                                                        on ``pmp_cfg_q`` to ``pmp_rsp_o`` and was
                                                                                                                        ended by the kernel at 12.2 GB. The fifth,
                                                                                                                        on this RTL (a tree of pairwise merges),
                                                                                                                        left -0.3 ps after global route on
                                                                                                                        ``req_i`` to ``rsp_o`` and +1.5 ps on
                                                                                                                        ``pmp_rsp_o``. Its detailed route was
                                                                                                                        stopped in its second pass (11,275
                                                                                                                        violations after the first, 13.6 GB) to
                                                                                                                        leave the machine to the tests
``pipe``         ``tnl_pipe``          load pipe 0         7,445    1,071.3 um2  +52.7 / +23.7 ps    +255.1 / +2.0 ps   met
``sta_pipe``     ``tnl_pipe``          store-address pipe  7,229    874.0 um2    +17.7 / +24.0 ps    +207.4 / +3.6 ps   met
``mdp``          ``tnl_mdp``           LQ 16, SQ 12        25,920                                                       not finished (first attempt): the kernel
                                                                                                                        ended detailed route for lack of memory at
                                                                                                                        8.6 GB, beside four other runs
``dcache``       ``tnl_dcache``        4 ways, one load    33,897                -157.4 ps after                        missed (fifth attempt, global route only):
                                       pipe                                      global route                           at a 4 um macro halo and 30 % utilization
                                                                                 (total                                 global route passed with no overflow and the
                                                                                 -27,288.8 ps)                          worst path ending in ``load_rsp_o``.
                                                                                                                        Detailed route was not started. A sixth
                                                                                                                        attempt on this revision gave the same
                                                                                                                        figure, on a path from ``load_ppn_i``
                                                                                                                        through the tag compare, mapped as four
                                                                                                                        levels of OR4 and OR5 cells (about 320 ps),
                                                                                                                        the hit and the way select. The fourth
                                                                                                                        attempt, on an earlier revision, stopped its
                                                                                                                        detailed route after the first pass with
                                                                                                                        24,556 violations at 22 GB
``sq``           ``tnl_sq``            SQ 12, one load     27,671   3,693.6 um2  +10.9 / +36.1 ps    +161.3 / +6.1 ps   met
                                       pipe
``lq_ctrl``      ``tnl_lq_ctrl``       LQ 16, SQ 12, one   24,374   3,156.4 um2  +14.6 / +10.8 ps    +172.2 / +2.4 ps   met (second attempt; the first, before the
                                       load pipe                                                                        head op was selected through a decode of
                                                                                                                        the head pointer, missed by 0.9 ps on
                                                                                                                        ``lq_head_i`` to ``head_op_o``)
``lq_addr``      ``tnl_lq_addr``       LQ 16, one load     23,017   3,240.0 um2  -5.4 / +31.6 ps     +133.7 / +4.4 ps   missed (first attempt, on the RTL before
                                       pipe                                                                             the head part was selected through a
                                                                                                                        decode of the head pointer): WC setup
                                                                                                                        -5.4 ps (total -10.9 ps) on the
                                                                                                                        port-to-port path ``head_i`` to
                                                                                                                        ``head_part_o``. The second attempt, on
                                                                                                                        this RTL, left -6.7 ps on the same path
                                                                                                                        after global route (323 ps before
                                                                                                                        placement, with fanouts of 15 and 24 on
                                                                                                                        ``head_i`` and two output buffers), and its
                                                                                                                        detailed route was stopped to leave the
                                                                                                                        memory to ``dtlb``
``sb``           ``tnl_sb``            8 entries, one      37,312   5,443.1 um2  -52.7 / +31.5 ps    +144.0 / +7.0 ps   missed (third attempt at 8 entries): WC
                                       load pipe, 4 ways                                                                setup -52.7 ps (total -154.5 ps) on the
                                                                                                                        port-to-port path ``drain_gnt_i`` to
                                                                                                                        ``atomic_rsp_o``, the drain chain. The
                                                                                                                        second attempt, on an earlier revision,
                                                                                                                        missed by 131.2 ps on ``head_q`` to
                                                                                                                        ``drain_o``. On this RTL both paths are
                                                                                                                        negative before placement (-7.2 ps and
                                                                                                                        -20.4 ps, ``make pnr-synth PNR_RUN=sb``),
                                                                                                                        and the run was not repeated
``mshr``         ``tnl_mshr``          2 MSHRs, miss       44,340                -11.7 ps after                         not finished (second attempt): global route
                                       queue 2, LQ 16,                           global route                           passed with the worst path from
                                       one load pipe, 4                          (total -11.7 ps)                       ``miss_req_i`` to ``miss_rsp_o``. On the
                                       ways                                                                             revision before, the kernel ended detailed
                                                                                                                        route for lack of memory at 15.2 GB in its
                                                                                                                        second pass, after a first pass that left
                                                                                                                        10,761 violations, and the first attempt
                                                                                                                        at 14.6 GB in its first pass
``mshr_queue``   ``tnl_mshr_queue``    miss queue of 8,    6,460    869.1 um2    +58.0 / +36.1 ps    +276.6 / +3.6 ps   met
                                       LQ 16, one load
                                       pipe
``mshr_snoop``   ``tnl_mshr_snoop``    snoop queue of 2    4,261    644.6 um2    +111.0 / +47.1 ps   +190.7 / +2.4 ps   met
``mshr_victim``  ``tnl_mshr_victim``   32 victim entries   6,366    1,035.4 um2  +489.5 / +35.5 ps   +874.5 / +4.9 ps   met
``mshr_wake``    ``tnl_mshr_wake``     16 MSHRs            5,940    823.8 um2    +22.7 / +43.0 ps    +238.3 / +4.4 ps   met
===============  ====================  ==================  =======  ===========  ==================  =================  ============================================

11 of the 17 runs met. ``lq_addr`` and ``sb`` missed WC setup in their last
detailed routes, and ``dtlb``, ``dcache``, ``mshr`` and ``mdp`` did not
finish detailed route. A detailed route of 23,000 to 44,000 cells took 7 to
22 GB of memory here, so at most two large runs fit beside each other on
this machine, and the kernel ended seven of them when other jobs grew beside
them.

13.3 Netlist simulation
--------------------------------------------------------------------------------

``make gate-test`` runs the top-level random test on the layout build's
netlist with the ASAP7 cell models and the macro models of the testbench. The
netlist is placed under the ``tnl_top`` name by a wrapper that takes the
testbench's parameters and stops when they are not the layout build's. The
testbench samples no MSHR internals on a netlist.

The flip-flops of the flow's cell models are UDP tables behind zero-delay
timing checks. In Verilator 5.052 a ``DFFASRHQNx1`` of these models takes the
value that the flop ahead of it took on the same clock edge, so a pipeline
loses a stage at every flop with asynchronous reset. Every Verilator netlist
build therefore takes its flip-flops from the testbench's own sequential cell
models, which keep the function of each cell (the asynchronous ``SETN`` of
``DFFASRHQNx1`` wins over ``RESETN``) and update with nonblocking
assignments. A sequential cell without such a model stops the build. ``make
gate-cells`` checks these models against a shift register and runs the flow's
models beside them, and it passes with the testbench's models and fails with
the flow's. Icarus keeps the flow's models.

One Verilator build of the whole netlist does not fit beside other jobs, so
the netlist is split into one file per module, and every module with 10,000
or more cells of its own is Verilated and compiled alone into a library that
the top-level build links. These builds compile at ``-O0`` with no coverage.
``GATE_UNITS`` puts single units of the netlist into an otherwise RTL build,
and a monitor option prints every port of such a unit per cycle, from the
netlist or from the RTL in the same wrapper, to find a unit at fault.

``make gate-reset`` starts the netlist in Icarus from unknown state, holds
reset for 8 cycles with the core, walker and L2 idle, and checks every valid,
ready and request output and the free counts for X or Z in each of the 200
cycles after it. The same run without reset must report unknown outputs, or
the target fails. The RAM models start with random contents, so only the
registers start unknown.
