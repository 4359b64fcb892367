# =============================================================================
# config.mk : OpenROAD flow configuration for tnl_top on ASAP7
# =============================================================================

export PLATFORM            = asap7
export DESIGN_NAME        ?= tnl_top
export DESIGN_NICKNAME     = $(DESIGN_NAME)

export VERILOG_FILES       = $(TNL_RTL)
export VERILOG_INCLUDE_DIRS = $(dir $(firstword $(TNL_RTL)))
export VERILOG_TOP_PARAMS  = $(TNL_PARAMS)
export SDC_FILE            = $(dir $(DESIGN_CONFIG))constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      :=
export SYNTH_HIERARCHICAL  = 1

# Macros: tag rows, store-set table and data banks
TNL_MACROS                 = fakeram7_64x256 fakeram7_256x32 fakeregfile_64x64
export ADDITIONAL_LEFS     = $(foreach m,$(TNL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(TNL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair runs after clock-tree synthesis and global route on estimated
# parasitics, and nothing repairs hold after detailed route. The routed wires
# moved the worst fast-corner hold path of tnl_io by about 3 ps (+0.6 ps after
# global route, -2.2 ps at the end), so every repair leaves 5 ps in hand.
export HOLD_SLACK_MARGIN   = 5

# Pins sit two tracks apart on M4 and M5, about 10 per um of die perimeter.
# These sub-modules of tnl_mshr have more port bits than a die of 40 %
# utilization has pin positions, so their cores are sized for the ports with
# about 10 % of the positions spare. Port bits against positions at 40 %:
# snoop 2,081 against 1,552, wake 2,223 against about 1,780, intake 4,194
# against about 2,210 and l2 5,543 against about 3,690.
UTILIZATION_tnl_mshr_snoop  = 17
UTILIZATION_tnl_mshr_wake   = 20
UTILIZATION_tnl_mshr_intake = 9
UTILIZATION_tnl_mshr_l2     = 14
export CORE_UTILIZATION    = $(or $(UTILIZATION_$(DESIGN_NAME)),40)
export PLACE_DENSITY       = 0.55
# The data macros of tnl_dcache leave channels too narrow for the bank data
# and way masks at a 2 um halo, where global route overflowed. A 4 um halo
# needs the lower utilization for the macro placer to find a tiling.
HALO_tnl_dcache            = 4 4
UTILIZATION_tnl_dcache     = 30
export MACRO_PLACE_HALO    = $(or $(HALO_$(DESIGN_NAME)),2 2)
export GDS_ALLOW_EMPTY     = fake.*

# Slack per corner, cells and routing for make pnr
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corners.tcl
