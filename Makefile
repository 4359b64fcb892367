# =============================================================================
# Makefile : lint, test, elab, model, synth and pnr
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys

RTL_FILES   := $(shell grep -v '^\#' rtl/tnl.f)
MACRO_FILES := $(shell grep -v '^\#' dv/macros/macros.f)

# make TIMES=1 keeps wall, user and system seconds and the peak resident
# kilobytes of each job in a .time file
timed = $(if $(TIMES),/usr/bin/time -f '%e %U %S %M' -o $(1).time)

# Smallest shipped build, also the one taken through layout
PNR_PARAMS := -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLOAD_PIPES=1 -GDCACHE_WAYS=4

.PHONY: all ci lint lint-verilator lint-slang elab test model synth pnr clean

all: ci

# =============================================================================
# Lint
# =============================================================================
# Largest first, because they take longest
LINT_CONFIGS := max default odd pnr min
LINT_default :=
LINT_pnr     := $(PNR_PARAMS)
LINT_min     := -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLOAD_PIPES=1 -GDCACHE_WAYS=4 -GMSHR_ENTRIES=2 -GDTLB_ENTRIES=16
LINT_max     := -GLQ_ENTRIES=128 -GSQ_ENTRIES=96 -GLOAD_PIPES=3 -GDCACHE_WAYS=16 -GMSHR_ENTRIES=32 -GDTLB_ENTRIES=64
LINT_odd     := -GLQ_ENTRIES=48 -GSQ_ENTRIES=20 -GDCACHE_WAYS=12

# Each tool and build is its own job, so that make -j runs them side by side
LINT_VERILATOR := $(foreach config,$(LINT_CONFIGS),$(BUILD)/lint/verilator_$(config).ok)
LINT_SLANG     := $(foreach config,$(LINT_CONFIGS),$(BUILD)/lint/slang_$(config).ok)
LINT_JOBS      := $(LINT_VERILATOR) $(LINT_SLANG)

lint:
	@rm -rf $(BUILD)/lint
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_JOBS) || true
	@$(call report,lint,$(LINT_JOBS),every build clean)

lint-verilator:
	@rm -f $(LINT_VERILATOR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_VERILATOR) || true
	@$(call report,lint,$(LINT_VERILATOR),every build clean)

lint-slang:
	@rm -f $(LINT_SLANG)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_SLANG) || true
	@$(call report,lint,$(LINT_SLANG),every build clean)

$(BUILD)/lint/verilator_%.ok: $(RTL_FILES) $(MACRO_FILES) rtl/lint.vlt
	@mkdir -p $(@D)
	@rm -f $@
	@echo "lint: verilator $*"
	@$(call timed,$(@:.ok=)) $(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt $(LINT_$*) $(RTL_FILES) $(MACRO_FILES) \
	  --top-module tnl_top > $(@:.ok=.log) 2>&1 || { cat $(@:.ok=.log); exit 1; }
	@touch $@

$(BUILD)/lint/slang_%.ok: $(RTL_FILES) $(MACRO_FILES)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "lint: slang $*"
	@$(call timed,$(@:.ok=)) $(SLANG) -Irtl --top tnl_top $(LINT_$*) $(RTL_FILES) $(MACRO_FILES) > $(@:.ok=.log) 2>&1 || \
	  { cat $(@:.ok=.log); exit 1; }
	@touch $@

# One line per failed job, then the outcome of the step
define report
failed=0; \
for stamp in $(2); do \
  if [ ! -f $$stamp ]; then echo "$(1): $$(basename $$stamp .ok) FAILED, see $${stamp%.ok}.log"; \
    failed=$$((failed + 1)); fi; \
done; \
if [ $$failed -eq 0 ]; then echo "$(1): $(3)"; else echo "$(1): $$failed failed"; false; fi
endef

# =============================================================================
# Elaboration
# =============================================================================
# Every lint build, with the same top-level parameters
ELAB_JOBS  := $(foreach config,$(LINT_CONFIGS),$(BUILD)/elab/elab_$(config).ok)
ELAB_CLEAN := no latch, loop, undriven or multiply driven net

elab:
	@rm -rf $(BUILD)/elab
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(ELAB_JOBS) || true
	@$(call report,elab,$(ELAB_JOBS),$(ELAB_CLEAN))

$(BUILD)/elab/elab_%.ok: $(RTL_FILES) syn/macros_bb.v syn/elab.ys
	@mkdir -p $(@D)
	@rm -f $@
	@echo "elab: $*"
	@$(call timed,$(@:.ok=)) $(YOSYS) -q -l $(@:.ok=.log) \
	  -p "read_slang -D SYNTHESIS -Irtl --top tnl_top $(subst -G,-G ,$(LINT_$*)) $(RTL_FILES) syn/macros_bb.v; script syn/elab.ys" \
	  > /dev/null 2>&1 || { tail -n 20 $(@:.ok=.log); exit 1; }
	@touch $@

# =============================================================================
# Tests
# =============================================================================
include dv/tests.mk
include formal/formal.mk
include dv/coverage/coverage.mk

# The coverage options of each build come from coverage.mk, so make coverage
# only merges and reports
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
          -Irtl -Idv -Idv/tb --x-assign unique --x-initial unique

# Verilator unrolls loops of up to 64 passes by default, which copies every
# inlined testbench task into each pass (dcache_16_64_3: 114 MB of C++ and 426
# CPU s to build, 14 MB and 36 s with rolled loops). The builds of
# ROLLED_BUILDS keep their loops rolled, which costs run time instead.
build_loops = $(if $(filter $(1),$(ROLLED_BUILDS)),--unroll-count 1)

# Runs of LONG_RUNS start first, the rest follow in file order
LONG_RESULTS := $(foreach run,$(filter $(RUNS),$(LONG_RUNS)),$(BUILD)/test/$(run).result)
TEST_RESULTS := $(LONG_RESULTS) \
                $(foreach run,$(filter-out $(LONG_RUNS),$(RUNS)),$(BUILD)/test/$(run).result)

test:
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory POOL_STEPS=test pool
	@status=0; failed=""; $(test_tables) \
	dv/summarize.sh $(BUILD)/test dv/known_failures.txt $(RUNS) || failed="$$failed test"; \
	$(job_times) \
	[ -z "$$failed" ] || status=1; \
	exit $$status

# Trace replay totals and the litmus outcome table, ahead of the summary
define test_tables
$(if $(filter trace_%,$(RUNS)),python3 dv/trace/trace_summary.py $(BUILD)/test $(filter trace_%,$(RUNS)) || failed="$$failed trace";) \
python3 dv/mp/litmus_table.py $(BUILD)/test --known dv/known_failures.txt \
  $(filter mp_litmus_%,$(RUNS)) || failed="$$failed litmus";
endef

# Verilator runtime, compiled once and linked into every build. The delay in the
# module pulls in the timing runtime, and the coverage flags the coverage
# runtime that the instrumented builds need. A build option that needs another runtime file, such as
# tracing, will fail to link until it is added here.
RUNTIME_DIR  := $(BUILD)/test/runtime
RUNTIME_OBJS := $(foreach name,verilated verilated_timing verilated_threads verilated_cov, \
                  $(abspath $(RUNTIME_DIR))/$(name).o)

$(RUNTIME_DIR)/Vruntime:
	@mkdir -p $(RUNTIME_DIR)
	@echo "build runtime"
	@printf 'module tnl_runtime;\n  initial #1 $$finish;\nendmodule\n' > $(RUNTIME_DIR)/tnl_runtime.sv
	@$(call timed,$(BUILD)/test/runtime.build) $(VERILATOR) $(VFLAGS) $(COVERAGE_FLAGS) -j 3 --top-module tnl_runtime \
	  -Mdir $(RUNTIME_DIR) -o Vruntime $(RUNTIME_DIR)/tnl_runtime.sv > $(BUILD)/test/runtime.build.log 2>&1 || \
	  { echo "build runtime FAILED, see $(BUILD)/test/runtime.build.log"; rm -f $@; exit 1; }

# An empty VM_GLOBAL_FAST keeps each build from compiling its own copy of the
# runtime. A build at -O0 is compiled as one file, which took about half the CPU
# time of one compile per file with a precompiled header for most units. A build
# at -O1 stays split, because one file or larger files at -O1 took longer.
define build_rule
$(BUILD)/test/$(1)/V$(1): $$($(1)_SRC) $$($(1)_DEPS) $(RTL_FILES) $(MACRO_FILES) $(RUNTIME_DIR)/Vruntime
	@mkdir -p $(BUILD)/test/$(1)
	@echo "build $(1)"
	@$(call timed,$(BUILD)/test/$(1).build) $(VERILATOR) $(VFLAGS) -j $$(or $$($(1)_JOBS),2) \
	  $$(call build_loops,$(1)) $$(call coverage_flags,$(1)) \
	  --top-module $$($(1)_TOP) $$($(1)_PARAMS) \
	  -MAKEFLAGS "OPT_FAST=$$(or $$($(1)_OPT),-O0) OPT_SLOW=-O0 VM_GLOBAL_FAST= \
	    $$(if $$($(1)_OPT),,VM_PARALLEL_BUILDS=0)" \
	  $(foreach object,$(RUNTIME_OBJS),-LDFLAGS $(object)) \
	  -Mdir $(BUILD)/test/$(1) -o V$(1) $$($(1)_SRC) \
	  > $(BUILD)/test/$(1).build.log 2>&1 || \
	  { echo "build $(1) FAILED, see $(BUILD)/test/$(1).build.log"; rm -f $$@; exit 1; }
endef

# Each run writes its coverage data next to its log
# The wall-clock limit only guards the machine. A hang is caught by the
# testbench's cycle watchdog, and the coverage instrumentation makes the
# longest four-hart runs take over 300 s on a loaded machine.
define run_rule
$(BUILD)/test/$(1).result: $(BUILD)/test/$$($(1)_BUILD)/V$$($(1)_BUILD)
	@rm -f $(BUILD)/test/$(1).dat
	@$(call timed,$(BUILD)/test/$(1).run) timeout $$(or $$($(1)_TIMEOUT),1200) $$< +verilator+rand+reset+2 +verilator+seed+$$(or $$($(1)_SEED),1) \
	  +verilator+coverage+file+$(BUILD)/test/$(1).dat $$($(1)_ARGS) > $(BUILD)/test/$(1).log 2>&1; \
	if grep -q "^TEST PASSED" $(BUILD)/test/$(1).log && ! grep -q "TEST FAILED" $(BUILD)/test/$(1).log; \
	then echo PASS > $$@; else echo FAIL > $$@; fi
endef

$(foreach build,$(BUILDS),$(eval $(call build_rule,$(build))))
$(foreach run,$(RUNS),$(eval $(call run_rule,$(run))))

# =============================================================================
# Protocol models (outside CI)
# =============================================================================
include model/model.mk

# =============================================================================
# Synthesis and layout (outside CI)
# =============================================================================
include syn/syn.mk

# =============================================================================
# Mutants
# =============================================================================
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_ROW   := !/^\#/ && $$1 != "id" && NF >= 6

.PHONY: mutants

# One job per row, behind the result of its unmutated run and the shared build
# of the rows of that run
MUTANT_PAIRS    := $(shell awk -F'\t' '$(MUTANT_ROW) {print $$1 ":" $$6}' $(MUTANT_TABLE) 2>/dev/null)
MUTANT_VERDICTS := $(foreach pair,$(MUTANT_PAIRS),$(BUILD)/mutants/m$(firstword $(subst :, ,$(pair)))/verdict)
$(foreach pair,$(MUTANT_PAIRS),$(eval \
  $(BUILD)/mutants/m$(firstword $(subst :, ,$(pair)))/verdict: $(BUILD)/test/$(lastword $(subst :, ,$(pair))).result \
  $(BUILD)/mutants/shared_$(lastword $(subst :, ,$(pair)))/done | $(RUNTIME_DIR)/Vruntime))

mutants:
	@test -s $(MUTANT_TABLE) || { echo "mutants: $(MUTANT_TABLE) missing"; exit 1; }
	@rm -rf $(BUILD)/mutants
	@$(MAKE) --no-print-directory POOL_STEPS=mutants pool
	@$(mutant_report)

# A kill only counts if the unmutated run passes, so rows of a failing run are not run
$(BUILD)/mutants/shared_%/done: $(BUILD)/test/%.result | $(RUNTIME_DIR)/Vruntime
	@mkdir -p $(@D)
	@if grep -qx PASS $<; then BUILD=$(BUILD) MUTANT_RUNTIME="$(RUNTIME_OBJS)" $(call timed,$(@D)) \
	  dv/mutants/run_mutant.sh --shared $*; fi
	@touch $@

$(BUILD)/mutants/m%/verdict:
	@mkdir -p $(@D)
	@if grep -qx PASS $<; then BUILD=$(BUILD) MUTANT_RUNTIME="$(RUNTIME_OBJS)" $(call timed,$(@D)) \
	  dv/mutants/run_mutant.sh $* > /dev/null; \
	else echo unmutated-fail > $@; fi

define mutant_report
killed=0; survived=0; waived=0; missing=0; \
while IFS=$$'\t' read -r id file line old new test waiver; do \
  verdict=$$(cat $(BUILD)/mutants/m$$id/verdict 2>/dev/null || \
    { grep -qsx PASS $(BUILD)/test/$$test.result && echo no-verdict || echo unmutated-fail; }); \
  printf 'm%-3s %-32s %-15s %s\n' "$$id" "$$file:$$line" "$$test" "$$verdict"; \
  case $$verdict in \
    killed)   killed=$$((killed + 1)) ;; \
    survived) survived=$$((survived + 1)) ;; \
    waived)   waived=$$((waived + 1)) ;; \
    *)        missing=$$((missing + 1)) ;; \
  esac; \
done < <(awk -F'\t' '$(MUTANT_ROW)' $(MUTANT_TABLE)); \
echo "mutants: $$killed killed, $$survived survived, $$waived waived, $$missing not run"; \
waivers=$$(awk -F'\t' '$(MUTANT_ROW) && $$7 ~ /^waived:/' $(MUTANT_TABLE) | wc -l); \
if [ $$waivers -gt 2 ]; then echo "mutants: $$waivers waivers, at most 2 allowed"; exit 1; fi; \
[ $$survived -eq 0 ] && [ $$missing -eq 0 ]
endef

# =============================================================================
# Job pool
# =============================================================================
# The pool builds the runtime alone, then runs one make per lane, all sharing
# the job slots. A lane owns its builds and every run and mutant behind them,
# so no build is made twice at once. Make starts a run only on its next pass
# through the list, after every job ahead of it in the list has started, so a
# single list would hold the four-hart runs back until the last unit build had
# started. Each lane has its own list and starts a run soon after its build.
POOL_STEPS ?= test
POOL_LANES := checks $(CI_LANES) unit

run_lane   = $(or $(firstword $(foreach lane,$(CI_LANES),$(if $(filter $($(1)_BUILD),$(LANE_$(lane))),$(lane)))),unit)
lane_runs  = $(foreach run,$(filter $(RUNS),$(LONG_RUNS)) $(filter-out $(LONG_RUNS),$(RUNS)),$(if $(filter $(1),$(call run_lane,$(run))),$(run)))
lane_tests = $(foreach run,$(call lane_runs,$(1)),$(BUILD)/test/$(run).result)
lane_rows  = $(foreach pair,$(MUTANT_PAIRS),$(if $(filter $(1),$(call run_lane,$(lastword $(subst :, ,$(pair))))),\
               $(BUILD)/mutants/m$(firstword $(subst :, ,$(pair)))/verdict))

# The proofs and the elaboration of the largest build, the longest of these
# jobs, start first
POOL_JOBS_checks := $(if $(filter formal,$(POOL_STEPS)),$(FORMAL_RESULTS)) \
                    $(if $(filter elab,$(POOL_STEPS)),$(ELAB_JOBS)) $(if $(filter lint,$(POOL_STEPS)),$(LINT_JOBS))
lane_jobs = $(if $(filter test,$(POOL_STEPS)),$(call lane_tests,$(1))) \
            $(if $(filter mutants,$(POOL_STEPS)),$(call lane_rows,$(1)))

.PHONY: pool pool-lane-%
pool:
	@$(MAKE) --no-print-directory -s $(RUNTIME_DIR)/Vruntime || true
	@$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=target $(addprefix pool-lane-,$(POOL_LANES)) || true

# The runtime is taken as made, because a failed one would otherwise be rebuilt
# by every lane at the same time
pool-lane-%:
	@jobs="$(strip $(if $(filter checks,$*),$(POOL_JOBS_checks),$(call lane_jobs,$*)))"; \
	[ -z "$$jobs" ] || $(MAKE) --no-print-directory -o $(RUNTIME_DIR)/Vruntime $$jobs

# =============================================================================
# Continuous integration
# =============================================================================
ci:
	@test -s $(MUTANT_TABLE) || { echo "mutants: $(MUTANT_TABLE) missing"; exit 1; }
	@rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/mutants
	@rm -f $(TEST_RESULTS) $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory POOL_STEPS="formal elab lint test mutants" pool
	@status=0; failed=""; \
	( $(call report,lint,$(LINT_JOBS),every build clean) ) || failed="$$failed lint"; \
	$(test_tables) \
	dv/summarize.sh $(BUILD)/test dv/known_failures.txt $(RUNS) || failed="$$failed test"; \
	( $(call report,elab,$(ELAB_JOBS),$(ELAB_CLEAN)) ) || failed="$$failed elab"; \
	( $(formal_report) ) || failed="$$failed formal"; \
	( $(mutant_report) ) || failed="$$failed mutants"; \
	$(COVERAGE_REPORT_CALL) || failed="$$failed coverage"; \
	$(job_times) \
	[ -z "$$failed" ] || { echo "make ci: FAILED in$$failed (their lines above)"; status=1; }; \
	exit $$status

# With TIMES=1, the ten jobs that took the most CPU time and the sum over all.
# A time file without its line of seconds fails the step, because the sum
# would silently leave that job out.
define job_times
if [ -n "$(TIMES)" ]; then \
  for file in $(BUILD)/lint/*.time $(BUILD)/elab/*.time $(BUILD)/test/*.time $(BUILD)/mutants/*.time; do \
    [ -f "$$file" ] && awk -v job="$$(basename "$$file" .time)" \
      '/^[0-9.]+ [0-9.]+ [0-9.]+ [0-9]+$$/ {cpu = $$2 + $$3; wall = $$1; peak = $$4 / 1024; found = 1} \
       END {if (found) printf "%8.1f %8.1f %8.0f  %s\n", cpu, wall, peak, job; else printf "unmeasured %s\n", job}' "$$file"; \
  done | sort -rn > $(BUILD)/job_times.txt; \
  echo "longest jobs (CPU seconds, wall seconds, peak MB):"; \
  grep -v '^unmeasured' $(BUILD)/job_times.txt | head -n 10; \
  echo "largest jobs (peak MB):"; \
  grep -v '^unmeasured' $(BUILD)/job_times.txt | sort -k3,3nr | head -n 5 | awk '{printf "%8d  %s\n", $$3, $$4}'; \
  awk '!/^unmeasured/ {cpu += $$1; n++} END {printf "timed jobs: %d, %.1f CPU minutes\n", n, cpu / 60}' $(BUILD)/job_times.txt; \
  if grep -q '^unmeasured' $(BUILD)/job_times.txt; then \
    echo "job times: FAILED, no time in $$(grep '^unmeasured' $(BUILD)/job_times.txt | cut -d' ' -f2 | tr '\n' ' ')"; \
    failed="$$failed job-times"; fi; \
fi;
endef

clean:
	rm -rf $(BUILD)

# Build description of a run, for the mutant runner
print-run-%:
	@echo "$($($*_BUILD)_TOP)|$($($*_BUILD)_SRC)|$($($*_BUILD)_PARAMS)|$($*_ARGS)"
