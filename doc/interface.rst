================================================================================
Tonbridge-LSU interface specification
================================================================================

1 Overview
================================================================================

``tnl_top`` is the load-store unit and 32 KiB L1 data cache of a 64-bit RISC-V
out-of-order core. It takes up to four memory micro-ops per cycle at dispatch,
executes loads on ``LOAD_PIPES`` load pipes and store addresses on one store
pipe, returns load data with a speculative wakeup one cycle ahead, completes
each op to the ROB with precise exceptions, and keeps the cache coherent with
an L2 home over four valid/ready channels. Translation is Sv39 or Bare with a
48-entry DTLB in front of an external walker. The types named below are
defined in the package ``tnl_pkg``.

1.1 Parameters
--------------------------------------------------------------------------------

Every size is a parameter of ``tnl_top``. The default build and the supported
range of each are listed below.

==================  =======  =========  =======================================================
Parameter           Default  Range      Meaning
==================  =======  =========  =======================================================
LQ_ENTRIES          64       16 to 128  load queue entries, any integer
SQ_ENTRIES          48       12 to 96   store queue entries, any integer
SB_ENTRIES          16       4 to 16    store buffer entries of one 64-byte line
LOAD_PIPES          2        1 to 3     load pipes, and writeback and wakeup ports
MSHR_ENTRIES        16       2 to 32    miss status holding registers
MISS_QUEUE_ENTRIES  8        2 to 16    misses and ownership requests waiting for an MSHR
WBB_ENTRIES         4        2 to 4     write-back buffer lines
DCACHE_WAYS         8        4 to 16    cache ways of 4 KiB, so the cache holds 16 to 64 KiB
DCACHE_SETS         64       64         sets of 64-byte lines
DTLB_ENTRIES        48       16 to 64   fully associative DTLB entries
PTW_WALKS           4        1 to 4     walks outstanding at the walker
ROB_ENTRIES         256      32 to 512  ROB size, which sets the ROB tag range
PMP_ENTRIES         16       0 to 64    PMP entries
PMA_REGIONS         8        1 to 16    PMA regions
LRSC_WINDOW         64       32 to 255  cycles an LR reservation is held         
==================  =======  =========  =======================================================

The default of MISS_QUEUE_ENTRIES is sized from the streaming miss kernel of
the architecture specification (section 11.2). At 0.3 fills per cycle an MSHR
frees about every 3 cycles, and a request that may take it must already wait
in the queue. A load refused for a full queue comes back after its release,
its replay and three pipe stages, about 6 cycles or two frees. An ownership
request waits about 5 cycles for its lookup before it may take an MSHR, and
two pipes and the store buffer can add three requests in one cycle. 4 entries
cover one replay, one lookup and one cycle of arrivals, and 8 cover two. Loads
may hold all entries but two (but one in a queue of 2 or 3), which are kept
for ownership requests.

The proofs use LQ_ENTRIES 4, SQ_ENTRIES 4, LOAD_PIPES 1, MSHR_ENTRIES 2,
DCACHE_SETS 2 and DCACHE_WAYS 2, which is not a shipped build. Elaboration
stops with a fatal error only outside wider limits that admit this
configuration (LQ and SQ from 4, SB from 2, WBB from 1, ways and sets from 2,
DTLB from 4).

Physical addresses have 44 bits and virtual addresses 39. A line is 64 bytes,
a word 8 bytes, and a beat on the L2 data channels 256 bits. Data is
little-endian everywhere, so byte *n* of a word or beat is bits
[8\ *n*\ +7:8\ *n*].

The data array keeps the four banks of the requirements, selected by PA[4:3],
and splits each into two halves by PA[5]. The halves are arbitrated on their
own and are numbered 0 to 7 by PA[5:3], so bank *k* of the requirements is
made of halves *k* and *k*\ +4. In this specification, as in the RTL, a bank
means one such half.

1.2 Conventions
--------------------------------------------------------------------------------

A transfer on a valid/ready pair takes place in a cycle in which both are high
at the rising edge that ends it. Once a sender raises valid, it holds valid and
the payload unchanged until the transfer. Cycle numbers count such edges, so an
op "issued in cycle t" was transferred at the end of cycle t and its result
"in cycle t+4" is visible during the fourth cycle after that.

ROB, LQ and SQ tags are an index with a wrap bit (``rob_tag_t``,
``lq_tag_t``, ``sq_tag_t``). The index runs from 0 to N-1 for a queue of N
entries, N need not be a power of two, and the wrap bit toggles each time the
index returns to 0. Tag *a* is older than tag *b* when their wrap bits are
equal and a.idx < b.idx, or when they differ and a.idx > b.idx
(``rob_older``, ``lq_older``, ``sq_older`` in the package). The field widths
are sized for the largest configuration and unused high index bits are 0.

The tag types are listed below.

=====  =====  =====  ============================================================
Field  Type   Bits   Meaning
=====  =====  =====  ============================================================
wrap   logic  1      toggles on each pass through the queue
idx    logic  9/7/7  index into the ROB, LQ or SQ (rob_tag_t, lq_tag_t, sq_tag_t)
=====  =====  =====  ============================================================

2 Clock and reset
================================================================================

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``, whose deassertion is synchronized to ``clk_i`` by the integrator.
There is a single reset domain. The L2 home, the walker and the core must be
reset together with the block, because reset discards everything the block
holds.

Reset clears all control state: queue pointers and valid bits, MSHRs, the
write-back buffer, the store buffer, the MESI states (to I), PLRU bits, line
locks and the DTLB. The tag and data RAMs are not cleared, which is
invisible at the ports because all lines start in I. Dirty lines and
committed stores still in the store buffer are lost.

While ``rst_ni`` is low every valid and ready output is low, ``lq_free_o`` and
``sq_free_o`` read 0, ``nonint_o`` is low, and the inputs are ignored. The
values of the outputs during reset are listed below.

==============================================================  ============
Output                                                          During reset
==============================================================  ============
lq_free_o, sq_free_o                                            0
issue_load_ready_o, issue_sta_ready_o, issue_std_ready_o        0
wakeup_o, writeback_o, completion_o, flush_request_o (valid)    0
walk_req_valid_o, walk_sfence_valid_o, sfence_ready_o           0
l2_req_valid_o, l2_rsp_valid_o, l2_snp_ready_o, l2_gnt_ready_o  0
bus_error_o.valid, nonint_o                                     0
==============================================================  ============

The first cycle after reset is the cycle in which ``rst_ni`` is high and no
rising edge has yet seen it high. In that cycle the outputs still hold their
reset values. From the next cycle ``lq_free_o`` and ``sq_free_o`` read
LQ_ENTRIES and SQ_ENTRIES, the issue ready outputs may rise, and
``l2_gnt_ready_o`` and ``l2_snp_ready_o`` are high, so a group can be
dispatched in that cycle and its ops issued two cycles later.

3 Ports
================================================================================

3.1 Dispatch
--------------------------------------------------------------------------------

The dispatch signals are listed below.

================  ===  ====================  ================================
Signal            Dir  Type                  Meaning
================  ===  ====================  ================================
dispatch_valid_i  in   logic [3:0]           slot k carries an op
dispatch_uop_i    in   dispatch_uop_t [3:0]  op of slot k
dispatch_lq_o     out  lq_tag_t [3:0]        LQ tag of slot k (combinational)
dispatch_sq_o     out  sq_tag_t [3:0]        SQ tag of slot k (combinational)
lq_free_o         out  logic [7:0]           free LQ entries (registered)
sq_free_o         out  logic [6:0]           free SQ entries (registered)
================  ===  ====================  ================================

The fields of ``dispatch_uop_t`` are listed below.

==========  ==========  ====  ==========================================================
Field       Type        Bits  Meaning
==========  ==========  ====  ==========================================================
uop_type    uop_type_e  3     0 LOAD, 1 STORE, 2 AMO, 3 LR, 4 SC, 5 FENCE
amo_op      amo_op_e    4     0 SWAP, 1 ADD, 2 XOR, 3 AND, 4 OR, 5 MIN, 6 MAX, 7 MINU, 8
                              MAXU
aq          logic       1     acquire (AMO, LR, SC)
rl          logic       1     release (AMO, LR, SC)
fence_pred  logic       4     FENCE predecessor set {I, O, R, W}
fence_succ  logic       4     FENCE successor set {I, O, R, W}
fence_tso   logic       1     FENCE.TSO
rob         rob_tag_t   10    ROB tag
pc          logic       64    program counter
==========  ==========  ====  ==========================================================

Slots are in program order, slot 0 oldest, and valid slots carry increasing
ROB tags. The valid slots need not be contiguous. LOAD, LR and FENCE take an LQ
entry, STORE takes an SQ entry, and AMO and SC take one of each. The core
presents only a group that fits the free counts of that cycle, and the whole
group is accepted in that cycle, so there is no ready. The core does not
dispatch in a cycle in which it asserts ``flush_valid_i`` or ``kill_i``.

``dispatch_lq_o[k]`` gives the LQ tag of slot k when the slot takes an LQ
entry, and otherwise the tag the next LQ entry would take. ``dispatch_sq_o[k]``
gives a store, AMO or SC its own SQ tag. For any other slot it gives the SQ
tail at that slot, so the stores dispatched before the op have older tags and
the later ones do not. The core passes both tags back on issue.

The free counts read 0 during reset and during flush recovery (section 3.4).

3.2 Issue
--------------------------------------------------------------------------------

The issue signals are listed below. The load ports are indexed by pipe, and P
stands for LOAD_PIPES.

==================  ===  ====================  ========================================
Signal              Dir  Type                  Meaning
==================  ===  ====================  ========================================
issue_load_valid_i  in   logic [P-1:0]         load offered on pipe p
issue_load_i        in   issue_load_t [P-1:0]  load payload
issue_load_ready_o  out  logic [P-1:0]         pipe p takes a load (registered)
issue_sta_valid_i   in   logic                 store address offered
issue_sta_i         in   issue_sta_t           store address payload
issue_sta_ready_o   out  logic                 store pipe takes an address (registered)
issue_std_valid_i   in   logic                 store data offered
issue_std_i         in   issue_std_t           store data payload
issue_std_ready_o   out  logic                 store data taken (registered)
==================  ===  ====================  ========================================

The fields of ``issue_load_t`` are listed below.

========  ==========  ====  =========================================================
Field     Type        Bits  Meaning
========  ==========  ====  =========================================================
uop_type  uop_type_e  3     0 LOAD, 2 AMO, 3 LR or 4 SC
lq        lq_tag_t    8     LQ tag from dispatch
sq        sq_tag_t    8     SQ tag from dispatch (the SQ tail for a load)
rob       rob_tag_t   10    ROB tag
dest      logic       8     destination register tag
base      logic       64    base register value
offset    logic       12    signed immediate, address = base + sext(offset)
size      mem_size_e  2     log2 of the size: 0 one byte, 1 two, 2 four, 3 eight
sign      logic       1     sign-extend the result, ignored when fp is set and for
                            AMO, LR and SC
fp        logic       1     floating-point load, NaN-boxed when narrower than 8
                            bytes, ignored for AMO, LR and SC
========  ==========  ====  =========================================================

The fields of ``issue_sta_t`` and ``issue_std_t`` are listed below.

======  ==========  ====  =================================================
Field   Type        Bits  Meaning
======  ==========  ====  =================================================
sq      sq_tag_t    8     SQ tag of the store (both structs)
rob     rob_tag_t   10    ROB tag (issue_sta_t)
base    logic       64    base register value (issue_sta_t)
offset  logic       12    signed immediate (issue_sta_t)
size    mem_size_e  2     log2 of the size (issue_sta_t)
data    logic       64    rs2 value, of which the low size bytes are stored
                          (issue_std_t)
======  ==========  ====  =================================================

An op issues no earlier than two cycles after its dispatch. The ready outputs
are registers and may drop in any cycle, for example when the load queue
replays a load into the pipe or when the second pass of a split load takes the
slot. Address and data of one store can arrive in either order, each once.
Misaligned loads and stores are legal. An access that crosses an 8-byte
boundary is split inside the block into two parts, the part below the boundary
and the part above it. An op killed by a flush may still be offered in the
cycle of that flush, and it is then dropped with no result.

3.3 Results
--------------------------------------------------------------------------------

The result signals are listed below. ``completion_o[LOAD_PIPES]`` carries
stores, and the other completion ports carry loads.

===============  ===  ===================  =======================================
Signal           Dir  Type                 Meaning
===============  ===  ===================  =======================================
wakeup_o         out  wakeup_t [P-1:0]     speculative wakeup of a destination tag
writeback_o      out  writeback_t [P-1:0]  load data or cancel of a wakeup
completion_o     out  completion_t [P:0]   op complete, with or without exception
flush_request_o  out  flush_request_t      ordering violation found
===============  ===  ===================  =======================================

The fields of the result structs are listed below.

===============  ======  ====  ================================================================
Struct           Field   Bits  Meaning
===============  ======  ====  ================================================================
wakeup_t         valid   1     a writeback or cancel of dest follows in the next cycle
wakeup_t         dest    8     destination register tag
writeback_t      valid   1     writeback or cancel present
writeback_t      cancel  1     the wakeup of the previous cycle is withdrawn and data is not
                               valid
writeback_t      dest    8     destination register tag, equal to that of the wakeup
writeback_t      rob     10    ROB tag of the load
writeback_t      data    64    load result, sign- or zero-extended or NaN-boxed
completion_t     valid   1     the op has completed
completion_t     rob     10    ROB tag of the op
completion_t     exc     1     the op raised an exception
completion_t     cause   4     exc_cause_e: 5 load access fault, 7 store access fault, 13 load
                               page fault, 15 store page fault, 4 load and 6 store or AMO
                               address misaligned (LR, SC and AMO only)
completion_t     tval    64    faulting virtual address, meaningful only when exc is high
flush_request_t  valid   1     request present for one cycle
flush_request_t  cause   1     flush_cause_e: 0 ordering violation, 1 load-load order (section 4)
flush_request_t  rob     10    oldest offending load, to be flushed with all younger ops
===============  ======  ====  ================================================================

The timing of load results is listed below for a load issued in cycle t.
Every data writeback follows a wakeup of the same tag on the same port in the
previous cycle, and each wakeup is followed in the next cycle by exactly one
writeback of that tag on that port, with data (cancel low) or with cancel
high. This holds through misses, replays, flushes and kills. A load may return
on any load port, because a replay is given to whichever pipe is free.

=============================  ===========  =======================================
Load                           Wakeup       Writeback
=============================  ===========  =======================================
aligned hit, forwarded or not  t+3          t+4 with data
split hit                      t+4          t+5 with data, at the earliest
miss or wait                   t+3 if sent  t+4 with cancel if woken, then data one
                                            cycle after a later wakeup w (w+1)
exception                      t+3 if sent  t+4 with cancel if woken, no data
=============================  ===========  =======================================

A load completes on ``completion_o[p]`` in the cycle and on the port of its data
writeback, or alone with ``exc`` set. A store completes on
``completion_o[LOAD_PIPES]`` once its address, its data and its ordering search
(section 4) are all done, or at once with an exception, for which its data is
not needed. A store to a page whose D bit is clear completes later, as given in
section 3.6. Each op completes exactly once unless a flush or kill removes it
first. At most one store completes per cycle, and completions come in any
order.

Load data is the accessed bytes, sign- or zero-extended to 64 bits according
to ``sign``. A floating-point load narrower than 8 bytes has all bits above
its data set to 1. A store of size s at address a writes the low s bytes of
``data`` to bytes a to a+s-1.

``tval`` is the virtual address of the first byte of the access. For an access
split at an 8-byte boundary whose fault lies only in the second part, ``tval``
is the virtual address of the first byte of the second part, which is the
first address past the boundary. When both parts fault, the first part is
reported. Within one part a page fault is reported ahead of an access fault.

``flush_request_o`` names the oldest load that read data which a store
resolving its address has since shown to be stale. It is raised no later than
the completion of that store, in the same cycle or earlier, so the load has not
committed. Only a load that has written back its data is named. A younger
load to the same bytes that has not written back yet is cancelled instead (its
wakeup is followed by a writeback with ``cancel`` set) and executes again. The block kills nothing on its own request. The core flushes the
named load and all younger ops (with ``flush_valid_i``) and fetches again, and
it ignores a request that names an op it has already flushed.

Outputs are registers. In the cycle in which a flush or kill is presented,
``writeback_o``, ``completion_o`` and ``flush_request_o`` may still carry an op
that this flush removes, and the core discards them. From the next cycle no
removed op produces a data writeback, a completion or a flush request, and a
wakeup already sent is closed by its cancel.

3.4 ROB control
--------------------------------------------------------------------------------

The ROB control signals are listed below.

=============  ===  =========  ======================================================
Signal         Dir  Type       Meaning
=============  ===  =========  ======================================================
commit_ptr_i   in   rob_tag_t  ROB tag of the oldest uncommitted op
flush_valid_i  in   logic      flush flush_rob_i and all younger ops
flush_rob_i    in   rob_tag_t  oldest op to flush
kill_i         in   logic      kill all uncommitted ops (trap or interrupt)
nonint_o       out  logic      non-interruptible window (sections 3.6, 5.3 and 6.1)
=============  ===  =========  ======================================================

An op is committed once its ROB tag is older than ``commit_ptr_i``. The pointer
moves forward by 0 to 4 ops per cycle, never backwards, and never past an op
that has not completed. Committed stores are never removed by a flush or kill.
A store can merge into an older store-buffer entry of its line, past entries
of other lines, so two stores of one hart to different lines can reach memory
in either order, as RVWMO allows. A FENCE, a release or an I/O store keeps
stores on either side of it in order.

``flush_valid_i`` removes, in that same cycle, each op whose ROB tag is
``flush_rob_i`` or younger. ``kill_i`` removes the same ops as a flush at
``commit_ptr_i``, and also clears the reservation and the hold (section 5.4).
When both are high the kill applies. A flush never names a committed op.

While ``nonint_o`` is high for an op, the core must neither flush that op nor
assert ``kill_i``, except in the first cycle of the window or to take an
exception with which that op has completed. Younger ops can be flushed.

Flush recovery follows each flush and kill. In the two cycles after the cycle
of the flush, ``lq_free_o`` and ``sq_free_o`` read 0, so no dispatch arrives while the queue tails are restored. A flush or
kill inside recovery starts recovery again, so the counts read 0 until two
cycles after the last one. Misses, fills, evictions and the store buffer are
never cancelled by a flush.

3.5 Translation
--------------------------------------------------------------------------------

The translation inputs are listed below. PMP stands for PMP_ENTRIES, or 1
when PMP_ENTRIES is 0, in which case the single entry is ignored.

==========  ===  ========================  =======================================
Signal      Dir  Type                      Meaning
==========  ===  ========================  =======================================
satp_i      in   satp_t                    address translation mode, ASID and root
priv_i      in   priv_e                    effective data privilege: 0 U, 1 S, 3 M
mxr_i       in   logic                     loads may read executable pages
sum_i       in   logic                     S mode may access U pages
pmp_cfg_i   in   pmp_cfg_t [PMP-1:0]       pmpcfg of each entry
pmp_addr_i  in   logic [PMP-1:0][41:0]     pmpaddr of each entry, PA[43:2]
pma_i       in   pma_region_t              PMA regions, lowest index first
                 [PMA_REGIONS-1:0]
==========  ===  ========================  =======================================

The fields of the translation structs are listed below.

============  ========  ====  =============================================
Struct        Field     Bits  Meaning
============  ========  ====  =============================================
satp_t        mode      4     0 Bare, 8 Sv39
satp_t        asid      16    address space ID
satp_t        ppn       44    root page table PPN (used by the walker)
pmp_cfg_t     lock      1     L bit, which also applies the entry to M mode
pmp_cfg_t     reserved  2     ignored
pmp_cfg_t     mode      2     0 OFF, 1 TOR, 2 NA4, 3 NAPOT
pmp_cfg_t     x, w, r   3     permissions (x is not used by data accesses)
pma_region_t  valid     1     region in use
pma_region_t  base      32    PA[43:12] of the region
pma_region_t  mask      32    bits of PA[43:12] that must equal base
pma_region_t  attr      2     pma_attr_e: 0 NONE, 1 MEM (cacheable), 2 IO
============  ========  ====  =============================================

Translation applies when ``satp_i.mode`` is 8 and ``priv_i`` is not M. An Sv39
address whose bits 63 to 39 are not all equal to bit 38 raises a page fault.
In Bare mode, and in M mode, the physical address is the virtual address, and
an address with any of bits 63 to 44 set raises an access fault. Permissions
follow the RISC-V privileged architecture using ``priv_i``, ``mxr_i`` and
``sum_i``. PMP follows the RISC-V privileged architecture, checked on all bytes
of each part. The PMA attribute comes from the valid region of lowest index for
which ((PA[43:12] ^ base) & mask) == 0, and an address that matches no region
is NONE. MEM is cacheable memory and IO is reached through the uncached path
of section 6. NONE raises an access fault. The core changes these inputs only
while no memory op is in flight between dispatch and completion, as for any
serializing CSR write.

The block samples the translation inputs into a register at every clock edge,
so a change takes effect one cycle after it appears at the ports. An op
dispatched in the cycle of the change or later sees the new values, because
its first DTLB lookup comes no earlier than three cycles after its dispatch.

3.6 Walker
--------------------------------------------------------------------------------

The walker signals are listed below.

===================  ===  ==========  ===============================
Signal               Dir  Type        Meaning
===================  ===  ==========  ===============================
walk_req_valid_o     out  logic       walk request
walk_req_ready_i     in   logic       walker takes the request
walk_req_o           out  walk_req_t  request payload
walk_rsp_valid_i     in   logic       walk response, always accepted
walk_rsp_i           in   walk_rsp_t  response payload
walk_sfence_valid_o  out  logic       sfence.vma forwarded, one cycle
walk_sfence_o        out  sfence_t    forwarded sfence.vma
===================  ===  ==========  ===============================

The fields of the walker structs are listed below.

==========  ===================  ====  ===========================================================
Struct      Field                Bits  Meaning
==========  ===================  ====  ===========================================================
walk_req_t  vpn                  27    VA[38:12]
walk_req_t  asid                 16    ASID from satp_i
walk_req_t  access               2     access_e: 0 load, 1 store (store, AMO or SC). The value 2
                                       (ACCESS_AMO) is a lookup type inside the block and is never
                                       sent.
walk_req_t  id                   2     walk ID, one of PTW_WALKS
walk_rsp_t  id                   2     ID of the request answered
walk_rsp_t  ppn                  32    PPN of the leaf PTE
walk_rsp_t  level                2     0 4 KiB, 1 2 MiB, 2 1 GiB
walk_rsp_t  r, w, x, u, g, a, d  7     leaf PTE bits after the walker has updated A and D
walk_rsp_t  page_fault           1     the walk found no valid leaf
walk_rsp_t  access_fault         1     the walk hit a PMP or bus fault
==========  ===================  ====  ===========================================================

At most PTW_WALKS walks are outstanding, with distinct IDs. The walker answers
every accepted request exactly once, in any order, and an ID is used again only
after its response. A miss to a page that already has a walk in flight waits
for that walk. For a 2 MiB or 1 GiB page the physical address takes its low 21
or 30 bits from the virtual address. A misaligned superpage is reported by the
walker as a page fault. A fault response is not kept in the DTLB. Each op that
waited on the walk takes the fault of its own access type: load page fault
(13) or load access fault (5) for a load or LR, store page fault (15) or store
access fault (7) for a store, AMO or SC. An op that looks up the page after the
response walks again.

A change of ``satp_i`` makes every walk that is not answered before the cycle
of the change stale, including a walk that a lookup made before the change
requests after it with the earlier ASID. The response of a stale walk frees its
ID, writes nothing into the DTLB and raises no fault, and each op waiting on it
looks up again and walks anew.

The walker sets A in the PTE on each successful walk, and D as well when the
access is a store. A DTLB entry with A clear is not used, and the access walks
again. A store that misses the DTLB while it is not the oldest uncommitted op
walks with the load access type.

A store-type walk is requested only for the oldest uncommitted op, whose ROB
tag equals ``commit_ptr_i``, and only inside a non-interruptible window of that
op. ``nonint_o`` rises in the cycle before the request is first offered. It
stays high until the cycle in which ``commit_ptr_i`` has moved past the op, and
falls in the next cycle, or falls in the cycle after a kill or flush that
removes the op. A kill or flush in the first cycle of the window removes the
op, and its walk is then requested with the load access type. In any later
cycle of the window the core must neither flush the op nor assert ``kill_i``,
except to take the store page or access fault with which the op completes.
The access type of an offered request never changes. AMO and SC walk with the
store type and open the same window, so an SC that then fails its reservation
check leaves D set.

A store that finds its page with D clear while it is not the oldest uncommitted
op is translated and written to the SQ with its address. It forwards to
younger loads and makes the ordering search of section 4 like any other store,
but its completion is held. Once it is the oldest uncommitted op, the SQ issues
it again through the store-address pipe, whose DTLB lookup then walks with the
store access type. The walker sets D and the store completes, or the store
completes with the store page fault or store access fault that the walk
reports. A store that is the oldest uncommitted op and finds D clear walks with
the store access type at once.

3.7 sfence.vma
--------------------------------------------------------------------------------

The sfence.vma signals are listed below.

==============  ===  ========  ====================================
Signal          Dir  Type      Meaning
==============  ===  ========  ====================================
sfence_valid_i  in   logic     sfence.vma request, held until ready
sfence_i        in   sfence_t  request payload
sfence_ready_o  out  logic     sfence.vma done
==============  ===  ========  ====================================

The fields of ``sfence_t`` are listed below.

===========  =====  ====  ======================================================
Field        Type   Bits  Meaning
===========  =====  ====  ======================================================
vaddr_valid  logic  1     only entries translating vaddr (rs1 not x0)
vaddr        logic  39    virtual address
asid_valid   logic  1     only entries of asid, global entries kept (rs2 not x0)
asid         logic  16    address space ID
===========  =====  ====  ======================================================

The core presents sfence.vma when it is the oldest uncommitted op and holds it
until ``sfence_ready_o``. The block first waits until it is drained (section 9),
then invalidates the matching DTLB entries, marks the walks in flight so that
its response is not written into the DTLB, and completes. In the cycle of the
transfer ``walk_sfence_valid_o`` is high for one cycle with
``walk_sfence_o`` equal to ``sfence_i``. Ops younger than the sfence.vma that
have already translated are not translated again, so the core flushes them.

3.8 L2 channels
--------------------------------------------------------------------------------

The block talks to the L2 home over four valid/ready channels and two
acknowledgment channels that are always accepted. REQ carries requests, RSP
snoop responses and victims, SNP snoops, and GNT data. ACK out carries
GrantAck and ACK in carries the dataless answers, one message per cycle each.
The L2 channel signals are listed below.

==================  ===  ============  =============================================
Signal              Dir  Type          Meaning
==================  ===  ============  =============================================
l2_req_valid_o      out  logic         request channel (REQ)
l2_req_ready_i      in   logic         the home may hold REQ off
l2_req_o            out  l2_req_t      request payload
l2_rsp_valid_o      out  logic         response channel (RSP), one flit per transfer
l2_rsp_ready_i      in   logic         home takes a flit
l2_rsp_o            out  l2_rsp_t      response flit
l2_ack_out_valid_o  out  logic         GrantAck (ACK out), always accepted
l2_ack_out_o        out  l2_ack_out_t  GrantAck payload
l2_snp_valid_i      in   logic         snoop channel (SNP)
l2_snp_ready_o      out  logic         block takes a snoop
l2_snp_i            in   l2_snp_t      snoop payload
l2_gnt_valid_i      in   logic         grant channel (GNT), one beat per transfer
l2_gnt_ready_o      out  logic         high whenever out of reset
l2_gnt_i            in   l2_gnt_t      grant beat
l2_ack_in_valid_i   in   logic         Grant, WbAck or WriteAck (ACK in), always accepted
l2_ack_in_i         in   l2_ack_in_t   acknowledgment payload
==================  ===  ============  =============================================

The messages are listed below. Single-flit messages have ``beat`` 0 and
``last`` 1. A message with data has two flits, beat 0 carrying line bytes 0 to
31 and beat 1, with ``last`` set, carrying bytes 32 to 63.

=======  ===============  ======  ===================================================================
Channel  Message          Flits   Meaning
=======  ===============  ======  ===================================================================
REQ      ReadShared       1       read a line for loads, addr = line, id = MSHR ID
REQ      ReadUnique       1       read a line with ownership for stores
REQ      Upgrade          1       ownership of a line held in S when the request was chosen
REQ      ReadNoSnoop      1       uncached read of up to 8 bytes, id = 63
REQ      WriteNoSnoop     1       uncached write of the bytes in mask, id = 63
RSP      snoop response   1 or 2  snoop_id, line, shared (final state S, else I), has_data and two
                                  flits when the line was M
RSP      WriteBack        2       victim ID, line, data of an M victim
RSP      Evict            1       victim ID, line of a clean (E or S) victim
ACK out  GrantAck         1       MSHR ID of a grant that has been installed
SNP      SnpShared        1       downgrade the line to S, data if M
SNP      SnpInvalidate    1       invalidate the line, data if M
GNT      GrantData        2       MSHR ID, state (S, E or M), error and line data
GNT      ReadData         1       id 63, error and the 8 bytes of the uncached read in data[63:0]
ACK in   Grant            1       the Upgrade of an MSHR ID is done and the line is M
ACK in   WbAck            1       the WriteBack or Evict of a victim ID is complete
ACK in   WriteAck         1       id 63, the uncached write is done, error if the home refused it
=======  ===============  ======  ===================================================================

The fields of the L2 structs are listed below.

============  ================  ====  ===============================================================
Struct        Field             Bits  Meaning
============  ================  ====  ===============================================================
l2_req_t      op                3     l2_req_op_e: 0 ReadShared, 1 ReadUnique, 2 Upgrade, 3
                                      ReadNoSnoop, 4 WriteNoSnoop
l2_req_t      id                6     MSHR ID, or 63 for an uncached access
l2_req_t      addr              44    line address (bits 5 to 0 zero), byte address when uncached
l2_req_t      size, mask, data  74    uncached only: mem_size_e, byte lanes of the 8-byte word and
                                      the bytes in place, 0 on cacheable requests
l2_rsp_t      op                2     l2_rsp_op_e: 0 snoop response, 1 WriteBack, 2 Evict
l2_rsp_t      id                6     victim ID (WriteBack, Evict)
l2_rsp_t      snoop_id          8     snoop_id of the snoop answered (snoop response)
l2_rsp_t      line              38    PA[43:6]
l2_rsp_t      shared            1     final state of a snoop response, S (1) or I (0)
l2_rsp_t      has_data          1     data follows in two flits
l2_rsp_t      beat, last        2     flit number and last flit
l2_rsp_t      data              256   half line of the flit
l2_ack_out_t  id                6     MSHR ID of the grant
l2_snp_t      op                1     l2_snp_op_e: 0 SnpShared, 1 SnpInvalidate
l2_snp_t      snoop_id          8     returned in the response
l2_snp_t      line              38    PA[43:6]
l2_gnt_t      op                1     l2_gnt_op_e: 0 GrantData, 1 ReadData
l2_gnt_t      id                6     MSHR ID, or 63 for ReadData
l2_gnt_t      state             2     mesi_e: 1 S, 2 E, 3 M (GrantData)
l2_gnt_t      error             1     the home refused the request
l2_gnt_t      beat, last        2     beat number and last beat
l2_gnt_t      data              256   half line of the beat, ReadData in bits 63 to 0
l2_ack_in_t   op                2     l2_ack_op_e: 0 Grant, 1 WbAck, 2 WriteAck
l2_ack_in_t   id                6     MSHR ID (Grant), victim ID (WbAck) or 63 (WriteAck)
l2_ack_in_t   error             1     the home refused the write (WriteAck) or the Upgrade (Grant), ignored on WbAck
============  ================  ====  ===============================================================

MSHR IDs run from 0 to MSHR_ENTRIES-1 and victim IDs from 0 to 2 x
MSHR_ENTRIES-1, at most 63. The two spaces are separate, because a victim ID
appears only on WriteBack, Evict and WbAck. A victim ID is taken when the line
leaves the cache and is free again at its WbAck, independent of the MSHR
whose miss evicted the line. The MSHR is free again once its fill is installed
and its GrantAck has been sent.

The block keeps these rules:

* At most one request per line is in flight, and no request is sent for a line
  whose WriteBack or Evict has not yet had its WbAck.
* No request is sent for a line the block holds in E or M, and no ReadShared or
  ReadUnique for a line it holds in S. A line in S is made unique with an
  Upgrade.
* An Upgrade is never turned into another request, also when a snoop has
  invalidated the S copy after the Upgrade was chosen, before it is sent or
  while it is in flight. Grant is accepted only while the S copy is present,
  and GrantData for an Upgrade only once the line is I.
* A store that merges onto a pending ReadShared is handled after the grant.
  After GrantData in S the MSHR sends an Upgrade for the line, and after
  GrantData in E or M it sends none.
* A store-buffer entry that holds stores and whose line is not in M or E asks
  for ownership (ReadUnique, or Upgrade from S) when it is allocated, once more
  as soon as it loses a line it was granted, and again whenever it is the head
  entry without the line and no request for that line is in flight. An entry
  behind the head asks only while at most DCACHE_WAYS - 2 older entries of the
  store buffer are of its set, so the store buffer holds or asks for at most
  DCACHE_WAYS - 1 lines of a set. An entry whose request was refused asks no
  more before the pulse of section 3.9.
* An MSHR ID carries one request per allocation. Where a store merged onto a
  ReadShared, a follow-up request for the same line may follow its GrantAck
  under the same ID: an Upgrade after GrantData in S, or a ReadUnique after
  GrantData with error. The ID is used again only after its GrantAck has been
  sent.
* Each GrantData and Grant, with or without error, is answered with one
  GrantAck on ACK out. For an installed line it is sent in the cycle after the
  tag and state write is accepted by the cache, which follows the victim
  choice of its MSHR. The install never waits for another grant to the block,
  so a GrantAck never waits on another core. Its delay is not bounded in
  cycles, because the install waits for the coherence port, where snoops go
  first, installs next and then the victim choices of granted requests,
  ahead of other probes and victim choices, for a free
  write-back buffer line and victim ID, which WbAcks return, for ways that are
  locked by a drain or an atomic, held for 8 cycles after a fill or reserved by
  another request that has had its grant, for the snoops queued for its line,
  and, in a set whose every way is kept or reserved by requests without their
  grant, for the drain of the store buffer while its head holds its line.
* The probes and victim choices of all MSHRs go one at a time through one
  coherence port, and those of one set about 5 cycles apart, so a request can
  leave before its MSHR has chosen a victim (section 9). A choice takes an
  invalid way first, then a valid way that is not locked, not reserved by
  another request, not held after a fill and not kept. A way is kept while a
  store-buffer entry with at most DCACHE_WAYS - 2 older entries of its set
  holds its line for stores not yet drained, so at most DCACHE_WAYS - 1 ways
  of a set are kept. A request that has had no GrantData beat or Grant
  reserves no way while DCACHE_WAYS - 1 ways of its set are reserved by such
  requests. A request that has had its grant, in a set whose every way is kept
  or reserved by requests without their grant, takes a kept way unless the
  store-buffer head holds its line, and the entry that loses the line asks for
  it again. A choice also waits for a free write-back buffer line and victim
  ID.
* No RSP message for a line is sent before the GrantAck of that line's latest
  grant. The two may leave in the same cycle.
* WriteBack is sent only for a line held in M, and snoop data only by the
  owner of the line (a line in M, or an M victim whose WriteBack has not been
  sent). A snoop response is sent only for a snoop.
* RSP is sent in order, and the flits of one message follow each other with no
  other flit between them. A WriteBack or Evict may leave before or after the
  request of the miss that evicted it.
* Snoops are answered in the order they arrive, each exactly once, from the
  state of the line when the snoop is performed.
* One uncached access is in flight at a time, under id 63, and it is sent on
  REQ ahead of any waiting MSHR request.
* ``l2_gnt_ready_o`` is high in every cycle out of reset. RSP and GNT never
  wait on REQ.

The home must keep these rules:

* Requests to one line are serialized. The home may hold REQ off for any time,
  also while the request at its head waits for a line that is busy.
* A core is never snooped for a line whose grant it has not yet acknowledged
  with GrantAck.
* ACK out is taken in every cycle. Messages from ACK out and RSP that arrive
  in one cycle are taken ACK first. Where its paths can reorder the two, the
  home holds an RSP message for a line whose GrantAck from the same core is
  still on its way.
* ReadShared snoops only the owner, with SnpShared. ReadUnique and Upgrade send
  SnpInvalidate to the owner and to every other core that holds the line. The
  grant is sent after every snoop response of the transaction.
* ReadShared is answered with GrantData in S, or in E or M when no other core
  keeps a copy after the snoops. ReadUnique is answered with GrantData in E or
  M.
* Upgrade is answered with Grant while the home still lists the core as a
  sharer, and with GrantData in E or M when it does not, because a snoop has
  invalidated that copy since. GrantData in S never answers ReadUnique or
  Upgrade.
* RSP is taken in order and is accepted without waiting on REQ. The home may
  take RSP one message at a time, with any delay between messages.
* A WriteBack or Evict is taken while a transaction on its line is open and
  waits for a snoop response from the same core. Memory and directory are
  updated at once and WbAck is sent. The later snoop response, I without data,
  then closes the snoop. An Evict from a core that the home no longer lists is
  also taken and acknowledged.
* Each WriteBack and Evict receives one WbAck carrying its victim ID, including
  one for a line that a snoop has meanwhile taken away.
* ReadNoSnoop is answered with ReadData and WriteNoSnoop with WriteAck, both
  under id 63.
* The beats of a GrantData come in order, beat 0 first. Beats of different
  grants and ReadData may come between them. ACK in carries at most one
  message per cycle.

GNT, ACK in and SNP are not ordered with each other. A WbAck can arrive before
a snoop that the home sent earlier, and the block may then already have sent a
new request for the line. The snoop is answered from the present state of the
line, which is I. A Grant or WbAck may also arrive before or after GrantData
beats of other requests.

A snoop is answered on RSP within 128 cycles in which ``l2_rsp_ready_i`` is
high, counted from the first cycle in which the snoop is offered at the head
of SNP. The wait covers the short hold after a fill (section 4) and a line
locked by the store-buffer drain or an AMO. A line held after an LR can take
longer (section 5.5).

3.9 Bus error
--------------------------------------------------------------------------------

The bus error output is listed below.

===========  ===  ===========  ====================================================
Signal       Dir  Type         Meaning
===========  ===  ===========  ====================================================
bus_error_o  out  bus_error_t  valid for one cycle, addr = the line address (bits 5
                               to 0 zero) or the byte address of a WriteNoSnoop
===========  ===  ===========  ====================================================

Each refused ownership grant (GrantData or Grant with ``error`` set) of a
store-buffer request, the request of an AMO or LR included, gives exactly one
``bus_error_o`` pulse, with the line address. Each WriteAck with ``error`` set
gives one pulse with the address of its WriteNoSnoop, and its I/O store is
dropped. The error is imprecise, because the stores it concerns have already
committed.

The pulse of a refused ownership grant drops every store of its line that the
store buffer holds in the pulse cycle, in every entry of the line, closed or
open, at the head or not. A refusal whose line has no store in the store buffer
in the pulse cycle still gives its pulse, which drops nothing. A store of the
line that commits in the pulse cycle or later enters a new entry, which asks
for the line again, and is written.

Requests for the line still in flight in the pulse cycle (in the MSHR intake,
in the miss queue or merged into an MSHR) write none of the dropped stores and
give no second pulse for the same refusal. A later grant of such a request is
taken without a write, and a later refusal of it is a refusal of its own, with
its own pulse under the same rule.

A load dispatched in the pulse cycle or later never returns a byte of a dropped
store. A load dispatched before it may still return the bytes of a dropped
store that is the youngest older store to them.

4 Requests that meet
================================================================================

The outcome where two requests meet on one address or one resource is listed
below. Where the order is free, the outcome says so, and the testbench must
accept either order.

=================================================  ======================================================================
Case                                               Outcome
=================================================  ======================================================================
Load and store to one byte                         Each byte of a committed load is the byte of the youngest store older
                                                   than the load in program order, or the byte in memory when there is
                                                   none. This holds whatever the issue order and whatever the arrival
                                                   order of store address and data. Bytes of one load may come from
                                                   different stores, the store buffer and the cache. A load that cannot
                                                   yet be given the right bytes waits or is replayed, with a cancel if it
                                                   was woken.
Store address after a younger load executed        A flush request names the load when the store overlaps it in at least
                                                   one byte, the load has written back its data, and either the load took
                                                   any byte from the store buffer or the cache, or the store is younger
                                                   than the oldest store the load forwarded from. The request may
                                                   therefore name a load whose bytes were right. It is raised no later
                                                   than the store completion, and of several such loads the oldest is
                                                   named. An overlapping load that has not written back is cancelled and
                                                   executes again. No other case raises a request.
Store address and store data                       The order is free. The store completes when both, and its ordering
                                                   search, are done.
Two stores to one byte                             Memory and later loads see the younger store. Committed stores drain
                                                   in program order.
Two loads to one data bank                         Loads to the same bank and the same set share one read. Loads to the
                                                   same bank and different sets conflict, and the older is served and the
                                                   younger is replayed, without a wakeup, and returns later.
Load miss in the last cycle of its fill            A load that misses in the cycle in which the fill of its line
                                                   completes replays at once, without waiting on that MSHR, and then hits
                                                   or misses again.
Store-buffer drain and loads                       Loads use the read port of a bank and the drain its write port, so
                                                   loads never refuse the drain and no load replays because of it. A
                                                   drain word is refused only by a fill beat to its bank, by a coherence
                                                   operation on its set (from the cycle in which a snoop of the set
                                                   enters the coherence pipe) and by an AMO write. The
                                                   head entry counts the cycles in which it held its line and was refused
                                                   at least one bank it still needs, and the count is cleared only when
                                                   the entry leaves. At 8 the drain becomes urgent, and it is also urgent
                                                   in every cycle in which a snoop waits on its lock. Where the drain
                                                   shares a port with loads, an urgent drain takes it from the load in
                                                   S1, which replays as a bank conflict. The present array has no such
                                                   shared port.
Snoop and a line locked by the store-buffer drain  The line is locked from the first granted word of the head entry to
                                                   its last. A snoop to the locked line waits, and its response carries
                                                   the new data. The lock drops with the last word and is not carried
                                                   over to the next head entry, even one for the same line, so a waiting
                                                   snoop is performed before the next entry writes. A snoop or victim
                                                   capture that takes the line in a cycle in which it is not yet locked
                                                   is performed first, the drain is refused in every bank in that cycle,
                                                   and the head entry requests the line again (section 3.8). The snoop is
                                                   answered within the bound of section 3.8.
Snoop just after a fill                            The snoop is held for a few cycles so that the loads woken by the fill
                                                   can hit, within the bound of section 3.8.
Snoop and fill of one line                         The home does not snoop a line before its GrantAck, so a snoop that
                                                   finds a request for its line still in flight was ordered before that
                                                   grant. It is answered from the present state without waiting for the
                                                   grant, and without a copy it is answered I without data. A copy in S
                                                   with an Upgrade pending is invalidated by SnpInvalidate, the Upgrade
                                                   then receives GrantData, and the line is installed from that data. A
                                                   snoop and a grant for one line meet only when the home breaks the
                                                   GrantAck rule, and a snoop and a grant beat of that line in the same
                                                   cycle are then handled snoop first.
Snoop and WriteBack or Evict                       A snoop, SnpShared or SnpInvalidate, to an M victim whose WriteBack
                                                   has not been sent is answered I with the data, and the WriteBack is
                                                   replaced by an Evict. The Evict is still sent and acknowledged, and
                                                   the MSHR waits for its WbAck. A snoop to a clean victim whose Evict
                                                   has not been sent is answered I without data, and the Evict is still
                                                   sent. After a WriteBack or Evict has been sent, a snoop is answered I
                                                   without data.
Fill and the flush of its only waiter              The fill completes, the line is installed in the granted state and
                                                   GrantAck is sent. The flushed load writes back no data and does not
                                                   complete. A wakeup it had already sent is closed by a cancel.
Misses with every MSHR busy                        A load miss or ownership request that finds no MSHR it may take waits
                                                   in the miss queue of the MSHR unit, and a later miss to the same line
                                                   joins it. In every cycle that is not a flush cycle the oldest waiting
                                                   ownership request is chosen when an MSHR is free, or else the oldest
                                                   waiting load miss when two are free. The chosen one takes its MSHR
                                                   in the next cycle unless that is a flush cycle, and its request
                                                   leaves in the cycle after. Every ownership request waits in the
                                                   queue until a lookup of the coherence tag copy has answered, and
                                                   takes its MSHR only then. Loads leave two queue entries to
                                                   ownership requests (section 1.1). A
                                                   load refused for a full queue replays when an MSHR or a queue entry
                                                   frees. With the queue full an ownership request takes a free MSHR
                                                   directly.
Flush of a load waiting for an MSHR                A queue entry whose oldest load is flushed leaves the queue in the
                                                   flush cycle and sends nothing, and an entry that also holds ownership
                                                   requests keeps them. The flushed loads are never woken.
Snoop to a line waiting for an MSHR                A line in the miss queue has no state, way or lock in the block for
                                                   it, so the snoop is answered from the cache as for any line. An
                                                   ownership request whose line a snoop or eviction takes while it waits
                                                   looks the line up again when it takes its MSHR, and waits for the
                                                   WbAck of an eviction as in section 3.8.
Dispatch into a partly full queue                  A group that fits the free counts is accepted whole, and its tags are
                                                   returned in the same cycle.
Flush during recovery                              The free counts read 0 during recovery, so there is no dispatch.
Second flush in recovery                           Recovery starts again from the second flush, and the counts read 0
                                                   until two cycles after it. Each flush removes its own ops, so the
                                                   union of both is removed.
Flush and kill in one cycle                        The kill applies.
Snoop or eviction between two loads of one line    An invalidation or eviction marks every load of the line that has an
                                                   address in the LQ, and the loads in S2 and S3 in that cycle. A
                                                   downgrade marks nothing. Each load pass in S2, and each AMO or LR
                                                   whose result is taken at the ROB head, looks for younger loads of its
                                                   line that have completed and are marked, and the oldest one is named
                                                   in a flush request with cause 1. The request comes two cycles after
                                                   that S2 pass, which for a hit is the cycle of the older load's
                                                   completion and for a miss precedes it. A
                                                   mark set in the cycle of the search is not seen by it. A split load
                                                   counts both of its lines, and the request may name a load whose value
                                                   was right.
Ordering and load-load flush requests              The request with the older ROB index is sent. The other is kept and
                                                   sent in a later cycle unless a flush removes it first. On equal ROB
                                                   indices the kept request goes first, then the ordering flush. When a
                                                   kept request and two new ones meet, only the older of the two that
                                                   lose is kept, because both are younger than the one sent. A request
                                                   may name an op that a flush in the same cycle removes.
sfence.vma with walks in flight                    sfence.vma may complete before those walks answer. Their responses are
                                                   taken and not written into the DTLB, and ops waiting on them walk
                                                   again.
=================================================  ======================================================================

5 Atomics and barriers
================================================================================

AMO, LR, SC and FENCE execute at the ROB head, one at a time, once every older
op has committed. Each takes an LQ entry, and AMO and SC also take an SQ
entry, which is released at commit without a store-buffer write. The op
completes through the writeback port of pipe 0 like a load, with a wakeup, a
writeback when a register is written, and a completion. An AMO, LR or SC that
is misaligned or takes a page or access fault in its pass through the load
pipe is not executed. It completes alone with its exception on the
completion port of the pipe that took it (section 3.3). An I/O load shown at
the head is handled by the uncached path, not here. The ops and what the core
sees are listed below.

========  ====================================  ====================================  ==========================
Op        Waits at the head for                 Memory                                Result
========  ====================================  ====================================  ==========================
AMO       drained, then its address pass        line taken in M or E and locked,      old value, sign-extended
                                                word read, new word written, lock     from 32 bits for .w
                                                released
LR        drained                               line taken in M or E, word read,      loaded value,
                                                line held for LRSC_WINDOW cycles      sign-extended for .w
SC        drained, then its address pass        word written under the held line      0 on success, 1 on
                                                when the reservation check passes     failure
FENCE     drained, when pred has W or O         none                                  completion, no writeback
========  ====================================  ====================================  ==========================

"Drained" is the condition of section 9. The address pass sends the AMO's or
SC's address through the store-address pipe, which writes it into the SQ entry
and searches the LQ exactly as for a store. A younger load that read the
addressed bytes before the pass is named in a flush request, and a younger
load that reaches them afterwards waits until the AMO or SC has left the SQ.
The nine AMO operations of RV64A are supported at both widths. A .w operation
works on the addressed 32-bit half of the word, signed (MIN, MAX) or unsigned
(MINU, MAXU) as RV64A defines, and leaves the other half unchanged.

5.1 Reservation and hold
--------------------------------------------------------------------------------

The reservation granule is the aligned 8-byte word. An LR sets the reservation
to its word and size and holds the line of that word. The hold starts in the
cycle after the word has been read and lasts LRSC_WINDOW cycles, and the
reservation is valid exactly while the hold runs. A snoop to a held line waits
until the hold ends. An SC passes when, in the cycle of its reservation check,
the reservation is valid and names the same word and the same size. The check
is made once the SC's address pass has finished and its data has arrived. A
passing SC writes its word while the line stays held, and the hold then ends.
Every SC ends the reservation, whether it passes or not.

The rules that bound a hold are listed below.

=====================================================  ==================================================================
Case                                                   Outcome
=====================================================  ==================================================================
LR while a hold on the same line runs                  The word is read under the running hold. The window is not
                                                       restarted, and the reservation moves to the new word and size.
LR while a hold on another line runs                   The running hold ends, and its line is released, in the cycle
                                                       after the LR has drained, before the new LR takes its line. A
                                                       later kill or flush of the LR does not restore it.
Hold ends while a snoop waited on the held line        No LR takes that line again until the snoop has been performed
                                                       (the block sees a line event for the line). Only the most recent
                                                       such line is remembered.
SC passes near the end of the window                   The line stays held until the SC's word is written, 4 cycles
                                                       past the check plus one per write refusal (section 5.5).
LR to the held line near the end of the window         The line stays held until the LR's word is read, at most 5
                                                       cycles past the last cycle of the window plus one per read
                                                       refusal (section 5.5).
AMO while a hold runs                                  The hold and the reservation are unchanged.
Store of this hart to the held line                    Drains normally. The reservation is unchanged.
=====================================================  ==================================================================

5.2 Ordering
--------------------------------------------------------------------------------

The ordering bits are honored as listed below.

===========================  ====================================================================
Bit                          Mechanism
===========================  ====================================================================
rl of an AMO, LR or SC       The op waits until drained, so every older store is in memory
                             before its access.
aq of an AMO, LR or SC       The op is a barrier from dispatch until its result is taken. No
                             younger load completes before that.
FENCE pred W or O            The FENCE completes only once drained.
FENCE pred R or I            Met by execution at the head, since every older load has completed.
FENCE succ R or I            The FENCE is a barrier for younger loads until it completes.
FENCE succ W or O            Nothing, because stores leave the SQ only after commit.
FENCE.TSO                    Treated as FENCE RW,RW.
===========================  ====================================================================

An AMO, LR or SC is performed by the memory at one point, which lies after
every older store has reached memory and before any younger store leaves the
block, so AMOs and LR/SC are ordered with all stores of the hart whatever
their bits. An AMO and a passing SC are atomic: the line stays locked from the
read of the old word to the write of the new one, and no snoop is performed in
between.

5.3 Non-interruptible window
--------------------------------------------------------------------------------

``nonint_o`` rises in the cycle after an AMO's old word has been read with
its line owned and locked, and in the cycle after an SC has passed its
reservation check. In both cases the line stays locked until the op's write,
so the op is performed, for every other hart, in the cycle in which
``nonint_o`` rises. The AMO result is the word as it was in that cycle, and
the word it writes is computed from that value. The flag stays high until the
cycle in which ``commit_ptr_i`` has moved past the op, and falls in the next
cycle. A kill in the first cycle of the window cancels the op with no memory
effect. The core must not kill, interrupt or flush the op in any later cycle
of the window. No flush request of the block names such an op. LR and FENCE
do not raise the flag, and neither does an SC that fails or an op that takes
an exception. The same output is raised by the uncached path for its own
accesses, and by the DTLB for a store-type walk (section 3.6). An AMO or SC
that walks with the store type at the ROB head is therefore non-interruptible
from the cycle before its walk until the cycle after its commit, and
``nonint_o`` then shows no rise when the op is performed, which still happens
when its old word is read or its reservation check passes.

An AMO can be killed, or flushed, at any time before its window opens and in
its first cycle, unless a store-type walk has already made it non-interruptible
(section 3.6). If its read has already been requested, the read still completes
and the old word is written back unchanged under the same lock. The line is
then left in M with its bytes unchanged, and no result is sent.

5.4 Requests that meet
--------------------------------------------------------------------------------

The outcome of each case where an atomic op meets another request is listed
below.

=====================================================  ==================================================================
Case                                                   Outcome
=====================================================  ==================================================================
Snoop to the held line during a hold                   Waits until the hold ends, and is then performed, so the line is
                                                       lost and the reservation with it.
Snoop to the line of an AMO                            Performed before the AMO's read or after its write, never in
                                                       between.
SC without a preceding LR                              Fails with result 1 and no store.
SC to another word, or with another size, than the LR  Fails with result 1 and no store. The reservation ends.
SC after the window                                    Fails with result 1 and no store.
Two SCs after one LR                                   The second fails.
Trap or interrupt kill during an AMO, LR, SC or FENCE  The op is removed (within the window of section 5.3 only in its
                                                       first cycle). The reservation is cleared and the held line is
                                                       released in the next cycle. When an LR to the held line has
                                                       its read in flight, the line is released in the cycle after
                                                       that read returns.
Kill while an LR's read is in flight                   The read finishes, no hold is started, and the LR produces no
                                                       result.
Kill while the LR's result waits for the pipe slot     No result is sent. The hold started by the read is released.
Flush of younger ops                                   No effect on the head op, the reservation or the hold.
Flush naming the head op                               The op is removed with no memory effect on data. What it has
                                                       already done to the reservation stays done, and nothing else
                                                       changes. An SC that has made its check has used up the
                                                       reservation. An LR to another line that has drained has ended
                                                       the running hold. An LR whose read is in flight starts no hold,
                                                       and one whose word has been read keeps the hold that the read
                                                       started. In every other case the reservation and the hold are
                                                       unchanged.
Younger load to the bytes of an AMO or SC              Named in a flush request if it executed before the address pass,
                                                       otherwise it waits until the AMO or SC has left the SQ.
Reset                                                  Clears the reservation and the hold.
=====================================================  ==================================================================

5.5 Bounds
--------------------------------------------------------------------------------

A snoop waits on a line lock for the bounded times listed below.

=====================================  ==============================================================
Lock                                   Longest wait of a snoop, in cycles
=====================================  ==============================================================
Store-buffer entry (store)             9, one entry's drain (8 cycles without progress and the cycle it
                                       leaves, as the pipeline model of section 10 checks). The next
                                       entry of the same line does not drain until the snoop has been
                                       performed.
AMO                                    read latency of the data array + 5, plus one cycle per write
                                       refusal by a fill beat or a coherence operation on the set
LR hold                                LRSC_WINDOW, plus 5 and the read refusals when an LR to the held
                                       line drains in its last cycle, or plus 4 and the write refusals
                                       when an SC passes in it
=====================================  ==============================================================

The LR hold can exceed the snoop bound of section 3.8, which does not count
it. A snoop to a held line is answered within that bound plus LRSC_WINDOW + 5
cycles and the refusals of the LR or SC that ends the hold. The 5 cycles of an
LR to the held line are the request to the store buffer, the read grant, the
2-cycle read of the data array and the cycle in which the store-buffer lock
drops.

A constrained LR/SC loop succeeds on its first attempt after its LR has taken
the line when its SC reaches the reservation check within LRSC_WINDOW cycles
of the start of the hold. The block's own part of that path is about 16 cycles
with the pipes free: 6 from the read to the LR's completion, and 10 from the
SC reaching the head to its check (drain test, address pass through the
store-address pipe and the LQ search). The remaining LRSC_WINDOW - 16 cycles
(48 at the default of 64) are left for the core to commit the LR and bring the
loop body and the SC to the head. Under contention by H harts on one line, a
hart whose hold ended while a snoop waited cannot take the line again before
that snoop has been performed, and every hold ends within LRSC_WINDOW + 5
cycles when no access is refused. With a home that serves the requests for one
line in arrival order, an LR therefore takes the line within
(H - 1) x (LRSC_WINDOW + 5 + T) cycles
of its ReadUnique reaching the home, where T is the time the home needs to
move the line between two harts. Its loop then succeeds as above. These
figures are derived from the design. The unit testbench of two harts, with a
model home that retries a waiting snoop 4 to 16 cycles later and grants a
moved line 3 to 6 cycles after the move, runs 400 constrained loops per hart.
With seeds 1 to 4 at LRSC_WINDOW 32 and seed 1 at 255, every loop passed on
its first attempt, and the longest took 81 cycles from its LR reaching the
head to its SC's result. No top-level run has measured the bound.

6 Uncached and I/O accesses
================================================================================

An access whose PMA attribute is IO is uncached. It never allocates a line,
never forwards to or from another access, and reaches the L2 exactly once as
a ReadNoSnoop or WriteNoSnoop. Loads execute non-speculatively at the ROB
head, and stores are written from the store buffer after they commit. A
misaligned I/O access, and any AMO, LR or SC to an I/O region, completes with
an access fault and sends nothing. A physical address is either cacheable or
I/O, so a cacheable and an uncached access never meet on one address.

6.1 Loads
--------------------------------------------------------------------------------

An I/O load is issued like any other load. Its first pass sends a wakeup that
is followed by a cancel, and the load then waits. Once it is the oldest
uncommitted op (``commit_ptr_i`` equals its ROB tag), the block is drained
(section 9) and no other uncached access is outstanding, the block sends
one ReadNoSnoop for it. The load is never replayed after that. When the ReadData
arrives the load writes back on a load port and completes, following the
wakeup and writeback timing of section 3.3. The data is aligned, sign- or
zero-extended, and NaN-boxed for a floating-point load narrower than 8 bytes,
as for a cacheable load. A ReadData with its error bit set completes the load
with a load access fault (cause 5, tval the virtual address of the load) and
no writeback.

The load is non-interruptible from the cycle before it is handed to the L2
request path. ``nonint_o`` rises in that cycle, and the ReadNoSnoop is offered
on REQ three cycles later at the earliest. The flag stays high until the cycle
in which ``commit_ptr_i`` has moved past the load, and falls in the next cycle,
or falls in the cycle after a kill or flush that removes the load. A kill or
flush of the load in the first cycle of the window cancels it, so nothing is
sent and ``nonint_o`` falls in the next cycle. In any later cycle of the window
the core must neither flush the load nor assert ``kill_i``, except to take the
access fault of this load itself. The read is not cancelled if the core does so
anyway. Its ReadData is dropped, and a load fetched again at that address is
sent as a second ReadNoSnoop after that ReadData has arrived.

6.2 Stores
--------------------------------------------------------------------------------

An I/O store executes and completes like any store. After it commits it moves
into a store buffer entry of its own, which no other store merges into.
Entries leave the store buffer in order, so the I/O store is sent as a
WriteNoSnoop once every older store has been written, and no younger store is
written to the cache or sent before its WriteAck arrives. A WriteAck with its
error bit set pulses ``bus_error_o`` with the address of the write, and the
store is lost, because it has already committed. A flush or kill never removes
an I/O store that has committed.

6.3 L2 messages
--------------------------------------------------------------------------------

The uncached messages are listed below. At most one of them is outstanding at
any time, and the next one is sent only after the ReadData or WriteAck of the
previous one.

============  =======  =====================================================================
Message       Channel  Fields
============  =======  =====================================================================
ReadNoSnoop   REQ      op 3, id reserved for uncached accesses, addr = physical address of
                       the first byte, size, mask = the bytes read within the 8-byte word,
                       data 0
WriteNoSnoop  REQ      op 4, id as above, addr = physical address of the first byte, size,
                       mask = the bytes written within the 8-byte word, data = 64 bits with
                       the bytes in place
ReadData      GNT      id of the ReadNoSnoop, data bytes in place in bits [63:0], error
WriteAck      ACK in   id of the WriteNoSnoop, error
============  =======  =====================================================================

The home answers each uncached request exactly once, after any delay, and may
set the error bit in the answer. The answer of an uncached request is not
ordered with the cacheable messages on GNT, ACK in or SNP.

6.4 Order
--------------------------------------------------------------------------------

Uncached accesses reach the L2 in program order, one at a time. Their order
with cacheable accesses, as seen by other harts and devices, is listed below.
A FENCE orders what the table leaves free. It completes at the ROB head, so
every older I/O load has its ReadData by then. A FENCE whose predecessor set
holds O or W also waits until the block is drained, so every older I/O store
has its WriteAck, and one whose successor set holds R or I holds younger loads
until it completes.

==========================  ==========================  ==============================================
Earlier in program order    Later in program order      Outcome
==========================  ==========================  ==============================================
any load                    I/O load or I/O store       ordered, the later access is sent after the
                                                        load has completed
cacheable store             I/O load                    ordered, the load is sent after the store is
                                                        written into the cache
I/O store                   I/O load                    ordered, the load is sent after the WriteAck
any store                   I/O store                   ordered, stores leave the store buffer in
                                                        program order
I/O load or I/O store       I/O load or I/O store       ordered, one access at a time
I/O load                    cacheable store             ordered, the store is written after the load
                                                        commits
I/O store                   cacheable store             ordered, the store buffer drains in order
I/O load or I/O store       cacheable load              free, the load may read before the I/O access
                                                        is sent
==========================  ==========================  ==============================================

6.5 Flush, kill and reset
--------------------------------------------------------------------------------

An I/O load removed by a flush or kill before its ReadNoSnoop was sent sends
nothing. Once the ReadNoSnoop has been sent, the rules for a sent load apply
(section 6.1). Reset forgets an uncached access in flight and any I/O store
still in the store buffer. The L2 is reset together with the block, so no
ReadData or WriteAck may arrive for an access sent before the reset.

7 Errors
================================================================================

The outcome of each error is listed below. A precise error completes the op
with ``exc`` set, ``cause`` and ``tval`` as in section 3.3, and no data.

========================================================  ======================================================================
Case                                                      Outcome
========================================================  ======================================================================
PTE permission denied                                     load or store page fault
Sv39 address not sign-extended from bit 38                load or store page fault
Walker page_fault                                         load or store page fault
Walker access_fault                                       load or store access fault
PMP denial                                                load or store access fault
PMA NONE, or Bare address above bit 43                    load or store access fault
PMA IO                                                    access fault for a misaligned access, and for any AMO, LR or SC
GrantData with error for a load miss                      the line is not installed, GrantAck is sent, and the loads waiting on
                                                          it complete with a load access fault. A load of the line dispatched
                                                          after the GrantData and before its GrantAck may wait on it too
GrantData or Grant with error for store-buffer ownership  GrantAck is sent, bus_error_o pulses once, and the pulse drops every
                                                          store of the line in the store buffer (section 3.9)
GrantData or Grant with error for an AMO or LR            GrantAck is sent, bus_error_o pulses as in section 3.9, the line is
                                                          not written, and the op completes with a store access fault (AMO)
                                                          or a load access fault (LR), tval the virtual address
WbAck with error                                          ignored, because the data has already been sent
SnpShared to a line held in S                             not sent by a home that keeps the rules of section 3.8. The block
                                                          answers S without data.
Unexpected GNT message                                    GrantData or Grant for an id with no request sent, Grant for a request
                                                          other than an Upgrade or after its S copy is gone, GrantData for an
                                                          Upgrade while the S copy is present, WbAck for an id with no WriteBack
                                                          or Evict sent, and any ReadData or WriteAck. The behaviour is not
                                                          defined, and assertions in the block flag the id and type cases.
========================================================  ======================================================================

8 Registers
================================================================================

The block has no register that software can read or write. Its configuration
arrives on the translation inputs of section 3.5, which mirror CSRs held in the
core.

9 Drained
================================================================================

The block is drained when the store buffer is empty and no committed store is
left in the store queue. A store counts as committed from the cycle in which
``commit_ptr_i`` passes it, so the condition is exact in that cycle.
sfence.vma waits for this before it completes, and FENCE (predecessor W or O),
AMO, LR, SC and I/O loads wait for it before they execute at the ROB head.

Committed stores to lines that are not in the cache overlap their misses. Each
new store-buffer entry asks for its line as soon as it is allocated and at
most DCACHE_WAYS - 2 older entries are of its set (section 3.8), and the MSHRs
take one such request every 2 cycles. Loads leave one MSHR to the store
buffer and the store buffer may take every free MSHR, so with no load miss in
flight up to the smaller of SB_ENTRIES and MSHR_ENTRIES requests (16 in the
default build) are outstanding together. The victim choices of one set are
made one at a time, so requests for lines of one set leave 5 cycles apart once
the 5 early-grant slots are taken. The drain time of N committed stores to N
different lines that are not in the cache, with no other traffic, is listed
below. It runs from the cycle in which the first store commits to the cycle in
which a FENCE with predecessor W placed after them completes. L is the longest
L2 latency from REQ to the first GrantData beat among the N requests, and N is
at most the smaller of SB_ENTRIES and MSHR_ENTRIES.

==========================================  ==========================================
Lines                                       Drain time, in cycles
==========================================  ==========================================
in N different sets                         at most L + 2 x N + 40
all in one set, N up to DCACHE_WAYS - 1     at most L + 5 x N + 40
all in one set, larger N                    at most A x L + 5 x N + 40, with
                                            A = ceil(N / (DCACHE_WAYS - 1))
==========================================  ==========================================

Each further DCACHE_WAYS - 1 lines of one set ask only as older entries of the
set drain, one more round trip each. The bounds are derived from the design,
with the 40 cycles covering the first request, the last grant, install and
drain, and the FENCE. ``make test`` measures them in the top_sb_parallel run
for N different sets and in the top_sb_one_set runs for one set. Those runs
hold the drain of up to DCACHE_WAYS + 4 lines of one set to a target of
L + 5 x N + 40 cycles, which the design misses from DCACHE_WAYS lines on.

10 Protocol model results
================================================================================

The L1-L2 messages and the load and store-buffer pipeline are each checked by
a Murphi model with rumur (model/tnl_msg.m and model/tnl_pipe.m). ``make
model`` generates, compiles (``-O2 -mcx16``) and runs both, outside CI. It
fails when rumur is missing, when a model reports an error, when a liveness
property fails or when a cover is not hit. The rules that the models settle
are stated in sections 3.8 and 4.

The two models and the result of the last run (rumur 2025.02.02, 8 threads)
are listed below. The pipeline model was not changed by the split of the
acknowledgment channels. ``make model`` took 64 s for both models, generation
and compilation included.

========  ==================================================  ==================================================
Item      tnl_msg                                             tnl_pipe
========  ==================================================  ==================================================
Models    L1-L2 MESI messages on REQ, RSP, SNP, GNT, ACK out  Load pipe S1 to S3, LQ replay on invalidation,
          and ACK in between the caches and a home with a     store-buffer drain with its lock and refusal
          directory. ACK out and ACK in are not ordered with  count, and the snoop queue head, with one rule per
          RSP and GNT. GrantAck is owed from the install      clock cycle. The home is a free environment that
          until a separate step sends it. WriteBack and       snoops, evicts, grants and writes from another
          Evict carry a victim ID that WbAck returns. A       hart.
          message that a state does not expect is an error.
Size      3 caches, 1 line, 2 data values, RSP depth 3, 2     2 loads, 2 SB entries, 2 banks, line X for stores
          victim IDs per cache                                and line Y for loads
States    120,836 (564,594 rules fired)                       166,032 (1,422,144 rules fired)
Run time  14 s checking                                       24 s checking
Result    no error, 10 of 10 covers hit, liveness holds       no error, 7 of 7 covers hit, liveness holds
Checks    One writer at a time. Every S, E or M copy and      A drain writes only a line held in M or E at the
          every GrantData in flight holds the last write.     start and end of its cycle. Stores leave the SB in
          Memory is current when the home lists no owner. A   order. Two loads to one address keep CoRR. The
          victim is I and its address is held, with no        lock is held only while the head drains a line it
          request sent, until the WbAck of its ID. Victim     holds. A snoop to the SB line waits at most one
          IDs in use match the victims held. No RSP message   cycle on the lock (a limit of 0 fails). A head
          for a line is sent while its GrantAck is owed. A    that holds its line leaves within 9 cycles, 8
          snoop and a grant or an owed or travelling          without progress and the cycle it leaves (a limit
          GrantAck for one line never meet at one cache.      of 7 fails). The SB drains, snoops complete and
          Unexpected-message errors on both sides,            loads retire.
          channel-overflow assertions, deadlock, and that
          every MSHR and victim slot can become idle again.
Covers    A snoop finds an unsent WriteBack, a snoop finds a  A younger marked load is flushed, a load reading
          sent WriteBack, a snoop takes the S copy of a       in S2 is marked, a miss meets its fill, an urgent
          pending Upgrade, an Upgrade takes GrantData, a      drain bumps a load, a snoop waits on the drain
          WriteBack reaches the home ahead of a snoop         lock, the drain becomes urgent after refusals, the
          response, a request is held for WbAck, a WbAck      head loses its line before its first write.
          comes after the line's new request was held, an
          RSP message waits at the home behind a GrantAck
          in flight, a GrantAck travels with RSP messages
          queued behind it, a merged store follows with an
          Upgrade.
Left out  More than one line, so the order of REQ, RSP and    SQ and SB forwarding and store-load order within
          SNP across lines, head-of-line blocking on REQ and  the hart, SB merging, the post-fill hold, the LR
          the reuse of a victim ID by a second line. MSHR,    window and the AMO lock, S0, the DTLB and the tag
          victim entry and WBB counts, line locks and the     ports, and MSHR and WBB counts. Two banks stand
          post-fill hold, uncached requests, grant errors     for eight. The drain shares a bank port with
          and beats, and GrantData in M for ReadShared. A     loads, which the present array does not (section
          victim is taken from any valid line without an      4), and the other loads on that bank appear as one
          MSHR or an owed GrantAck at any time, standing for  spinning load.
          the miss of another line.
========  ==================================================  ==================================================

The home of the message model holds an RSP message whose line still has a
GrantAck from the same cache on its way (section 3.8). A variant in which the
home takes that message at once, so that it may arrive ahead of the GrantAck
sent before it, found no error either (142,616 states). With this home the
hold is therefore not needed for correctness, and it is kept as a rule for
homes that close a transaction only on its GrantAck.

Earlier runs of the message model, before the acknowledgment channels were
split, found no error at RSP depth 1 (85,238 states) and with 2 caches and 1
line (7,994 states). The message model with 2 caches and 2 lines did not
finish. It was stopped at a 45-minute limit after about 71 million states with
no error found, so that size is not checked. The reuse of a victim ID across
lines is covered instead by the MSHR testbench runs with WbAck held 200 cycles
(mshr_wback_late).

The liveness properties show that completion stays reachable from every state,
not that it happens under every schedule. Starvation is bounded only by the two
limits checked in the pipeline model. Faults planted in copies of the models
and rejected alternative rules each gave a counterexample, and each of these is
a directed test in the Tonbridge-LSU test plan.
