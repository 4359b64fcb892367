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
            PMA, sfence.vma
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
tnl_mdp     store-set predictor (1,024-entry SSIT, 64-entry LFST)           RAM, flops         no
tnl_amo     AMO, LR and SC at the ROB head under a line lock                flops              no
tnl_io      uncached and MMIO accesses at the ROB head                      flops              no
tnl_top     instances and wiring                                                               yes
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
15   none of the above                                            writeback and completion
===  ===========================================================  ===================================

The tval of a fault is the first address of its pass, so the second part of a
split load reports the start of its word. The misaligned check of an AMO, LR or
SC ranks above translation faults and needs no DTLB lookup. For a plain load,
rows 9 and 13 are only known in S3, after the wakeup of t+3, so they end with a
cancel in t+4.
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
next cycle the LQ compares the address with the younger loads that have
executed, including loads in the S2 stage of the load pipes, and selects the
oldest violation a cycle later. The flush request and the end of the search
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

Once the commit pointer passes a store, the SQ hands it to the SB, one store
per cycle in order. The store merges into an SB entry of the same line that is
not draining and is not behind a barrier, or allocates a new entry. A new
entry probes the coherence tag copy, and when its line is not in M or E it asks
the MSHRs for ownership at once (ReadUnique, or Upgrade from S). A snoop or
eviction of the line clears that ownership again, and the head entry
re-requests it through the MSHR kept for the oldest requester.

The head entry drains when its line is in M or E. In each cycle it offers one
word to every bank it still needs, with the byte mask, and each bank grants or
refuses its word independently, so a full line can drain in one cycle. The
line is locked from the first granted write to the last, which keeps the lock
a few cycles long. The entry stays visible to forwarding through the cycle after
its last write, because a load that read the same row in the cycle of the
write received the old word. The next head is prepared during the last write.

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
                        flags an overlapping younger load when the load read the SB or
                        cache, or when the store is younger than that oldest source. The
                        oldest flagged load is sent as a flush request.
drained                 The SB is empty and no committed store is left in the SQ.         yes
                        sfence.vma waits for it, and FENCE, AMO, LR, SC and I/O will.
predicted dependence    The SSIT gives a store set at dispatch and the LFST names its     no
                        last store. A load that would issue before that store has an
                        address waits for it.
same-address load-load  Snoop invalidations and evictions mark executed loads of the      no
                        line, including the load in S3 and one reading the line in S2. A
                        load reaching S3 flushes the oldest younger load to its line
                        whose registered mark is set.
FENCE                   An LQ barrier entry that completes at the ROB head. Predecessor   no
                        W also waits until drained. Successor R holds younger loads.
AMO, LR, SC             Executed at the ROB head once drained. An AMO or SC address       no
                        resolved in a load pipe is written to its SQ entry and makes the
                        same LQ search as a store before the op completes.
LR hold                 An LR never extends a hold already running. When a hold ends, a   no
                        snoop waiting for that line is served before any LR may lock it
                        again.
I/O                     At the ROB head once drained, exactly once, and not replayed      no
                        after it is sent.
======================  ================================================================  =====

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

6.2 Port arbitration
--------------------------------------------------------------------------------

Reads and writes are arbitrated separately in each bank. The users of each
port are listed below in priority order.

==================  ================================================================================
Port                Users, highest first
==================  ================================================================================
bank write          fill beat (beat 0 writes banks 0 to 3, beat 1 banks 4 to 7), AMO, SB drain
bank read           victim or snoop data (one way, all 8 banks in one cycle), then loads by age. Two
                    loads to the same row share the read.
load tag copy       tag write, then the load of its own pipe
coherence tag copy  tag write, then coherence operations in order of acceptance
==================  ================================================================================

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

A tag write is a read-merge-write because the tag macros have no write mask.
The row is read from the coherence copy, the new tag is merged, and every copy
is written in the same cycle. A second write to the same set in between is
forwarded into the merge. MESI state, PLRU and locks are flops, so an
invalidation does not write a tag RAM.

6.3 Misses and victims
--------------------------------------------------------------------------------

A load that misses in S2 asks the MSHRs in S3. A line has at most one MSHR.
Misses to one line in the same cycle, from several pipes or from the SB, are
compared and the younger joins the older. A request that needs ownership the
pending request will not give sets a flag, and the MSHR follows a grant in S
with an Upgrade. One allocation per set is made per cycle. The MSHR chooses a
victim by PLRU among ways that are not locked, not reserved and do not hold the line,
and reserves it. An Upgrade reserves the way of its S copy, which stays
reserved if a snoop invalidates it. One MSHR is kept for the oldest
non-speculative requester (the SB head, and later the AMO unit).

A dirty victim needs a free WBB entry before the allocation goes on. Its data is
read into the WBB and its state cleared in one coherence operation, so a snoop
finds the line either in the cache or in the WBB. The victim is sent on RSP as
a WriteBack, and the WBB entry is freed once both flits are taken. A clean
victim is sent as an Evict. The MSHR keeps the victim address until WbAck and
sends no request for that line before it.

Grant beats go straight into the reserved way, so GNT does not wait for space.
After the last beat the tag and state are installed, GrantAck is sent, the
MSHR ID is broadcast one cycle later to wake its loads, and the line is held
against snoops for a short bounded time so that the woken loads can hit. An
MSHR whose install has started answers later merges with a retry, so a load
never waits on a wake that has already passed.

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
to a locked or just-filled line waits. Locks and holds are bounded, so the
snoop queue always drains. GNT and RSP never wait on REQ.

7 Translation
================================================================================

The DTLB holds VPN, ASID, global bit, page size, PPN and permission bits in
flops and is looked up in S1 by each pipe. A miss allocates one of
``PTW_WALKS`` walk slots, and later misses to the same page wait on its walk
ID. An entry with A clear is not used and the access walks again. A store
that finds D clear walks with the store type when it is the oldest uncommitted
op, and is otherwise held as described in section 4. PMP and PMA are compared
on the physical address in S2 for all accesses, including Bare mode, and
applied in S3. sfence.vma waits until the block is drained, invalidates the
matching entries (keeping global entries for an ASID-specific fence), marks the
walks in flight stale so that their responses are dropped, and is forwarded to
the walker.

An AMO or SC needs both read and write permission. The DTLB checks W, which a
valid leaf never has without R, and the PMP checks both bits. The walker sets
D for an AMO exactly as for a store, so an AMO that walks as the oldest op is
sent with the store access type and the walker never sees the AMO type. An AMO
that finds D clear before it is the oldest op is translated and waits for the
head as usual. Its address pass through the store-address pipe at the head
then walks with the store type and sets D.

8 Flush, kill and reset
================================================================================

A flush removes each op whose ROB tag is the given one or younger, in the
cycle it arrives, in all units. ``tnl_alloc`` restores the LQ and SQ tails two
cycles later and holds the free counts at zero meanwhile. Ops in the pipes,
waiting loads and their wakeups are cancelled. MSHRs, fills, evictions and the
SB are never cancelled. A kill is a flush at the commit pointer, so committed
stores survive it. Reset clears the control registers, valid bits, MESI states
and locks, and leaves the RAM contents as they are.

9 Errors
================================================================================

Page faults and access faults are found in the pipe and complete the op
precisely with its virtual address, as listed in the Tonbridge-LSU interface
specification, section Errors. A grant with its error bit set completes the
loads waiting on that MSHR with a load access fault and leaves the reserved way
invalid. A refused ownership request drops its SB entry and pulses the bus
error output, because the stores in it have already committed. An L2 message
that no state expects fails an assertion.

10 Timing budget
================================================================================

The stage loads below are estimates for the slow corner at 2.5 ns, where a
64-bit add takes about 1.3 ns. Where a figure has been measured, it comes from
synthesizing the unit alone with the flow and SDC of make synth, which give
every unit port 30 % of the period, and timing the netlist at the slow corner
before placement. Those figures are the logic between the unit's ports or
registers only.

==========================================================================================================  ===============  ====================================
Path                                                                                                        Estimate         Measured
==========================================================================================================  ===============  ====================================
S0 add and bank select                                                                                      1.4 ns           0.58 ns, issue port to register
S0 LQ tag to the store-set lookup                                                                           none             0.27 ns, issue port to ``pred_lq_o``
S1 DTLB CAM (48 entries, 27-bit VPN and ASID), PPN mux, RAM address setup                                   1.6 ns           0.97 ns, request to response
S1 bank read arbitration (loads by age, victim read) to register-file address                               1.0 ns
S2 tag macro clock to output (0.22 ns), 32-bit tag compare, 8:1 way mux of the data word                    1.3 ns
S2 PMP compares (16 TOR entries, 42 bits) and PMA compares, registered, then priority and permission in S3  1.4 ns + 0.9 ns  0.54 ns + under 1.0 ns
S2 SQ PPN confirm and per-byte youngest-older select over 48 entries                                        1.6 ns
S3 byte merge from SQ, SB and cache, align and extend                                                       1.2 ns
STA search over 64 LQ entries, then oldest select in the next cycle                                         1.0 ns + 1.0 ns
==========================================================================================================  ===============  ====================================

The slowest DTLB output is the walk ID or ``no_slot`` of the last port, which
passes the CAM, the permission check and the walk-slot choice of every port
before it. At 64 entries and four ports that path takes 1.07 ns. It exceeds the
0.95 ns that the port budgets leave a unit on its own. Chained with the logic of
the pipe between its S1 register and the DTLB (0.39 ns) and from the DTLB back
to a register (up to 0.44 ns, in the store-address pipe), it still leaves about
0.5 ns of the cycle. In the load pipe alone the longest path runs from a flush
to the miss request and meets the port budgets with 0.62 ns to spare. The
clock-to-output time of fakeregfile_64x64 has not been read from its Liberty
model yet, so the S2 data path is the least certain of these.

11 Performance budget
================================================================================

The targets of the Tonbridge-LSU requirements and the estimate behind each are
listed below for the default build, per cycle, with the fill target taken on a
streaming miss kernel at an L2 latency of 40 cycles. None of them has been
measured yet, and the throughput tests of make test are to measure them.

===========  ==================  ======================================================================
Target       Resource            Estimate
===========  ==================  ======================================================================
load-to-use  load pipe           4 cycles for an aligned DTLB and L1 hit, forwarded or not, by
                                 construction (section 3)
1.9 loads    load pipes, banks   Two pipes with their own tag copies. Each bank reads one row per
                                 cycle, and loads do not share a bank port with the drain. Two loads
                                 conflict only on one bank with different sets, and a single stream
                                 walks the banks in order.
0.95 stores  SQ, SB, drain       SQ to SB at one store per cycle, 8 stores merged per line. The drain
                                 writes up to 8 words per cycle on the write ports, so a line needs
                                 about one write cycle per 8 stores, with no load conflict.
0.3 fills    MSHRs               15 MSHRs, each busy about 47 cycles, give 0.32.
0.3 fills    data array          Per bank and line at most one fill write and one drain write on the
                                 write port, and one victim read and one load read on the read port,
                                 give a ceiling of 0.5.
0.3 fills    WBB                 An entry is held about 4 cycles per dirty victim, so 4 entries carry 1
                                 victim per cycle.
0.3 fills    GNT, RSP            Two GrantData beats and one WbAck per fill give a GNT ceiling of 0.33.
                                 GrantAck and a two-flit WriteBack give an RSP ceiling of 0.33 with
                                 dirty victims and 0.5 with clean ones.
0.3 fills    coherence tag port  A victim read and the read and write of the install per fill, plus one
                                 probe per new SB line, give 0.33 on loads alone and 0.30 on a triad
                                 with one store stream in three.
===========  ==================  ======================================================================

The fill target therefore rests on several ceilings between 0.30 and 0.33, and
the coherence tag port is the closest. Using the row read by the victim
operation for the install merge, with the same-set forwarding that already
exists, would take the install to a single write and raise that ceiling to 0.43
on a triad.
