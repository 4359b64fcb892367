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

A load issued in cycle t passes one stage per cycle and writes back from a
register in t+4, so a dependent op can issue in t+4. The work of each stage is
listed below.

========  ================================================================================
Stage     Work
========  ================================================================================
S0 (t)    Add base and offset, detect an 8-byte crossing, pick the bank from VA[5:3]. A
          replay claimed by the LQ in the cycle before takes the slot instead of a new
          issue.
S1        DTLB lookup and permission check. Read the pipe tag copy at set VA[11:6].
          Request the data bank, which reads all ways at that row. Compare the SQ and SB
          on PA[11:3] and byte mask, which equal the virtual bits.
S2        Tag compare against the DTLB PPN and way select. Confirm SQ and SB matches on
          the PPN and pick the youngest older source per byte. Register the PMP and PMA
          compares. Decide hit, miss or block, and register the wakeup.
S3        Apply the PMP and PMA result, which turns a fault into a cancel and an exception
          completion. Merge bytes with priority SQ, SB, cache. Align, sign- or
          zero-extend, NaN-box. Send a miss to the MSHRs. Drive the wakeup.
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
one before the first snoop is served lifts the wait on the first.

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

5.1 Atomics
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
arm               AMO and passing SC: ``nonint_o`` rises. A kill in this cycle still
                  cancels the op.
send              One atomic request to the SB (RMW, READ or WRITE), held until taken.
read              The old word returns from the SB. An LR starts its hold here.
compute, write    AMO: the new word is computed in one registered step and sent back, and
                  the SB writes it under its lock.
result            Head result to the LQ, held until the pipe-0 slot takes it.
commit            ``nonint_o`` stays high until the commit pointer passes the op.
================  ==========================================================================

The AMO arithmetic works on 64-bit operands. For a .w op both operands are the
sign-extended 32-bit values, which gives the right sum, logic results and both
signed and unsigned order in the low half, and the result is written to both
halves of the word under the op's byte mask. The old word is registered before
the arithmetic, and the new word after it, so the adder and comparator have a
full cycle.

The registers of the reservation and hold are listed below.

===============  ===============================================================
Register         Content
===============  ===============================================================
hold_q           The reservation is valid and the line is held.
lock_q           ``amo_lock_o``: set and way of the held line. Valid while the
                 hold runs and while a held access (passing SC, LR to the held
                 line) is in the SB.
hold_line_q      Line of the hold, compared with ``lock_wait_i`` and line events.
timer_q          Cycles left in the window, loaded with LRSC_WINDOW - 1.
resv_word_q      Word address and size of the reservation.
resv_size_q
waited_q         A snoop found the held line, or the line of the LR in flight,
                 locked.
block_q          An LR may not take block_line_q, because a snoop waited on it
block_line_q     when its hold ended. Cleared by a line event for that line.
===============  ===============================================================

The hold ends when the window runs out, on a kill, on any SC check, and before
an LR to another line. A held access keeps the lock past that point until the
SB reports it done, because it relies on the line staying in M. A kill in the
cycle of the arm step withdraws the held access before it is sent.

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
64-bit add takes about 1.3 ns. They stand until make synth measures them.

==========================================================================================================  ===============
Path                                                                                                        Estimate
==========================================================================================================  ===============
S0 add and bank select                                                                                      1.4 ns
S1 DTLB CAM (48 entries, 27-bit VPN and ASID), PPN mux, RAM address setup                                   1.6 ns
S1 bank read arbitration (loads by age, victim read) to register-file address                               1.0 ns
S2 tag macro clock to output (0.22 ns), 32-bit tag compare, 8:1 way mux of the data word                    1.3 ns
S2 PMP compares (16 TOR entries, 42 bits) and PMA compares, registered, then priority and permission in S3  1.4 ns + 0.9 ns
S2 SQ PPN confirm and per-byte youngest-older select over 48 entries                                        1.6 ns
S3 byte merge from SQ, SB and cache, align and extend                                                       1.2 ns
STA search over 64 LQ entries, then oldest select in the next cycle                                         1.0 ns + 1.0 ns
==========================================================================================================  ===============

The clock-to-output time of fakeregfile_64x64 has not been read from its
Liberty model yet, so the S2 data path is the least certain of these.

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
