# =============================================================================
# tests.mk : simulation builds and test runs for make test
# =============================================================================
# A build is one Verilator binary: <build>_TOP, <build>_SRC, <build>_PARAMS,
# optional <build>_OPT (C++ optimization, -O0 by default), <build>_JOBS (compile
# jobs, 2 by default) and <build>_DEPS. ROLLED_BUILDS lists the builds that
# keep their loops rolled.
# A run executes a build: <run>_BUILD, <run>_ARGS, optional <run>_TIMEOUT.
# A run that takes over a minute of CPU belongs in LONG_RUNS at the end.

PKG    := rtl/tnl_pkg.sv
MACROS := dv/macros/fakeram7_64x256.sv dv/macros/fakeregfile_64x64.sv

BUILDS :=
RUNS   :=

# -----------------------------------------------------------------------------
# Unit: allocation
# -----------------------------------------------------------------------------
ALLOC_SRC := $(PKG) rtl/tnl_alloc.sv dv/unit/alloc/tb_alloc.sv
define alloc_build
BUILDS += alloc_$(1)_$(2)
alloc_$(1)_$(2)_TOP    := tb_alloc
alloc_$(1)_$(2)_SRC    := $(ALLOC_SRC)
alloc_$(1)_$(2)_PARAMS := -GLQ_ENTRIES=$(1) -GSQ_ENTRIES=$(2)
RUNS += alloc_$(1)_$(2)
alloc_$(1)_$(2)_BUILD  := alloc_$(1)_$(2)
alloc_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call alloc_build,4,4))
$(eval $(call alloc_build,16,12))
$(eval $(call alloc_build,48,20))
$(eval $(call alloc_build,64,48))
$(eval $(call alloc_build,128,96))

# The free properties as concurrent SVA, bound into the allocation bench
define alloc_fv_sva_build
BUILDS += alloc_fv_sva_$(1)_$(2)
alloc_fv_sva_$(1)_$(2)_TOP    := tb_alloc
alloc_fv_sva_$(1)_$(2)_SRC    := $(ALLOC_SRC) formal/fv_free_ref.sv formal/fv_free_sva.sv
alloc_fv_sva_$(1)_$(2)_PARAMS := -GLQ_ENTRIES=$(1) -GSQ_ENTRIES=$(2)
RUNS += alloc_fv_sva_$(1)_$(2)
alloc_fv_sva_$(1)_$(2)_BUILD  := alloc_fv_sva_$(1)_$(2)
alloc_fv_sva_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call alloc_fv_sva_build,4,4))
$(eval $(call alloc_fv_sva_build,48,20))

# -----------------------------------------------------------------------------
# Unit: load queue
# -----------------------------------------------------------------------------
LQ_SRC := $(PKG) rtl/tnl_lq_oldest.sv rtl/tnl_lq_sched.sv rtl/tnl_lq_cam.sv rtl/tnl_lq_order.sv \
          rtl/tnl_lq_head.sv rtl/tnl_lq_pred.sv rtl/tnl_lq_wake.sv rtl/tnl_lq_ctrl.sv \
          rtl/tnl_lq_addr.sv rtl/tnl_lq.sv \
          dv/unit/lq/tb_lq.sv
define lq_build
BUILDS += lq_$(1)_$(2)_$(3)
lq_$(1)_$(2)_$(3)_TOP    := tb_lq
lq_$(1)_$(2)_$(3)_SRC    := $(LQ_SRC)
lq_$(1)_$(2)_$(3)_PARAMS := -GLQ_ENTRIES=$(1) -GSQ_ENTRIES=$(2) -GLOAD_PIPES=$(3)
RUNS += lq_$(1)_$(2)_$(3)
lq_$(1)_$(2)_$(3)_BUILD  := lq_$(1)_$(2)_$(3)
lq_$(1)_$(2)_$(3)_ARGS   := +seed=1
endef
$(eval $(call lq_build,16,12,1))
$(eval $(call lq_build,64,48,2))
$(eval $(call lq_build,128,96,3))
$(eval $(call lq_build,48,20,2))
RUNS += lq_48_20_2_seed2
lq_48_20_2_seed2_BUILD := lq_48_20_2
lq_48_20_2_seed2_ARGS  := +seed=2

# -----------------------------------------------------------------------------
# Unit: pipe and DTLB
# -----------------------------------------------------------------------------
PIPE_SRC := $(PKG) rtl/tnl_pipe_agu.sv rtl/tnl_pipe_xlate.sv rtl/tnl_pipe_result.sv rtl/tnl_pipe.sv \
            dv/unit/pipe/tb_pipe.sv
define pipe_build
BUILDS += pipe_$(1)_$(2)
pipe_$(1)_$(2)_TOP    := tb_pipe
pipe_$(1)_$(2)_SRC    := $(PIPE_SRC)
pipe_$(1)_$(2)_PARAMS := -GLQ_ENTRIES=$(1) -GSQ_ENTRIES=$(2)
endef
$(eval $(call pipe_build,16,12))
$(eval $(call pipe_build,48,20))
$(eval $(call pipe_build,64,48))
$(eval $(call pipe_build,128,96))

RUNS += pipe_seed1 pipe_seed2 pipe_16_12 pipe_48_20 pipe_128_96
pipe_seed1_BUILD  := pipe_64_48
pipe_seed1_ARGS   := +seed=1
pipe_seed2_BUILD  := pipe_64_48
pipe_seed2_ARGS   := +seed=2
pipe_16_12_BUILD  := pipe_16_12
pipe_16_12_ARGS   := +seed=3
pipe_48_20_BUILD  := pipe_48_20
pipe_48_20_ARGS   := +seed=4
pipe_128_96_BUILD := pipe_128_96
pipe_128_96_ARGS  := +seed=5

DTLB_SRC := $(PKG) rtl/tnl_pmp.sv rtl/tnl_dtlb.sv dv/unit/dtlb/tb_dtlb.sv
define dtlb_build
BUILDS += dtlb_$(1)_$(2)
dtlb_$(1)_$(2)_TOP    := tb_dtlb
dtlb_$(1)_$(2)_SRC    := $(DTLB_SRC)
dtlb_$(1)_$(2)_PARAMS := -GDTLB_ENTRIES=$(1) -GPTW_WALKS=$(2)
RUNS += dtlb_$(1)_$(2)
dtlb_$(1)_$(2)_BUILD  := dtlb_$(1)_$(2)
dtlb_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call dtlb_build,16,1))
$(eval $(call dtlb_build,48,4))
$(eval $(call dtlb_build,64,4))

# -----------------------------------------------------------------------------
# Unit: store queue and store buffer
# -----------------------------------------------------------------------------
SQ_SRC := $(PKG) rtl/tnl_sq_fwd.sv rtl/tnl_sq.sv dv/unit/sq/tb_sq.sv
define sq_build
BUILDS += sq_$(1)_$(2)
sq_$(1)_$(2)_TOP    := tb_sq
sq_$(1)_$(2)_SRC    := $(SQ_SRC)
sq_$(1)_$(2)_PARAMS := -GSQ_ENTRIES=$(1) -GLOAD_PIPES=$(2)
RUNS += sq_$(1)_$(2)
sq_$(1)_$(2)_BUILD  := sq_$(1)_$(2)
sq_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call sq_build,4,1))
$(eval $(call sq_build,12,1))
$(eval $(call sq_build,12,2))
$(eval $(call sq_build,12,3))
$(eval $(call sq_build,48,2))
$(eval $(call sq_build,96,1))
$(eval $(call sq_build,96,3))

# The forwarding properties as concurrent SVA, bound into the store queue bench
define sq_fv_sva_build
BUILDS += sq_fv_sva_$(1)_$(2)
sq_fv_sva_$(1)_$(2)_TOP    := tb_sq
sq_fv_sva_$(1)_$(2)_SRC    := $(SQ_SRC) formal/fv_sq_fwd_ref.sv formal/fv_sq_fwd_sva.sv
sq_fv_sva_$(1)_$(2)_PARAMS := -GSQ_ENTRIES=$(1) -GLOAD_PIPES=$(2)
RUNS += sq_fv_sva_$(1)_$(2)
sq_fv_sva_$(1)_$(2)_BUILD  := sq_fv_sva_$(1)_$(2)
sq_fv_sva_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call sq_fv_sva_build,4,1))
$(eval $(call sq_fv_sva_build,12,2))

SB_SRC := $(PKG) rtl/tnl_sb_data.sv rtl/tnl_sb_fwd.sv rtl/tnl_sb.sv dv/unit/sb/tb_sb.sv
define sb_build
BUILDS += sb_$(1)_$(2)
sb_$(1)_$(2)_TOP    := tb_sb
sb_$(1)_$(2)_SRC    := $(SB_SRC)
sb_$(1)_$(2)_PARAMS := -GSB_ENTRIES=$(1) -GLOAD_PIPES=$(2)
RUNS += sb_$(1)_$(2)
sb_$(1)_$(2)_BUILD  := sb_$(1)_$(2)
sb_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call sb_build,2,1))
$(eval $(call sb_build,4,1))
$(eval $(call sb_build,4,3))
$(eval $(call sb_build,9,1))
$(eval $(call sb_build,16,1))
$(eval $(call sb_build,16,2))
$(eval $(call sb_build,16,3))

# Fewer ways, so that entries wait for room in their set before they ask
define sb_ways_build
BUILDS += sb_$(1)_$(2)_w$(3)_s$(4)
sb_$(1)_$(2)_w$(3)_s$(4)_TOP    := tb_sb
sb_$(1)_$(2)_w$(3)_s$(4)_SRC    := $(SB_SRC)
sb_$(1)_$(2)_w$(3)_s$(4)_PARAMS := -GSB_ENTRIES=$(1) -GLOAD_PIPES=$(2) -GDCACHE_WAYS=$(3) -GDCACHE_SETS=$(4)
RUNS += sb_$(1)_$(2)_w$(3)_s$(4)
sb_$(1)_$(2)_w$(3)_s$(4)_BUILD  := sb_$(1)_$(2)_w$(3)_s$(4)
sb_$(1)_$(2)_w$(3)_s$(4)_ARGS   := +seed=1
endef
$(eval $(call sb_ways_build,9,1,4,64))
$(eval $(call sb_ways_build,5,2,2,2))

# The drain order, forwarding and freeing properties as concurrent SVA, bound
# into the store buffer bench
define sb_fv_sva_build
BUILDS += sb_fv_sva_$(1)_$(2)
sb_fv_sva_$(1)_$(2)_TOP    := tb_sb
sb_fv_sva_$(1)_$(2)_SRC    := $(SB_SRC) formal/fv_sb_order_sva.sv formal/fv_sq_fwd_sb_ref.sv \
                              formal/fv_sq_fwd_sb_sva.sv formal/fv_free_sb_sva.sv
sb_fv_sva_$(1)_$(2)_PARAMS := -GSB_ENTRIES=$(1) -GLOAD_PIPES=$(2)
RUNS += sb_fv_sva_$(1)_$(2)
sb_fv_sva_$(1)_$(2)_BUILD  := sb_fv_sva_$(1)_$(2)
sb_fv_sva_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call sb_fv_sva_build,4,1))
$(eval $(call sb_fv_sva_build,16,2))

# -----------------------------------------------------------------------------
# Unit: atomics
# -----------------------------------------------------------------------------
AMO_SRC := $(PKG) rtl/tnl_amo_alu.sv rtl/tnl_amo.sv dv/unit/amo/tb_amo.sv
define amo_build
BUILDS += amo_$(1)
amo_$(1)_TOP    := tb_amo
amo_$(1)_SRC    := $(AMO_SRC)
amo_$(1)_PARAMS := -GLRSC_WINDOW=$(1)
RUNS += amo_$(1)_seed$(2)
amo_$(1)_seed$(2)_BUILD := amo_$(1)
amo_$(1)_seed$(2)_ARGS  := +seed=$(2)
endef
$(eval $(call amo_build,32,1))
$(eval $(call amo_build,64,1))
$(eval $(call amo_build,255,1))
RUNS += amo_64_seed2
amo_64_seed2_BUILD := amo_64
amo_64_seed2_ARGS  := +seed=2

# Atomics unit and store buffer together, constrained LR/SC pairs must pass
AMO_SB_SRC := $(PKG) rtl/tnl_amo_alu.sv rtl/tnl_amo.sv rtl/tnl_sb_data.sv rtl/tnl_sb_fwd.sv rtl/tnl_sb.sv \
              dv/unit/amo/tb_amo_sb.sv
define amo_sb_build
BUILDS += amo_sb_$(1)_$(2)
amo_sb_$(1)_$(2)_TOP    := tb_amo_sb
amo_sb_$(1)_$(2)_SRC    := $(AMO_SB_SRC)
amo_sb_$(1)_$(2)_PARAMS := -GLRSC_WINDOW=$(1) -GSB_ENTRIES=$(2)
RUNS += amo_sb_$(1)_$(2)
amo_sb_$(1)_$(2)_BUILD  := amo_sb_$(1)_$(2)
amo_sb_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call amo_sb_build,32,4))
$(eval $(call amo_sb_build,64,16))

# Two harts in constrained LR/SC loops on one line: atomicity and progress
AMO_PAIR_SRC := $(PKG) rtl/tnl_amo_alu.sv rtl/tnl_amo.sv rtl/tnl_sb_data.sv rtl/tnl_sb_fwd.sv rtl/tnl_sb.sv \
                dv/unit/amo/tb_amo_pair.sv
define amo_pair_build
BUILDS += amo_pair_$(1)
amo_pair_$(1)_TOP    := tb_amo_pair
amo_pair_$(1)_SRC    := $(AMO_PAIR_SRC)
amo_pair_$(1)_PARAMS := -GLRSC_WINDOW=$(1)
RUNS += amo_pair_$(1)
amo_pair_$(1)_BUILD  := amo_pair_$(1)
amo_pair_$(1)_ARGS   := +seed=1
endef
$(eval $(call amo_pair_build,32))
$(eval $(call amo_pair_build,255))

# Atomics unit and store buffer against another hart's writes: each AMO must
# read and write the word it held when nonint_o rose
AMO_SNOOP_SRC := $(PKG) rtl/tnl_amo_alu.sv rtl/tnl_amo.sv rtl/tnl_sb_data.sv rtl/tnl_sb_fwd.sv rtl/tnl_sb.sv \
                 dv/unit/amo/tb_amo_snoop.sv
BUILDS += amo_snoop
amo_snoop_TOP    := tb_amo_snoop
amo_snoop_SRC    := $(AMO_SNOOP_SRC)
amo_snoop_PARAMS :=
RUNS += amo_snoop_seed1 amo_snoop_seed2
amo_snoop_seed1_BUILD := amo_snoop
amo_snoop_seed1_ARGS  := +seed=1
amo_snoop_seed2_BUILD := amo_snoop
amo_snoop_seed2_ARGS  := +seed=2

# -----------------------------------------------------------------------------
# Unit: data cache
# -----------------------------------------------------------------------------
DCACHE_SRC := $(PKG) rtl/tnl_ram_1rw.sv rtl/tnl_ram_1r1w.sv $(MACROS) rtl/tnl_plru.sv \
              rtl/tnl_dcache_data.sv rtl/tnl_dcache_tags.sv rtl/tnl_dcache_coh.sv \
              rtl/tnl_dcache.sv dv/unit/dcache/tb_dcache.sv
define dcache_build
BUILDS += dcache_$(1)_$(2)_$(3)
dcache_$(1)_$(2)_$(3)_TOP    := tb_dcache
dcache_$(1)_$(2)_$(3)_SRC    := $(DCACHE_SRC)
dcache_$(1)_$(2)_$(3)_PARAMS := -GDCACHE_WAYS=$(1) -GDCACHE_SETS=$(2) -GLOAD_PIPES=$(3)
RUNS += dcache_$(1)_$(2)_$(3)
dcache_$(1)_$(2)_$(3)_BUILD  := dcache_$(1)_$(2)_$(3)
dcache_$(1)_$(2)_$(3)_ARGS   := +seed=1
endef
$(eval $(call dcache_build,4,64,1))
$(eval $(call dcache_build,8,64,2))
$(eval $(call dcache_build,16,64,3))
$(eval $(call dcache_build,8,2,1))
$(eval $(call dcache_build,12,64,3))
$(eval $(call dcache_build,4,2,2))

# -----------------------------------------------------------------------------
# Unit: MSHRs
# -----------------------------------------------------------------------------
MSHR_SRC := $(PKG) rtl/tnl_mshr_pkg.sv rtl/tnl_rr_arb.sv rtl/tnl_wbb.sv rtl/tnl_mshr_victim.sv \
            rtl/tnl_mshr_snoop.sv rtl/tnl_mshr_queue.sv rtl/tnl_mshr_intake.sv rtl/tnl_mshr_entry.sv rtl/tnl_mshr_l2.sv \
            rtl/tnl_mshr_coh.sv rtl/tnl_mshr_wake.sv rtl/tnl_mshr.sv dv/unit/mshr/tb_mshr.sv

# Run name, then sizes: MSHRs, WBB lines, load pipes, sets, ways
define mshr_build
BUILDS += $(1)
$(1)_TOP    := tb_mshr
$(1)_SRC    := $(MSHR_SRC)
$(1)_PARAMS := -GMSHR_ENTRIES=$(2) -GWBB_ENTRIES=$(3) -GLOAD_PIPES=$(4) -GDCACHE_SETS=$(5) \
               -GDCACHE_WAYS=$(6)
RUNS += $(1)
$(1)_BUILD  := $(1)
$(1)_ARGS   := +seed=1
endef
$(eval $(call mshr_build,mshr_2_1_1_64,2,1,1,64,4))
$(eval $(call mshr_build,mshr_16_4_2_64,16,4,2,64,8))
$(eval $(call mshr_build,mshr_32_4_3_64,32,4,3,64,16))
$(eval $(call mshr_build,mshr_8_3_3_64_w12,8,3,3,64,12))
$(eval $(call mshr_build,mshr_2_1_1_2,2,1,1,2,4))
$(eval $(call mshr_build,mshr_32_2_1_2_w16,32,2,1,2,16))

# The snoop race and entry free properties as concurrent SVA, bound into the
# MSHR bench at the proof size and at the default size. RSP is held off in
# part so that snoops find victims still in the WBB.
MSHR_FREE_SVA := formal/fv_free_mshr_ref.sv formal/fv_free_mshr_sva.sv
define mshr_fv_sva_build
BUILDS += mshr_fv_sva_$(1)
mshr_fv_sva_$(1)_TOP    := tb_mshr
mshr_fv_sva_$(1)_SRC    := $(MSHR_SRC) formal/fv_mshr_snoop_ref.sv formal/fv_mshr_snoop_sva.sv \
                           $(MSHR_FREE_SVA)
mshr_fv_sva_$(1)_PARAMS := -GMSHR_ENTRIES=$(2) -GWBB_ENTRIES=$(3) -GLOAD_PIPES=$(4) -GDCACHE_SETS=$(5) \
                           -GDCACHE_WAYS=$(6)
RUNS += mshr_fv_sva_$(1)
mshr_fv_sva_$(1)_BUILD  := mshr_fv_sva_$(1)
mshr_fv_sva_$(1)_ARGS   := +seed=3 +rsp_ready=5 +grant_latency=4
endef
$(eval $(call mshr_fv_sva_build,2_1_1_2,2,1,1,2,4))
$(eval $(call mshr_fv_sva_build,16_4_2_64,16,4,2,64,8))

# WbAck held 200 cycles past the next fills of the same MSHRs, then misses on
# the victims' lines; RSP held off with a home that grants within 4 cycles
RUNS += mshr_wback_late mshr_wback_late_min mshr_rsp_held mshr_rsp_held_min
mshr_wback_late_BUILD     := mshr_16_4_2_64
mshr_wback_late_ARGS      := +seed=2 +wback_extra=200
mshr_wback_late_min_BUILD := mshr_2_1_1_64
mshr_wback_late_min_ARGS  := +seed=2 +wback_extra=200
mshr_rsp_held_BUILD       := mshr_16_4_2_64
mshr_rsp_held_ARGS        := +seed=3 +rsp_ready=5 +grant_latency=4
mshr_rsp_held_min_BUILD   := mshr_2_1_1_64
mshr_rsp_held_min_ARGS    := +seed=3 +rsp_ready=5 +grant_latency=4

# Miss queue: a queue of 2 behind 4 MSHRs, so that it fills and refuses, with
# the entry free properties, and the directed cases of the queue on the
# default and smallest sizes
BUILDS += mshr_4_2_2_64_q2
mshr_4_2_2_64_q2_TOP    := tb_mshr
mshr_4_2_2_64_q2_SRC    := $(MSHR_SRC) $(MSHR_FREE_SVA)
mshr_4_2_2_64_q2_PARAMS := -GMSHR_ENTRIES=4 -GWBB_ENTRIES=2 -GLOAD_PIPES=2 -GDCACHE_SETS=64 \
                           -GDCACHE_WAYS=4 -GQUEUE_ENTRIES=2
RUNS += mshr_4_2_2_64_q2
mshr_4_2_2_64_q2_BUILD  := mshr_4_2_2_64_q2
mshr_4_2_2_64_q2_ARGS   := +seed=1
$(foreach case,queue_idle_sb queue_reserved_sb queue_flush_free queue_snoop, \
  $(eval RUNS += mshr_$(case) mshr_$(case)_min) \
  $(eval mshr_$(case)_BUILD := mshr_16_4_2_64) \
  $(eval mshr_$(case)_ARGS := +seed=1 +case=$(case) +fixed_latency) \
  $(eval mshr_$(case)_min_BUILD := mshr_2_1_1_64) \
  $(eval mshr_$(case)_min_ARGS := +seed=1 +case=$(case) +fixed_latency))

# A granted request behind DCACHE_WAYS - 1 ways waiting on withheld grants,
# at 8 and at 16 ways
RUNS += mshr_waiting_bound mshr_waiting_bound_w16
mshr_waiting_bound_BUILD     := mshr_16_4_2_64
mshr_waiting_bound_ARGS      := +seed=1 +case=waiting_bound
mshr_waiting_bound_w16_BUILD := mshr_32_4_3_64
mshr_waiting_bound_w16_ARGS  := +seed=1 +case=waiting_bound

# Fill rate of the MSHRs alone on a streaming miss pattern, 40-cycle L2
BUILDS += mshr_stream
mshr_stream_TOP    := tb_mshr
mshr_stream_SRC    := $(MSHR_SRC)
mshr_stream_PARAMS := -GSTREAM=1 -GLATENCY=40 -GMSHR_ENTRIES=16 -GWBB_ENTRIES=4 -GLOAD_PIPES=2 \
                      -GDCACHE_WAYS=8 -GCYCLES=14000
mshr_stream_OPT    := -O1
RUNS += mshr_stream
mshr_stream_BUILD  := mshr_stream
mshr_stream_ARGS   := +seed=1

# -----------------------------------------------------------------------------
# Unit: store-set predictor
# -----------------------------------------------------------------------------
MDP_SRC := $(PKG) rtl/tnl_ram_1rw.sv dv/macros/fakeram7_256x32.sv dv/macros/fakeram7_64x256.sv \
           rtl/tnl_mdp.sv dv/unit/mdp/tb_mdp.sv
define mdp_build
BUILDS += mdp_$(1)_$(2)
mdp_$(1)_$(2)_TOP    := tb_mdp
mdp_$(1)_$(2)_SRC    := $(MDP_SRC)
mdp_$(1)_$(2)_PARAMS := -GLQ_ENTRIES=$(1) -GSQ_ENTRIES=$(2)
RUNS += mdp_$(1)_$(2)
mdp_$(1)_$(2)_BUILD  := mdp_$(1)_$(2)
mdp_$(1)_$(2)_ARGS   := +seed=1
endef
$(eval $(call mdp_build,16,12))
$(eval $(call mdp_build,64,48))
$(eval $(call mdp_build,128,96))

RUNS += mdp_64_48_seed2
mdp_64_48_seed2_BUILD := mdp_64_48
mdp_64_48_seed2_ARGS  := +seed=2

# -----------------------------------------------------------------------------
# Unit: uncached path
# -----------------------------------------------------------------------------
BUILDS += io
io_TOP    := tb_io
io_SRC    := $(PKG) rtl/tnl_io.sv dv/unit/io/tb_io.sv
io_PARAMS :=
RUNS += io_seed1 io_seed2
io_seed1_BUILD := io
io_seed1_ARGS  := +seed=1
io_seed2_BUILD := io
io_seed2_ARGS  := +seed=2

# -----------------------------------------------------------------------------
# Formal properties in simulation: load order on a snoop and LR/SC
# -----------------------------------------------------------------------------
# Each bind file of formal/ is compiled into an existing unit bench.
BUILDS += lq_fv_sva lq_fv_sva_2 amo_fv_sva
lq_fv_sva_TOP     := tb_lq
lq_fv_sva_SRC     := $(LQ_SRC) formal/fv_ll_snoop_model.sv formal/fv_ll_snoop_sva.sv
lq_fv_sva_PARAMS  := -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLOAD_PIPES=1
lq_fv_sva_2_TOP   := tb_lq
lq_fv_sva_2_SRC   := $(lq_fv_sva_SRC)
lq_fv_sva_2_PARAMS := -GLQ_ENTRIES=48 -GSQ_ENTRIES=20 -GLOAD_PIPES=2
amo_fv_sva_TOP    := tb_amo
amo_fv_sva_SRC    := $(AMO_SRC) formal/fv_lrsc_model.sv formal/fv_lrsc_sva.sv
amo_fv_sva_PARAMS := -GLRSC_WINDOW=32

RUNS += lq_fv_sva lq_fv_sva_2 amo_fv_sva
lq_fv_sva_BUILD   := lq_fv_sva
lq_fv_sva_ARGS    := +seed=1
lq_fv_sva_2_BUILD := lq_fv_sva_2
lq_fv_sva_2_ARGS  := +seed=2
amo_fv_sva_BUILD  := amo_fv_sva
amo_fv_sva_ARGS   := +seed=1

# -----------------------------------------------------------------------------
# Top level
# -----------------------------------------------------------------------------
TB_SRC := $(RTL_FILES) $(MACRO_FILES) dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tnl_tb_sva.sv \
          dv/trace/tnl_trace_pkg.sv dv/tb/tb_top.sv
# Class files included by tnl_tb_pkg.sv, for a build rule that takes <build>_DEPS
TB_DEPS := $(wildcard dv/tb/*.svh)

# Top-level builds compile at -O1, because the class-based testbench runs about
# seven times faster than at -O0 for half again the build time
BUILDS += top
top_TOP    := tb_top
top_SRC    := $(TB_SRC)
top_PARAMS :=
top_OPT    := -O1
top_DEPS   := $(TB_DEPS)

# Rule checks of the L2 home model against scripted caches, no design
BUILDS += home_check
home_check_TOP    := tb_home_check
home_check_SRC    := $(PKG) dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tb_home_check.sv
home_check_PARAMS :=
home_check_DEPS   := $(TB_DEPS)
RUNS += home_check
home_check_BUILD  := home_check
home_check_ARGS   := +seed=1

# Result checks of the core and reference models against a scripted block
BUILDS += core_check
core_check_TOP    := tb_core_check
core_check_SRC    := $(PKG) dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tb_core_check.sv
core_check_PARAMS :=
core_check_DEPS   := $(TB_DEPS)
RUNS += core_check
core_check_BUILD  := core_check
core_check_ARGS   := +seed=1

# Smallest shipped sizes and the largest ones
BUILDS += top_min
top_min_TOP    := tb_top
top_min_SRC    := $(TB_SRC)
top_min_PARAMS := -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLOAD_PIPES=1 -GDCACHE_WAYS=4 -GMSHR_ENTRIES=2 \
                  -GDTLB_ENTRIES=16
top_min_OPT    := -O1
top_min_DEPS   := $(TB_DEPS)

BUILDS += top_max
top_max_TOP    := tb_top
top_max_SRC    := $(TB_SRC)
top_max_PARAMS := -GLQ_ENTRIES=128 -GSQ_ENTRIES=96 -GLOAD_PIPES=3 -GDCACHE_WAYS=16 -GMSHR_ENTRIES=32 \
                  -GDTLB_ENTRIES=64
top_max_OPT    := -O1
top_max_DEPS   := $(TB_DEPS)

# Sizes that are not powers of two
BUILDS += top_odd
top_odd_TOP    := tb_top
top_odd_SRC    := $(TB_SRC)
top_odd_PARAMS := -GLQ_ENTRIES=48 -GSQ_ENTRIES=20 -GDCACHE_WAYS=12
top_odd_OPT    := -O1
top_odd_DEPS   := $(TB_DEPS)

define top_run
RUNS += top_$(1)
top_$(1)_BUILD := top
top_$(1)_ARGS  := +test=$(1) +seed=1
endef
$(foreach test,smoke latency random reset dr1 split_fault snoop_loadload fill_flush \
  sta_violation dbit store_error tput_hit tput_miss tput_miss_fixed tput_dense dr2 dr4 dr5 dr7 dr10 dreissue \
  amo_ops lrsc lrsc_snoop lrsc_window lrsc_flush aq_rl fence_sets spinlock amo_load atomic_kill \
  fr1 fr2 ack_victim io_basic io_error io_random io_reset storeset storeset_mix storeset_burst reset_first \
  random_atomic, \
  $(eval $(call top_run,$(test))))
top_tput_miss_TIMEOUT       := 1200
top_tput_miss_fixed_TIMEOUT := 1200

RUNS += top_random_seed2 top_random_seed3 top_min_random top_max_random top_odd_random
top_random_seed2_BUILD := top
top_random_seed2_ARGS  := +test=random +seed=2
top_random_seed3_BUILD := top
top_random_seed3_ARGS  := +test=random +seed=3

top_min_random_BUILD   := top_min
top_min_random_ARGS    := +test=random +seed=1 +ops=2500
top_max_random_BUILD   := top_max
top_max_random_ARGS    := +test=random +seed=1 +ops=2500
top_odd_random_BUILD   := top_odd
top_odd_random_ARGS    := +test=random +seed=1 +ops=2500

# Atomics, fences and uncached ops at the ends of the ranges
RUNS += top_min_random_atomic top_max_random_atomic top_odd_random_atomic
top_min_random_atomic_BUILD := top_min
top_min_random_atomic_ARGS  := +test=random_atomic +seed=4 +ops=2000
top_max_random_atomic_BUILD := top_max
top_max_random_atomic_ARGS  := +test=random_atomic +seed=4 +ops=2000
top_odd_random_atomic_BUILD := top_odd
top_odd_random_atomic_ARGS  := +test=random_atomic +seed=4 +ops=2000

# Protocol model counterexamples and design review cases
$(foreach test,snoop_sent_evict snoop_unsent_wb upgrade_takes_data upgrade_way_kept request_after_wback \
  snoop_on_upgrade grant_ack_order corr_s2_invalidate corr_marked_load drain_spin_snoop drain_snoop_wait \
  first_drain_write lock_between_entries head_rerequest miss_at_fill_end drain_from_s drain_from_s_refused mp_fence \
  amo_sc_search sfence_after_stores draining_line_loads, \
  $(eval $(call top_run,$(test))))
$(foreach test,snoop_sent_evict upgrade_way_kept corr_s2_invalidate drain_spin_snoop lock_between_entries, \
  $(eval top_$(test)_TIMEOUT := 1200))

# Store-buffer ownership in parallel, a refused LR or AMO, and the LR/SC window rules
$(foreach test,sb_parallel lr_error amo_error lr_head_flush lr_read_end,$(eval $(call top_run,$(test))))

# A snoop retried on the store-buffer drain lock
$(eval $(call top_run,sb_lock_snoop))

# Stores committed around a refused store-buffer ownership grant, and stores
# of its line behind an I/O store
$(foreach test,refusal_commit refusal_io,$(eval $(call top_run,$(test))))

# Refused ownership in the two windows of the store buffer
$(foreach test,refusal_taken refusal_pair,$(eval $(call top_run,$(test))))

# A walk outstanding across satp changes
$(eval $(call top_run,satp_walk))

# Refused store-buffer grants at a high rate, with bursts of stores to one line
$(eval $(call top_run,random_refusal))

# The I/O load window, fault responses and the DTLB, the drain of one set and
# the window of a store-type walk
$(foreach test,io_window fault_not_kept sb_one_set store_walk_kill,$(eval $(call top_run,$(test))))
RUNS += top_min_io_window top_max_io_window top_max_sb_one_set top_min_store_walk_kill top_max_store_walk_kill
top_min_io_window_BUILD       := top_min
top_min_io_window_ARGS        := +test=io_window +seed=1
top_max_io_window_BUILD       := top_max
top_max_io_window_ARGS        := +test=io_window +seed=1
top_max_sb_one_set_BUILD      := top_max
top_max_sb_one_set_ARGS       := +test=sb_one_set +seed=1
top_min_store_walk_kill_BUILD := top_min
top_min_store_walk_kill_ARGS  := +test=store_walk_kill +seed=1
top_max_store_walk_kill_BUILD := top_max
top_max_store_walk_kill_ARGS  := +test=store_walk_kill +seed=1

# Loads dispatched around a bus error pulse, and another agent's write to the
# line of a walk-window AMO or SC after the op's write
$(foreach test,refusal_load walk_atomic_snoop,$(eval $(call top_run,$(test))))

# Loads and stores to one set beyond its ways, in Bare and under Sv39, with the
# home at a fixed latency, and with no line of a load requested twice either
$(foreach test,sb_set_loads sb_set_loads_sv39,$(eval $(call top_run,$(test))))
RUNS += top_sb_set_loads_fixed top_sb_set_loads_all_lines
top_sb_set_loads_fixed_BUILD     := top
top_sb_set_loads_fixed_ARGS      := +test=sb_set_loads +seed=1 +l2_latency_min=20 +l2_latency_max=20
top_sb_set_loads_all_lines_BUILD := top
top_sb_set_loads_all_lines_ARGS  := +test=sb_set_loads +seed=1 +l2_latency_min=20 +l2_latency_max=20 +all_lines

# A store-type walk among younger misses that take walk slots
$(eval $(call top_run,store_walk_younger))
RUNS += top_min_store_walk_younger top_max_store_walk_younger
top_min_store_walk_younger_BUILD := top_min
top_min_store_walk_younger_ARGS  := +test=store_walk_younger +seed=1
top_max_store_walk_younger_BUILD := top_max
top_max_store_walk_younger_ARGS  := +test=store_walk_younger +seed=1

# Grants of one set held at the home until the block acknowledges grants of
# other lines of that set, behind store lines and behind load lines
$(foreach test,held_grants held_grants_loads,$(eval $(call top_run,$(test))))
RUNS += top_max_held_grants
top_max_held_grants_BUILD := top_max
top_max_held_grants_ARGS  := +test=held_grants +seed=1

# Random traffic on a few sets with grants withheld behind other lines'
# GrantAcks, on two sets of 8 ways and on one set of 16, then denser holds
RUNS += top_random_held top_random_held_seed2 top_max_random_held top_max_random_held_seed2 \
        top_random_held_dense top_max_random_held_dense
top_random_held_BUILD           := top
top_random_held_ARGS            := +test=random_held +seed=1 +ops=2500
top_random_held_seed2_BUILD     := top
top_random_held_seed2_ARGS      := +test=random_held +seed=2 +ops=2500
top_max_random_held_BUILD       := top_max
top_max_random_held_ARGS        := +test=random_held +seed=1 +ops=2000 +held_sets=1 +held_rate=300
top_max_random_held_seed2_BUILD := top_max
top_max_random_held_seed2_ARGS  := +test=random_held +seed=2 +ops=2000 +held_sets=1 +held_rate=300
top_random_held_dense_BUILD     := top
top_random_held_dense_ARGS      := +test=random_held +seed=1 +ops=2500 +held_rate=300
top_max_random_held_dense_BUILD := top_max
top_max_random_held_dense_ARGS  := +test=random_held +seed=1 +ops=2500 +held_sets=1 +held_rate=500


# -----------------------------------------------------------------------------
# Four harts
# -----------------------------------------------------------------------------
MP_SRC := $(RTL_FILES) $(MACRO_FILES) dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tnl_tb_sva.sv \
          dv/mp/tnl_mp_pkg.sv dv/mp/tb_mp.sv
MP_DEPS := $(TB_DEPS) $(wildcard dv/mp/*.svh)

BUILDS += mp
mp_TOP    := tb_mp
mp_SRC    := $(MP_SRC)
mp_DEPS   := $(MP_DEPS)
mp_PARAMS :=
mp_OPT    := -O1

BUILDS += mp_min
mp_min_TOP    := tb_mp
mp_min_SRC    := $(MP_SRC)
mp_min_DEPS   := $(MP_DEPS)
mp_min_PARAMS := $(top_min_PARAMS)
mp_min_OPT    := -O1

BUILDS += mp_max
mp_max_TOP    := tb_mp
mp_max_SRC    := $(MP_SRC)
mp_max_DEPS   := $(MP_DEPS)
mp_max_PARAMS := $(top_max_PARAMS)
mp_max_OPT    := -O1

RUNS += mp_rvwmo_selftest
mp_rvwmo_selftest_BUILD := mp
mp_rvwmo_selftest_ARGS  := +test=rvwmo_selftest +seed=1

RUNS += mp_rvwmo_alias
mp_rvwmo_alias_BUILD := mp
mp_rvwmo_alias_ARGS  := +test=rvwmo_selftest_alias +seed=1

RUNS += mp_random mp_random_plain mp_random_io mp_min_random mp_max_random
mp_random_BUILD       := mp
mp_random_ARGS        := +test=random +seed=1 +ops=1500
mp_random_plain_BUILD := mp
mp_random_plain_ARGS  := +test=random_plain +seed=1 +ops=1500
mp_random_io_BUILD    := mp
mp_random_io_ARGS     := +test=random_io +seed=2 +ops=1000
mp_min_random_BUILD   := mp_min
mp_min_random_ARGS    := +test=random +seed=1 +ops=1000
mp_max_random_BUILD   := mp_max
mp_max_random_ARGS    := +test=random +seed=1 +ops=1000

# Refused grants at four times the rate of the other random runs
RUNS += mp_random_grant_error
mp_random_grant_error_BUILD := mp
mp_random_grant_error_ARGS  := +test=random +seed=3 +ops=1500 +grant_error=20

# Refused grants with bursts of stores to one line, split by FENCE R
RUNS += mp_random_refusal
mp_random_refusal_BUILD := mp
mp_random_refusal_ARGS  := +test=random +seed=5 +ops=1500 +grant_error=40 +burst=200

# Uncached ops with WriteNoSnoops refused at random
RUNS += mp_random_io_error
mp_random_io_error_BUILD := mp
mp_random_io_error_ARGS  := +test=random_io +seed=4 +ops=1000 +io_error=60

RUNS += mp_counter_lrsc mp_counter_amo
mp_counter_lrsc_BUILD := mp
mp_counter_lrsc_ARGS  := +test=counter_lrsc +seed=1 +iterations=25
mp_counter_amo_BUILD  := mp
mp_counter_amo_ARGS   := +test=counter_amo +seed=1 +iterations=25

# AMO on a line held in M with a snoop released across its read and write
RUNS += mp_amo_owned_snoop
mp_amo_owned_snoop_BUILD := mp
mp_amo_owned_snoop_ARGS  := +test=amo_owned_snoop +seed=1 +iterations=16

# Pairs of harts that are each granted lines of a full set while the other's
# requests for those lines wait for their GrantAcks
RUNS += mp_cross_held mp_max_cross_held
mp_cross_held_BUILD     := mp
mp_cross_held_ARGS      := +test=cross_held +seed=1 +iterations=12
mp_max_cross_held_BUILD := mp_max
mp_max_cross_held_ARGS  := +test=cross_held +seed=1 +iterations=6

# One run per file of dv/tests/cases/litmus, a '+' in the file name becoming 'p'
MP_LITMUS_DIR        := dv/tests/cases/litmus
MP_LITMUS_TESTS      := $(sort $(basename $(notdir $(wildcard $(MP_LITMUS_DIR)/*.litmus))))
MP_LITMUS_ITERATIONS := 30
MP_LITMUS_INSTANCES  := 6
define mp_litmus_run
RUNS += mp_litmus_$(subst +,p,$(1))
mp_litmus_$(subst +,p,$(1))_BUILD := mp
mp_litmus_$(subst +,p,$(1))_ARGS  := +litmus=$(MP_LITMUS_DIR)/$(1).litmus +seed=1 \
  +iterations=$(MP_LITMUS_ITERATIONS) +instances=$(MP_LITMUS_INSTANCES)
endef
$(foreach test,$(MP_LITMUS_TESTS),$(eval $(call mp_litmus_run,$(test))))

# 2+2W at 48 iterations, which ends with a long store drain in one hart
RUNS += mp_litmus_2p2w_long
mp_litmus_2p2w_long_BUILD := mp
mp_litmus_2p2w_long_ARGS  := +litmus=$(MP_LITMUS_DIR)/2+2w.litmus +seed=1 +iterations=48 \
  +instances=$(MP_LITMUS_INSTANCES)

# Deliberate test bugs for the four-hart runs and the RVWMO checker, outside CI.
# Every row goes into one copy of rtl/ and is chosen at run time, so a single
# build serves the table. The copy's assertion macros are empty, so only the
# testbench can catch a row. A catch only counts if the same run, with the
# row's own arguments, passes on that copy with no row chosen.
BUG_TABLE ?= dv/mp/checker_bugs.tsv
BUG_ROW   := !/^\#/ && $$1 != "id" && NF >= 8

# A longer CoRR run for the load-load row, whose outcome needs a narrow race.
# The rows use it, make test does not.
mp_bug_litmus_corr_BUILD := mp
mp_bug_litmus_corr_ARGS  := +test=litmus_corr +seed=2 +iterations=150

.PHONY: mp-checker-bugs
mp-checker-bugs:
	@test -s $(BUG_TABLE) || { echo "mp-checker-bugs: $(BUG_TABLE) missing"; exit 1; }
	@rm -rf $(BUILD)/checker_bugs
	@BUILD=$(BUILD) BUG_TABLE=$(BUG_TABLE) dv/mp/run_checker_bug.sh --together all > /dev/null
	@caught=0; uncaught=0; unapplied=0; noeffect=0; \
	while IFS=$$'\t' read -r id file line old new run expect fault args; do \
	  verdict=$$(cat $(BUILD)/checker_bugs/b$$id/verdict 2>/dev/null || echo no-verdict); \
	  [ "$$expect" = "no effect" ] && [ "$$verdict" = missed ] && verdict=no-effect; \
	  line=$$(cat $(BUILD)/checker_bugs/b$$id/line 2>/dev/null || echo $$line); \
	  printf 'b%-3s %-28s %-20s %-14s %s\n' "$$id" "$$file:$$line" "$$run" "$$verdict" "$$args"; \
	  case $$verdict in \
	    caught)                                caught=$$((caught + 1)) ;; \
	    no-effect)                             noeffect=$$((noeffect + 1)) ;; \
	    line-gone | build-error | guard-error) unapplied=$$((unapplied + 1)) ;; \
	    *)                                     uncaught=$$((uncaught + 1)) ;; \
	  esac; \
	done < <(awk -F'\t' '$(BUG_ROW)' $(BUG_TABLE)); \
	echo "mp-checker-bugs: $$caught caught, $$uncaught not caught, $$unapplied not applied, $$noeffect with no effect"; \
	[ $$uncaught -eq 0 ] && [ $$unapplied -eq 0 ]

# -----------------------------------------------------------------------------
# Trace replay
# -----------------------------------------------------------------------------
TRACE_PROGRAMS := memcpy memset sort list extend fp misaligned evict atomics
PROGRAM_DIR    := dv/tests/cases/programs
TRACE_DIR      := dv/tests/cases/traces
RISCV_CC       ?= riscv64-unknown-elf-gcc
PROGRAM_FLAGS  := -march=rv64imafd_zicsr_zifencei -mabi=lp64d -mcmodel=medany -O2 -ffreestanding -fno-builtin \
                  -fno-tree-loop-distribute-patterns -nostdlib -static -Wall -Wextra -Werror \
                  -Wl,--no-warn-rwx-segments -T $(PROGRAM_DIR)/link.ld

# Replay runs on the top-level build of its sizes, chosen by +replay. Run
# name, build, program, seed
define trace_run
RUNS += $(1)
$(1)_BUILD := $(2)
$(1)_ARGS  := +replay=$(TRACE_DIR)/$(3).trace +seed=$(4)
$(BUILD)/test/$(1).result: $(TRACE_DIR)/$(3).trace
endef
$(foreach program,$(TRACE_PROGRAMS),$(eval $(call trace_run,trace_$(program),top,$(program),1)))
$(foreach program,misaligned list,$(eval $(call trace_run,trace_$(program)_seed2,top,$(program),2)))
$(foreach program,misaligned sort memcpy atomics,$(eval $(call trace_run,trace_min_$(program),top_min,$(program),1)))
$(foreach program,misaligned list evict,$(eval $(call trace_run,trace_max_$(program),top_max,$(program),1)))
trace_evict_TIMEOUT     := 1200
trace_max_evict_TIMEOUT := 1200

# Kills between an LR and its SC make the SC fail, which replay answers with a retry
trace_atomics_ARGS     += +kill_rate=8
trace_min_atomics_ARGS += +kill_rate=8

# Copies of the atomics trace with one wrong result each, which replay must
# report as a mismatch (outside CI)
TRACE_BREAKS := amo lr sc
.PHONY: trace-checks
trace-checks: $(BUILD)/test/top/Vtop
	@mkdir -p $(BUILD)/trace-checks
	@set -e; for kind in $(TRACE_BREAKS); do \
	  python3 dv/trace/break_trace.py $(TRACE_DIR)/atomics.trace $(BUILD)/trace-checks/$$kind.trace $$kind; \
	  $< +verilator+rand+reset+2 +verilator+seed+1 +verilator+coverage+file+$(BUILD)/trace-checks/$$kind.dat \
	    +replay=$(BUILD)/trace-checks/$$kind.trace \
	    $(filter-out +replay=%,$(trace_atomics_ARGS)) > $(BUILD)/trace-checks/$$kind.log 2>&1 || true; \
	  if grep -q "^TEST FAILED .*trace mismatch" $(BUILD)/trace-checks/$$kind.log; then \
	    echo "trace-checks: wrong $$kind result reported"; \
	  else echo "trace-checks: wrong $$kind result NOT reported, see $(BUILD)/trace-checks/$$kind.log"; exit 1; fi; \
	done

# Traces are committed, so only this target needs the cross compiler and unicorn
.PHONY: traces
traces:
	@mkdir -p $(BUILD)/programs $(TRACE_DIR)
	@set -e; for program in $(TRACE_PROGRAMS); do \
	  $(RISCV_CC) $(PROGRAM_FLAGS) -o $(BUILD)/programs/$$program.elf \
	    $(PROGRAM_DIR)/crt.S $(PROGRAM_DIR)/$$program.c; \
	  python3 dv/trace/gen_trace.py $(BUILD)/programs/$$program.elf $(TRACE_DIR)/$$program.trace \
	    --built-with "make traces, $(RISCV_CC) $$($(RISCV_CC) -dumpfullversion) $(PROGRAM_FLAGS) crt.S $$program.c"; \
	done

# -----------------------------------------------------------------------------
# Shared unit builds
# -----------------------------------------------------------------------------
# A unit bench at the sizes of one of its formal property builds runs on that
# build, which is the same bench with the property modules bound in, so the
# plain build is not made. Pairs of plain build and the build its runs take.
SHARED_BUILDS := alloc_4_4:alloc_fv_sva_4_4 alloc_48_20:alloc_fv_sva_48_20 \
                 lq_16_12_1:lq_fv_sva lq_48_20_2:lq_fv_sva_2 \
                 sq_4_1:sq_fv_sva_4_1 sq_12_2:sq_fv_sva_12_2 \
                 sb_4_1:sb_fv_sva_4_1 sb_16_2:sb_fv_sva_16_2 \
                 amo_32:amo_fv_sva \
                 mshr_2_1_1_2:mshr_fv_sva_2_1_1_2 mshr_16_4_2_64:mshr_fv_sva_16_4_2_64

shared_plain = $(word 1,$(subst :, ,$(1)))
shared_with  = $(word 2,$(subst :, ,$(1)))
shared_diff  = $(strip $(filter-out $($(call shared_plain,$(1))_PARAMS),$($(call shared_with,$(1))_PARAMS)) \
                 $(filter-out $($(call shared_with,$(1))_PARAMS),$($(call shared_plain,$(1))_PARAMS)))
$(foreach pair,$(SHARED_BUILDS), \
  $(if $(call shared_diff,$(pair)),$(error $(pair): the shared builds differ in their sizes)) \
  $(foreach run,$(RUNS),$(if $(filter $(call shared_plain,$(pair)),$($(run)_BUILD)), \
    $(eval $(run)_BUILD := $(call shared_with,$(pair))))))
BUILDS := $(filter-out $(foreach pair,$(SHARED_BUILDS),$(call shared_plain,$(pair))),$(BUILDS))

# -----------------------------------------------------------------------------
# Build options and start order
# -----------------------------------------------------------------------------
# Unit runs that take over a minute of CPU at -O0. The store queue at 96
# entries stays at -O0, because its build at -O1 cost more than its one run
# saved (244 and 11 CPU s, against 106 and 72).
lq_128_96_3_OPT := -O1

# Builds whose loops stay rolled, because the build saves more CPU time than
# the runs lose
ROLLED_BUILDS := dcache_4_64_1 dcache_8_64_2 dcache_16_64_3 dcache_8_2_1 dcache_12_64_3 dcache_4_2_2 \
                 mdp_16_12 mdp_64_48 mdp_128_96 sq_12_3 sq_48_2 sb_16_3 top_min

# Lanes of the job pool, each a list of builds. A build in no list goes to the
# unit lane. Every run of a build goes to its lane, and so does every mutant
# whose run does.
CI_LANES   := mp top
LANE_mp    := mp mp_min mp_max
LANE_top   := top top_min top_max top_odd home_check core_check

# The four-hart builds head the longest chains, so their C++ compiles get more jobs
mp_JOBS     := 4
mp_min_JOBS := 4
mp_max_JOBS := 4

# The longest runs, with their builds, start ahead of every other run of their
# lane, longest build plus run first. mp_max_random heads the list because its
# build and run are the longest chain of make ci.
LONG_RUNS := mp_max_random mp_random mp_random_plain mp_random_io mp_random_io_error mp_random_grant_error \
             mp_random_refusal $(filter mp_litmus_%,$(RUNS)) mp_min_random top_max_random top_random top_reset \
             top_tput_miss top_tput_miss_fixed top_random_seed2 top_random_seed3 top_random_atomic \
             trace_max_evict trace_max_list trace_evict top_fence_sets top_sb_lock_snoop top_random_refusal
