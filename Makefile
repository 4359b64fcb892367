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
ci: lint test elab

# =============================================================================
# Lint
# =============================================================================
LINT_CONFIGS := default pnr
LINT_default :=
LINT_pnr     := $(PNR_PARAMS)

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; for config in $(LINT_CONFIGS); do \
	  echo "verilator lint: $$config"; \
	  params="$(LINT_default)"; [ $$config = pnr ] && params="$(LINT_pnr)"; \
	  $(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt $$params \
	    $(RTL_FILES) $(MACRO_FILES) --top-module tnl_top; \
	done

lint-slang:
	@set -e; for config in $(LINT_CONFIGS); do \
	  echo "slang lint: $$config"; \
	  params="$(LINT_default)"; [ $$config = pnr ] && params="$(LINT_pnr)"; \
	  $(SLANG) -Irtl --top tnl_top $$params $(RTL_FILES) $(MACRO_FILES); \
	done

# =============================================================================
# Elaboration
# =============================================================================
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log \
	  -p "read_slang -D SYNTHESIS -Irtl --top tnl_top $(RTL_FILES) syn/macros_bb.v; script syn/elab.ys"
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
$(BUILD)/test/$(1)/V$(1): $$($(1)_SRC) $(RTL_FILES) $(MACRO_FILES)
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

clean:
	rm -rf $(BUILD)

# Build description of a run, for the mutant runner
print-run-%:
	@echo "$($($*_BUILD)_TOP)|$($($*_BUILD)_SRC)|$($($*_BUILD)_PARAMS)|$($*_ARGS)"
