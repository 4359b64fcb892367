# =============================================================================
# syn.mk : OpenROAD flow targets for synthesis, timing and layout
# =============================================================================

FLOW_HOME ?= /opt/orfs/flow
ORFS       = $(MAKE) -C $(FLOW_HOME) --no-print-directory
OPENROAD  ?= $(FLOW_HOME)/../tools/install/OpenROAD/bin/openroad

SYN_RTL    = $(abspath $(RTL_FILES))
SYN_CONFIG = DESIGN_CONFIG=$(abspath syn/config.mk) TNL_RTL="$(SYN_RTL)"
PNR_SIZES  = LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1 DCACHE_WAYS 4

.PHONY: synth synth-small synth-unit pnr

# Synthesis, cells per unit and pre-placement timing of one build
# $(1) flow variant, $(2) work folder, $(3) top parameters, $(4) top module
define synth_steps
	@mkdir -p $(2)
	$(ORFS) $(SYN_CONFIG) DESIGN_NAME=$(4) FLOW_VARIANT=$(1) WORK_HOME=$(abspath $(2)) TNL_PARAMS="$(3)" synth
	python3 syn/unit_cells.py $(2)/reports/asap7/$(4)/$(1)/synth_stat.txt $(4) | tee $(2)/unit_cells.txt
	WC_LIB_FILES="$$($(ORFS) $(SYN_CONFIG) FLOW_VARIANT=$(1) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	BC_LIB_FILES="$$($(ORFS) $(SYN_CONFIG) FLOW_VARIANT=$(1) print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: //')" \
	TIMING_ODB=$(2)/results/asap7/$(4)/$(1)/1_synth.odb \
	TIMING_SDC=$(2)/results/asap7/$(4)/$(1)/1_synth.sdc \
	  $(OPENROAD) -exit -no_init syn/timing.tcl > $(2)/timing.txt
	@grep -A4 "group\|TIMING" $(2)/timing.txt | grep -E "TIMING|group|MET|VIOLATED"
endef

# Full-size build
synth:
	$(call synth_steps,default,$(BUILD)/synth,,tnl_top)

# The layout build, for its cell counts
synth-small:
	$(call synth_steps,small,$(BUILD)/synth-small,$(PNR_SIZES),tnl_top)

# One unit alone at its default sizes (UNIT=tnl_lq, UNIT_PARAMS="LQ_ENTRIES 16").
# Its ports carry 30 % of the period each way, so paths that cross the unit
# are pessimistic and only its register-to-register group is final.
UNIT        ?= tnl_lq
UNIT_PARAMS ?=
synth-unit:
	$(call synth_steps,unit,$(BUILD)/synth-$(UNIT),$(UNIT_PARAMS),$(UNIT))

# Smallest shipped build through layout
pnr:
	@mkdir -p $(BUILD)/pnr
	$(ORFS) $(SYN_CONFIG) FLOW_VARIANT=small WORK_HOME=$(abspath $(BUILD)/pnr) TNL_PARAMS="$(PNR_SIZES)"
