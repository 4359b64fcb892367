# =============================================================================
# coverage.mk : line, branch and cover point coverage of make test
# =============================================================================

COVERAGE_BUILD  := $(BUILD)/coverage
COVERAGE_FLAGS  := --coverage-line --coverage-user dv/coverage/coverage.vlt
COVERAGE_REPORT := python3 dv/coverage/coverage_report.py

# Same start order as make test
COVERAGE_RUNS := $(filter $(RUNS),$(LONG_RUNS)) $(filter-out $(LONG_RUNS),$(RUNS))

.PHONY: coverage coverage-runs coverage-report

ifdef COVERAGE
# -----------------------------------------------------------------------------
# Inside the coverage build
# -----------------------------------------------------------------------------
# Each run writes its own data file next to its log
$(foreach run,$(RUNS),$(eval $(run)_ARGS += +verilator+coverage+file+$(BUILD)/test/$(run).dat))

# Cover points of the test plan, bound into the top-level benches and the
# data cache testbench
COVER_TOP_BUILDS    := $(filter top top_min top_max top_odd,$(BUILDS))
COVER_DCACHE_BUILDS := $(filter dcache_%,$(BUILDS))
$(foreach build,$(COVER_TOP_BUILDS),$(eval $(build)_SRC += dv/tb/tnl_tb_cover_row.sv dv/tb/tnl_tb_cover.sv))
$(foreach build,$(COVER_DCACHE_BUILDS),$(eval $(build)_SRC += dv/tb/tnl_tb_cover_row.sv))
$(foreach build,$(BUILDS),$(eval $(build)_DEPS += dv/coverage/coverage.vlt))

coverage-runs: $(foreach run,$(COVERAGE_RUNS),$(BUILD)/test/$(run).result)
endif

# -----------------------------------------------------------------------------
# Entry points
# -----------------------------------------------------------------------------
# VFLAGS and RUNTIME_OBJS are set on the command line of the inner make,
# because the build rules expand them when they are read. The runtime is built
# with the same flags, so that it carries the coverage library.
COVERAGE_MAKE = $(MAKE) --no-print-directory -k -j$(JOBS) COVERAGE=1 BUILD=$(COVERAGE_BUILD) \
  VFLAGS="$(VFLAGS) $(COVERAGE_FLAGS)" \
  RUNTIME_OBJS="$(foreach name,verilated verilated_timing verilated_threads verilated_cov,$(abspath $(COVERAGE_BUILD))/test/runtime/$(name).o)"

coverage:
	@mkdir -p $(COVERAGE_BUILD)/test
	@rm -f $(COVERAGE_BUILD)/test/*.result $(COVERAGE_BUILD)/test/*.dat
	@$(COVERAGE_MAKE) coverage-runs || true
	@$(COVERAGE_REPORT) --build $(COVERAGE_BUILD) --known dv/known_failures.txt $(RUNS)

# Report on whatever the last make coverage left, without running anything
coverage-report:
	@$(COVERAGE_REPORT) --build $(COVERAGE_BUILD) --known dv/known_failures.txt $(RUNS)
