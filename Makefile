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

# Smallest shipped build, also the one taken through layout
PNR_PARAMS := -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLOAD_PIPES=1 -GDCACHE_WAYS=4

.PHONY: all ci lint lint-verilator lint-slang elab test model synth pnr clean

all: ci
ci: lint test elab mutants

# =============================================================================
# Lint
# =============================================================================
LINT_CONFIGS := default pnr min max odd
LINT_default :=
LINT_pnr     := $(PNR_PARAMS)
LINT_min     := -GLQ_ENTRIES=16 -GSQ_ENTRIES=12 -GLOAD_PIPES=1 -GDCACHE_WAYS=4 -GMSHR_ENTRIES=2 -GDTLB_ENTRIES=16
LINT_max     := -GLQ_ENTRIES=128 -GSQ_ENTRIES=96 -GLOAD_PIPES=3 -GDCACHE_WAYS=16 -GMSHR_ENTRIES=32 -GDTLB_ENTRIES=64
LINT_odd     := -GLQ_ENTRIES=48 -GSQ_ENTRIES=20 -GDCACHE_WAYS=12

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; $(foreach config,$(LINT_CONFIGS), \
	  echo "verilator lint: $(config)"; \
	  $(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt $(LINT_$(config)) \
	    $(RTL_FILES) $(MACRO_FILES) --top-module tnl_top;)

lint-slang:
	@set -e; $(foreach config,$(LINT_CONFIGS), \
	  echo "slang lint: $(config)"; \
	  $(SLANG) -Irtl --top tnl_top $(LINT_$(config)) $(RTL_FILES) $(MACRO_FILES);)

# =============================================================================
# Elaboration
# =============================================================================
# Every lint build, with the same top-level parameters
elab:
	@mkdir -p $(BUILD)/elab
	@set -e; $(foreach config,$(LINT_CONFIGS), \
	  echo "elab: $(config)"; \
	  $(YOSYS) -q -l $(BUILD)/elab/elab_$(config).log \
	    -p "read_slang -D SYNTHESIS -Irtl --top tnl_top $(subst -G,-G ,$(LINT_$(config))) $(RTL_FILES) syn/macros_bb.v; script syn/elab.ys";)
	@echo "elab: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Tests
# =============================================================================
include dv/tests.mk

VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
          -Irtl -Idv -Idv/tb --x-assign unique --x-initial unique

TEST_RESULTS := $(foreach run,$(RUNS),$(BUILD)/test/$(run).result)

test:
	@rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_RESULTS) || true
	@dv/summarize.sh $(BUILD)/test dv/known_failures.txt $(RUNS)

define build_rule
$(BUILD)/test/$(1)/V$(1): $$($(1)_SRC) $$($(1)_DEPS) $(RTL_FILES) $(MACRO_FILES)
	@mkdir -p $(BUILD)/test/$(1)
	@echo "build $(1)"
	@$(VERILATOR) $(VFLAGS) -j 2 --top-module $$($(1)_TOP) $$($(1)_PARAMS) \
	  -MAKEFLAGS "OPT_FAST=$$(or $$($(1)_OPT),-O0) OPT_SLOW=-O0" \
	  -Mdir $(BUILD)/test/$(1) -o V$(1) $$($(1)_SRC) \
	  > $(BUILD)/test/$(1).build.log 2>&1 || \
	  { echo "build $(1) FAILED, see $(BUILD)/test/$(1).build.log"; rm -f $$@; exit 1; }
endef

define run_rule
$(BUILD)/test/$(1).result: $(BUILD)/test/$$($(1)_BUILD)/V$$($(1)_BUILD)
	@timeout $$(or $$($(1)_TIMEOUT),300) $$< +verilator+rand+reset+2 +verilator+seed+$$(or $$($(1)_SEED),1) \
	  $$($(1)_ARGS) > $(BUILD)/test/$(1).log 2>&1; \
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
MUTANT_RUNS  := $(sort $(shell awk -F'\t' '$(MUTANT_ROW) {print $$6}' $(MUTANT_TABLE) 2>/dev/null))

.PHONY: mutants

# A kill only counts if the unmutated run passes, so rows of a failing run are not run
mutants:
	@test -s $(MUTANT_TABLE) || { echo "mutants: $(MUTANT_TABLE) missing"; exit 1; }
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach run,$(MUTANT_RUNS),$(BUILD)/test/$(run).result) || true
	@rm -rf $(BUILD)/mutants
	@mkdir -p $(BUILD)/mutants
	@awk -F'\t' '$(MUTANT_ROW) {print $$1, $$6}' $(MUTANT_TABLE) | while read -r id run; do \
	  if grep -qx PASS $(BUILD)/test/$$run.result; then echo $$id; \
	  else mkdir -p $(BUILD)/mutants/m$$id; echo unmutated-fail > $(BUILD)/mutants/m$$id/verdict; fi; \
	done | BUILD=$(BUILD) xargs -r -n 1 -P $(JOBS) dv/mutants/run_mutant.sh > /dev/null
	@killed=0; survived=0; waived=0; missing=0; \
	while IFS=$$'\t' read -r id file line old new test waiver; do \
	  verdict=$$(cat $(BUILD)/mutants/m$$id/verdict 2>/dev/null || echo no-verdict); \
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

clean:
	rm -rf $(BUILD)

# Build description of a run, for the mutant runner
print-run-%:
	@echo "$($($*_BUILD)_TOP)|$($($*_BUILD)_SRC)|$($($*_BUILD)_PARAMS)|$($*_ARGS)"
