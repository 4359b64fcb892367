# =============================================================================
# syn.mk : OpenROAD flow targets for synthesis and layout
# =============================================================================

FLOW_HOME ?= /opt/orfs/flow
ORFS       = $(MAKE) -C $(FLOW_HOME) --no-print-directory

SYN_RTL    = $(abspath $(RTL_FILES))

# Full-size build: synthesis and timing only
synth:
	@mkdir -p $(BUILD)/synth
	$(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) FLOW_VARIANT=default \
	  WORK_HOME=$(abspath $(BUILD)/synth) TNL_RTL="$(SYN_RTL)" \
	  TNL_PARAMS="" synth
	$(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) FLOW_VARIANT=default \
	  WORK_HOME=$(abspath $(BUILD)/synth) TNL_RTL="$(SYN_RTL)" \
	  TNL_PARAMS="" floorplan

# Smallest shipped build through layout
pnr:
	@mkdir -p $(BUILD)/pnr
	$(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) FLOW_VARIANT=small \
	  WORK_HOME=$(abspath $(BUILD)/pnr) TNL_RTL="$(SYN_RTL)" \
	  TNL_PARAMS="LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1 DCACHE_WAYS 4"
