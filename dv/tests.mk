# =============================================================================
# tests.mk : simulation builds and test runs for make test
# =============================================================================
# A build is one Verilator binary: <build>_TOP, <build>_SRC, <build>_PARAMS.
# A run executes a build: <run>_BUILD, <run>_ARGS, optional <run>_TIMEOUT.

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
$(eval $(call alloc_build,64,48))
$(eval $(call alloc_build,128,96))

# -----------------------------------------------------------------------------
# Unit: load queue
# -----------------------------------------------------------------------------
LQ_SRC := $(PKG) rtl/tnl_lq_oldest.sv rtl/tnl_lq_sched.sv rtl/tnl_lq_cam.sv rtl/tnl_lq.sv \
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

# -----------------------------------------------------------------------------
# Unit: pipe and DTLB
# -----------------------------------------------------------------------------
BUILDS += pipe
pipe_TOP    := tb_pipe
pipe_SRC    := $(PKG) rtl/tnl_pipe.sv dv/unit/pipe/tb_pipe.sv
pipe_PARAMS :=
RUNS += pipe_seed1 pipe_seed2
pipe_seed1_BUILD := pipe
pipe_seed1_ARGS  := +seed=1
pipe_seed2_BUILD := pipe
pipe_seed2_ARGS  := +seed=2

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
$(eval $(call sq_build,12,2))
$(eval $(call sq_build,48,2))
$(eval $(call sq_build,96,3))

SB_SRC := $(PKG) rtl/tnl_sb_fwd.sv rtl/tnl_sb.sv dv/unit/sb/tb_sb.sv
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
$(eval $(call sb_build,4,3))
$(eval $(call sb_build,16,2))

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

# -----------------------------------------------------------------------------
# Unit: MSHRs
# -----------------------------------------------------------------------------
MSHR_SRC := $(PKG) rtl/tnl_mshr_pkg.sv rtl/tnl_rr_arb.sv rtl/tnl_wbb.sv rtl/tnl_mshr_snoop.sv \
            rtl/tnl_mshr_intake.sv rtl/tnl_mshr_entry.sv rtl/tnl_mshr_l2.sv rtl/tnl_mshr.sv \
            dv/unit/mshr/tb_mshr.sv
define mshr_build
BUILDS += mshr_$(1)_$(2)_$(3)_$(4)
mshr_$(1)_$(2)_$(3)_$(4)_TOP    := tb_mshr
mshr_$(1)_$(2)_$(3)_$(4)_SRC    := $(MSHR_SRC)
mshr_$(1)_$(2)_$(3)_$(4)_PARAMS := -GMSHR_ENTRIES=$(1) -GWBB_ENTRIES=$(2) -GLOAD_PIPES=$(3) \
                                   -GDCACHE_SETS=$(4)
RUNS += mshr_$(1)_$(2)_$(3)_$(4)
mshr_$(1)_$(2)_$(3)_$(4)_BUILD  := mshr_$(1)_$(2)_$(3)_$(4)
mshr_$(1)_$(2)_$(3)_$(4)_ARGS   := +seed=1
endef
$(eval $(call mshr_build,2,1,1,64))
$(eval $(call mshr_build,16,4,2,64))
$(eval $(call mshr_build,32,4,3,64))
$(eval $(call mshr_build,2,1,1,2))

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
# Top level
# -----------------------------------------------------------------------------
TB_SRC := $(RTL_FILES) $(MACRO_FILES) dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tnl_tb_sva.sv \
          dv/tb/tb_top.sv

BUILDS += top
top_TOP    := tb_top
top_SRC    := $(TB_SRC)
top_PARAMS :=
top_OPT    := -O0

# Smallest shipped sizes and the largest ones
BUILDS += top_min
top_min_TOP    := tb_top
top_min_SRC    := $(TB_SRC)
top_min_PARAMS := -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLOAD_PIPES=1 -GDCACHE_WAYS=4 -GMSHR_ENTRIES=2 \
                  -GDTLB_ENTRIES=16
top_min_OPT    := -O0

BUILDS += top_max
top_max_TOP    := tb_top
top_max_SRC    := $(TB_SRC)
top_max_PARAMS := -GLQ_ENTRIES=128 -GSQ_ENTRIES=96 -GLOAD_PIPES=3 -GDCACHE_WAYS=16 -GMSHR_ENTRIES=32 \
                  -GDTLB_ENTRIES=64
top_max_OPT    := -O0

define top_run
RUNS += top_$(1)
top_$(1)_BUILD := top
top_$(1)_ARGS  := +test=$(1) +seed=1
endef
$(foreach test,smoke latency random reset dr1 split_fault snoop_loadload fill_flush \
  sta_violation dbit store_error tput_hit tput_miss dr2 dr4 dr5 dr7 dr10 dreissue, \
  $(eval $(call top_run,$(test))))

RUNS += top_random_seed2 top_random_seed3 top_min_random top_max_random
top_random_seed2_BUILD := top
top_random_seed2_ARGS  := +test=random +seed=2
top_random_seed3_BUILD := top
top_random_seed3_ARGS  := +test=random +seed=3
top_min_random_BUILD   := top_min
top_min_random_ARGS    := +test=random +seed=1 +ops=2500
top_max_random_BUILD   := top_max
top_max_random_ARGS    := +test=random +seed=1 +ops=2500

# -----------------------------------------------------------------------------
# Four harts
# -----------------------------------------------------------------------------
MP_SRC := $(RTL_FILES) $(MACRO_FILES) dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tnl_tb_sva.sv \
          dv/mp/tnl_mp_pkg.sv dv/mp/tb_mp.sv

BUILDS += mp
mp_TOP    := tb_mp
mp_SRC    := $(MP_SRC)
mp_PARAMS :=
mp_OPT    := -O1

BUILDS += mp_min
mp_min_TOP    := tb_mp
mp_min_SRC    := $(MP_SRC)
mp_min_PARAMS := $(top_min_PARAMS)
mp_min_OPT    := -O1

BUILDS += mp_max
mp_max_TOP    := tb_mp
mp_max_SRC    := $(MP_SRC)
mp_max_PARAMS := $(top_max_PARAMS)
mp_max_OPT    := -O1

RUNS += mp_rvwmo_selftest
mp_rvwmo_selftest_BUILD := mp
mp_rvwmo_selftest_ARGS  := +test=rvwmo_selftest +seed=1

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

RUNS += mp_counter_lrsc mp_counter_amo
mp_counter_lrsc_BUILD := mp
mp_counter_lrsc_ARGS  := +test=counter_lrsc +seed=1 +iterations=25
mp_counter_amo_BUILD  := mp
mp_counter_amo_ARGS   := +test=counter_amo +seed=1 +iterations=25

# A '+' in a litmus name becomes 'p' in the run name
MP_LITMUS_ITERATIONS := 60
define mp_litmus_run
RUNS += mp_litmus_$(subst +,p,$(1))
mp_litmus_$(subst +,p,$(1))_BUILD := mp
mp_litmus_$(subst +,p,$(1))_ARGS  := +test=litmus_$(1) +seed=1 +iterations=$(MP_LITMUS_ITERATIONS)
endef
$(foreach test,mp mp_fence mp_rlaq sb sb_fence sb_amo lb lb_fence lb_rl iriw iriw_fence iriw_aq \
  2+2w 2+2w_fence 2+2w_rl corr corr_amo, \
  $(eval $(call mp_litmus_run,$(test))))

# Deliberate test bugs for the RVWMO checker, outside CI
.PHONY: mp-checker-bugs
mp-checker-bugs:
	@BUILD=$(BUILD) dv/mp/run_checker_bug.sh all
