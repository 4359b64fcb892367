# =============================================================================
# coverage.mk : coverage instrumentation of make test, merge and report
# =============================================================================

COVERAGE_DIR    := $(BUILD)/coverage
COVERAGE_FLAGS  := --coverage-line --coverage-user --coverage-per-instance dv/coverage/coverage.vlt
COVERAGE_REPORT := python3 dv/coverage/coverage_report.py

.PHONY: coverage coverage-report coverage-unique

# -----------------------------------------------------------------------------
# Builds without instrumentation
# -----------------------------------------------------------------------------
# The runs of mp reach no line, branch, toggle or cover point that the other
# runs miss, and the counters made them run about 2.6 times longer. mp_min
# keeps its instrumentation, because only mp_min_random reaches two branches
# of tnl_lq_order.
COVERAGE_OFF := mp

coverage_flags = $(if $(filter $(1),$(COVERAGE_OFF)),,$(COVERAGE_FLAGS))

# Runs that write a data file
COVERAGE_RUNS = $(foreach run,$(RUNS),$(if $(filter $($(run)_BUILD),$(COVERAGE_OFF)),,$(run)))

# -----------------------------------------------------------------------------
# Cover modules bound into the builds of make test
# -----------------------------------------------------------------------------
# Chosen by what a build compiles, so that a new build gets them unasked: the
# test plan points need the top-level bench, the same-row, victim choice and
# probe points the data cache, and the state, message and toggle points the
# whole tnl_top.
COVER_PLAN  := dv/tb/tnl_tb_cover.sv
COVER_ROW   := dv/tb/tnl_tb_cover_row.sv dv/tb/tnl_tb_cover_coh.sv
COVER_STATE := dv/tb/tnl_tb_cover_toggle.sv dv/tb/tnl_tb_cover_state.sv

cover_sources = $(if $(filter rtl/tnl_dcache.sv,$($(1)_SRC)),$(COVER_ROW)) \
                $(if $(filter rtl/tnl_top.sv,$($(1)_SRC)),$(COVER_STATE)) \
                $(if $(filter tb_top,$($(1)_TOP)),$(COVER_PLAN))

$(foreach build,$(BUILDS),$(eval $(build)_SRC  += $(call cover_sources,$(build))))
$(foreach build,$(BUILDS),$(eval $(build)_DEPS += dv/coverage/coverage.vlt))

# -----------------------------------------------------------------------------
# Entry points
# -----------------------------------------------------------------------------
# Every run of make test writes <run>.dat beside its log. make coverage runs
# what is out of date, like make test without its clean start, then merges
# and reports. make ci calls only the report.
COVERAGE_REPORT_CALL = $(COVERAGE_REPORT) --build $(BUILD)/test --out $(COVERAGE_DIR) \
  --known dv/known_failures.txt $(COVERAGE_RUNS)

coverage:
	@$(MAKE) --no-print-directory POOL_STEPS=test pool
	@$(COVERAGE_REPORT_CALL)

# Report on the data that the last make test left, running nothing
coverage-report:
	@$(COVERAGE_REPORT_CALL)

# Points that only the runs matching UNIQUE (a regular expression) hit, over
# the data that the last make test left, to show what a build adds
coverage-unique:
	@test -n "$(UNIQUE)" || { echo "coverage-unique: set UNIQUE, for example UNIQUE=^mp_"; exit 1; }
	@python3 dv/coverage/coverage_unique.py --build $(BUILD)/test --match '$(UNIQUE)' $(COVERAGE_RUNS)
