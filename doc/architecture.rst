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

5.1 Store-set predictor
--------------------------------------------------------------------------------

``tnl_mdp`` names, for each dispatched load, the last store of its store set
that was dispatched before it and whose address is still unknown. The LQ keeps
that SQ tag in the load entry, and the SQ answers a forwarding request of the
load with ``FWD_BLOCK_ADDR`` while the store is in the SQ, older than the load
and without an address. A prediction is only a hint, because the SQ checks all
three conditions itself.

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
Training queue       TRAIN_DEPTH x two 10-bit hashes           80 flops
Clear counter        20 bits                                   flops
===================  ========================================  ===================

5.1.1 Lookup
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

5.1.2 Training
~~~~~~~~~~~~~~

Every ordering violation sends ``mdp_train_i`` with the LQ tag of the load and
the SQ tag of the store. The PC hashes of both are read from the flops and put
into a queue of ``TRAIN_DEPTH`` entries (4 by default). A training that finds
the queue full and not moving is dropped, which costs the prediction but never
correctness. The training engine takes one entry at a time through the cycles
listed below.

======  ==========================================================================
Cycle   Step
======  ==========================================================================
read    Replica 0 reads the row of the load and replica 1 the row of the store.
        Dispatch slots 0 and 1 get no lookup.
merge   The new ID is chosen and merged into the row of the load, and into the
        same row for the store when both share it. The row is written into all
        four replicas and made live. No slot gets a lookup.
write   Taken only when the rows differ. The row of the store is written into all
        four replicas and made live. No slot gets a lookup.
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
it, or no prediction. When a row that is not live is written, the valid bits of
its other entries are cleared, because they hold whatever the RAM held. A
store whose lookup was lost to
the engine is not written into the LFST, so a later load of that set may name
an older store of the set or none.

5.1.3 Release and clearing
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
meets it leaves nothing. Reset clears the live bits, the LFST, the queue and
the counters, so the random contents of the RAM after power-up are never
used.

5.1.4 Ports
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
mdp_pred_o          out  mdp_pred_t [3:0]      prediction for the load of slot k, in cycle d+1
==================  ===  ====================  =================================================

The parameters are ``LQ_ENTRIES``, ``SQ_ENTRIES``, ``CLEAR_INTERVAL`` (from 16)
and ``TRAIN_DEPTH`` (a power of two from 2).

5.2 Uncached accesses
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
start             ``io_req_o.valid`` and ``nonint_o`` (load only) rise in c+1.
                  The request is held until ``io_req_ready_i``.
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
