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
	@grep -A6 "group\|TIMING corner" $(2)/timing.txt | grep -v WARNING | grep -E "TIMING|group|MET|VIOLATED"
endef

# Full-size build
synth:
	$(call synth_steps,default,$(BUILD)/synth,,tnl_top)

# The layout build, for its cell counts
synth-small:
	$(call synth_steps,small,$(BUILD)/synth-small,$(PNR_SIZES),tnl_top)

# One unit alone at its default sizes (UNIT=tnl_lq, UNIT_PARAMS="LQ_ENTRIES 16").
# Its ports take the budget of the ports of tnl_top, so paths that cross the
# unit are judged against the wrong times and only its register-to-register
# group is final. make pnr-synth times a unit with its own boundary times.
UNIT        ?= tnl_lq
UNIT_PARAMS ?=
synth-unit:
	$(call synth_steps,unit,$(BUILD)/synth-$(UNIT),$(UNIT_PARAMS),$(UNIT))

# =============================================================================
# Layout, unit by unit
# =============================================================================
# Every unit of tnl_top at the layout build's sizes, each its own flow design.
# Units above 40,000 cells after synthesis run at the reduced sizes below,
# and the architecture specification, section 13.2, gives the reason for each.
PNR_HOME  ?= $(BUILD)/pnr
PNR_JOBS  ?= 2
PNR_CORES ?= 3
PNR_RUNS  := io amo alloc pipe sta_pipe mdp dtlb dcache sq lq_ctrl lq_addr sb \
             mshr mshr_queue mshr_snoop mshr_victim mshr_wake

PNR_UNIT_io       := tnl_io
PNR_UNIT_amo      := tnl_amo
PNR_UNIT_alloc    := tnl_alloc
PNR_UNIT_pipe     := tnl_pipe
PNR_UNIT_sta_pipe := tnl_pipe
PNR_UNIT_mdp      := tnl_mdp
PNR_UNIT_dtlb     := tnl_dtlb
PNR_UNIT_dcache   := tnl_dcache
PNR_UNIT_sq       := tnl_sq
PNR_UNIT_lq_ctrl  := tnl_lq_ctrl
PNR_UNIT_lq_addr  := tnl_lq_addr
PNR_UNIT_sb       := tnl_sb
PNR_UNIT_mshr     := tnl_mshr

PNR_PARAMS_io       :=
PNR_PARAMS_amo      :=
PNR_PARAMS_alloc    := LQ_ENTRIES 16 SQ_ENTRIES 12
PNR_PARAMS_pipe     := PIPE_ID 0 IS_STORE 0
PNR_PARAMS_sta_pipe := PIPE_ID 1 IS_STORE 1
PNR_PARAMS_mdp      := LQ_ENTRIES 16 SQ_ENTRIES 12
PNR_PARAMS_dtlb     := DTLB_ENTRIES 32 PORTS 2
PNR_PARAMS_dcache   := DCACHE_WAYS 4 LOAD_PIPES 1
PNR_PARAMS_sq       := SQ_ENTRIES 12 LOAD_PIPES 1
PNR_PARAMS_lq       := LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1
PNR_PARAMS_lq_ctrl  := LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1
PNR_PARAMS_lq_addr  := LQ_ENTRIES 16 LOAD_PIPES 1
PNR_PARAMS_sb       := SB_ENTRIES 8 LOAD_PIPES 1 DCACHE_WAYS 4
PNR_PARAMS_mshr     := MSHR_ENTRIES 2 QUEUE_ENTRIES 2 LQ_ENTRIES 16 LOAD_PIPES 1 DCACHE_WAYS 4

# tnl_mshr is laid out whole at the smallest sizes of its range (2 MSHRs, a
# miss queue of 2), so that paths between its sub-modules get their whole
# cycle. Four sub-modules are also laid out alone at the layout build's sizes
# (LQ 16, 16 MSHRs, 4 ways, one load pipe), with the defaults tnl_mshr passes
# at 16 MSHRs. The other sub-module runs are kept for make pnr-synth.
PNR_UNIT_mshr_coh    := tnl_mshr_coh
PNR_UNIT_mshr_l2     := tnl_mshr_l2
PNR_UNIT_mshr_entry  := tnl_mshr_entry
PNR_UNIT_mshr_intake := tnl_mshr_intake
PNR_UNIT_mshr_queue  := tnl_mshr_queue
PNR_UNIT_mshr_snoop  := tnl_mshr_snoop
PNR_UNIT_mshr_victim := tnl_mshr_victim
PNR_UNIT_mshr_wake   := tnl_mshr_wake
PNR_UNIT_mshr_wbb    := tnl_wbb

PNR_PARAMS_mshr_coh    := MSHR_ENTRIES 16 DCACHE_WAYS 4
PNR_PARAMS_mshr_l2     := MSHR_ENTRIES 16 LOAD_PIPES 1
PNR_PARAMS_mshr_entry  := MSHR_ENTRIES 16 LOAD_PIPES 1
PNR_PARAMS_mshr_intake := MSHR_ENTRIES 16 LOAD_PIPES 1
PNR_PARAMS_mshr_queue  := MSHR_ENTRIES 16 LQ_ENTRIES 16 LOAD_PIPES 1
PNR_PARAMS_mshr_snoop  :=
PNR_PARAMS_mshr_victim :=
PNR_PARAMS_mshr_wake   := MSHR_ENTRIES 16
PNR_PARAMS_mshr_wbb    :=

# Second size of a unit, for its cost per entry (make pnr-synth only)
PNR_UNIT_sq24       := tnl_sq
PNR_PARAMS_sq24     := SQ_ENTRIES 24 LOAD_PIPES 1
PNR_UNIT_sb16       := tnl_sb
PNR_PARAMS_sb16     := SB_ENTRIES 16 LOAD_PIPES 1 DCACHE_WAYS 4

# The whole load queue, laid out as its two halves above (make pnr-synth only)
PNR_UNIT_lq         := tnl_lq
PNR_PARAMS_lq       := LQ_ENTRIES 16 SQ_ENTRIES 12 LOAD_PIPES 1

# $(1) run name; the flow's own folders hold each run under its name
pnr_flow = $(ORFS) $(SYN_CONFIG) DESIGN_NAME=$(PNR_UNIT_$(1)) FLOW_VARIANT=$(1) \
  WORK_HOME=$(abspath $(PNR_HOME)) TNL_PARAMS="$(PNR_PARAMS_$(1))" NUM_CORES=$(PNR_CORES) \
  TNL_PORT_BUDGET=$(abspath $(PNR_HOME)/budget/$(1).tcl)
pnr_results = $(PNR_HOME)/results/asap7/$(PNR_UNIT_$(1))/$(1)

.PHONY: pnr-unit pnr-report pnr-synth pnr-budget pnr-solve

# Boundary times of the nets between runs
pnr-budget:
	python3 syn/port_budget.py check
pnr-solve: ; python3 syn/port_budget_solve.py $(PNR_HOME) 150 $(PNR_RUNS)

pnr: pnr-budget
	@mkdir -p $(PNR_HOME)
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) PNR_CHAIN=1 \
	  $(foreach run,$(PNR_RUNS),$(PNR_HOME)/$(run).done) || true
	python3 syn/pnr_report.py $(PNR_HOME) $(PNR_RUNS)

# A detailed route of 20,000 cells or more took 5 to 22 GB here, and two of
# them beside each other were ended by the kernel. Under make pnr these runs
# follow each other in this order while the smaller runs take the second job,
# and the two largest come last, when the smaller runs are done.
PNR_LARGE := mdp dtlb sq lq_ctrl lq_addr sb dcache mshr
ifeq ($(PNR_CHAIN),1)
$(foreach pair,$(join $(wordlist 2,$(words $(PNR_LARGE)),$(PNR_LARGE)),$(addprefix :,$(filter-out $(lastword $(PNR_LARGE)),$(PNR_LARGE)))), \
  $(eval $(PNR_HOME)/$(firstword $(subst :, ,$(pair))).done: | $(PNR_HOME)/$(lastword $(subst :, ,$(pair))).done))
endif

# One run alone (PNR_RUN=dtlb)
PNR_RUN ?= io
pnr-unit: pnr-budget
	@mkdir -p $(PNR_HOME)
	@rm -f $(PNR_HOME)/$(PNR_RUN).done
	@$(MAKE) --no-print-directory $(PNR_HOME)/$(PNR_RUN).done
	python3 syn/pnr_report.py $(PNR_HOME) $(PNR_RUN)

pnr-report:
	python3 syn/pnr_report.py $(PNR_HOME) $(PNR_RUNS)

# Synthesis alone of one run, for its cells per sub-module and its timing
# before placement. The port lines of the timing report give the slack of
# every port, from which the boundary times are set.
pnr-synth: $(PNR_HOME)/budget/$(PNR_RUN).tcl
	TMPDIR=/tmp $(call pnr_flow,$(PNR_RUN)) synth > $(PNR_HOME)/$(PNR_RUN).synth.log 2>&1
	python3 syn/unit_cells.py $(PNR_HOME)/reports/asap7/$(PNR_UNIT_$(PNR_RUN))/$(PNR_RUN)/synth_stat.txt \
	  $(PNR_UNIT_$(PNR_RUN))
	WC_LIB_FILES="$$($(ORFS) $(SYN_CONFIG) FLOW_VARIANT=$(PNR_RUN) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	BC_LIB_FILES="$$($(ORFS) $(SYN_CONFIG) FLOW_VARIANT=$(PNR_RUN) print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: //')" \
	TIMING_ODB=$(call pnr_results,$(PNR_RUN))/1_synth.odb TIMING_SDC=$(call pnr_results,$(PNR_RUN))/1_synth.sdc \
	TIMING_PORTS=1 $(OPENROAD) -exit -no_init syn/timing.tcl > $(PNR_HOME)/$(PNR_RUN).timing.txt
	@grep -A6 "group\|TIMING corner" $(PNR_HOME)/$(PNR_RUN).timing.txt | grep -v WARNING | grep -E "TIMING|group|MET|VIOLATED"

# A changed boundary time takes the run back to the end of synthesis, where
# the flow reads the constraints
$(PNR_HOME)/budget/%.tcl: syn/port_budget.txt syn/port_budget.py $(RTL_FILES)
	@mkdir -p $(@D)
	python3 syn/port_budget.py tcl $* $@
	rm -f $(call pnr_results,$*)/1_synth.odb

# The flow's own make runs serially with its own flags: under the jobserver
# and -k of make pnr it looked for the SDC files of a step before the step
# that writes them had run, and stopped every run after floorplan.
# A failed run leaves no stamp and no figures, which the report counts, and
# does not hold up the runs behind it.
$(PNR_HOME)/%.done: $(PNR_HOME)/budget/%.tcl
	TMPDIR=/tmp MAKEFLAGS= $(call pnr_flow,$*) > $(PNR_HOME)/$*.log 2>&1 && touch $@ || \
	  echo "layout run $* failed, see $(PNR_HOME)/$*.log"

# =============================================================================
# Netlist checks
# =============================================================================
# GATE_NETLIST is the layout build's netlist from make synth-small. A unit's
# netlist can stand in for its RTL instead (GATE_MODULE=tnl_io), which tries
# the checks on a small netlist.
GATE_NETLIST ?= $(BUILD)/synth-small/results/asap7/tnl_top/small/1_2_yosys.v
GATE_MODULE  ?= tnl_top
GATE_OPS     ?= 400
GATE_SEED    ?= 1
GATE_DIR      = $(BUILD)/gate
GATE_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# Verilator takes the flip-flops of dv/gate/asap7_seq.sv, because a flop of
# the flow's models can take the value of its predecessor on the same edge
GATE_VCELLS   = $(filter-out %/asap7sc7p5t_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) dv/gate/asap7_seq.sv
IVERILOG     ?= iverilog
VVP          ?= vvp

# The netlist's top is renamed, and dv/gate/tnl_top_gate.sv takes its place
# under the tnl_top name with the parameters of the testbench. The whole
# netlist is split into one file per module, and every module of
# GATE_BLOCK_CELLS cells or more is Verilated and compiled alone into a
# library, because one Verilator run of the whole netlist does not fit in the
# memory left beside the other jobs.
GATE_BLOCK_CELLS ?= 10000
GATE_SPLIT        = $(GATE_DIR)/netlist/tnl_top_netlist.v
GATE_DESIGN = $(if $(GATE_UNITS), \
                $(filter-out $(GATE_UNITS:%=rtl/%.sv),$(RTL_FILES)) $(GATE_DIR)/units.v $(GATE_DIR)/units.sv, \
              $(if $(filter tnl_top,$(GATE_MODULE)), \
                rtl/tnl_pkg.sv dv/gate/tnl_top_gate.sv $(GATE_SPLIT) $(GATE_WRAPPERS) $(abspath $(GATE_LIBS)) \
                  -y $(GATE_DIR)/netlist, \
                $(filter-out rtl/$(GATE_MODULE).sv,$(RTL_FILES)) $(GATE_DIR)/netlist.v))

# Units of the whole netlist in an otherwise RTL build (GATE_UNITS="tnl_dtlb
# tnl_sq"), each under its RTL name and parameters, with the modules below it.
# GATE_UNIT_FLAGS="--monitor" prints the units' ports every cycle, and
# "--monitor --rtl-copy" prints them from the RTL in the same wrapper, to diff.
GATE_UNITS      ?=
GATE_UNIT_FLAGS ?=

.PHONY: gate-test gate-reset gate-blocks gate-split gate-top gate-units gate-cells

$(GATE_DIR)/netlist.v: $(GATE_NETLIST)
	@mkdir -p $(@D)
	@test -s $< || { echo "gate: netlist $< missing"; exit 1; }
	sed 's/^module tnl_top(/module tnl_top_netlist(/' $< > $@

gate-split:
	@test -s $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) missing"; exit 1; }
	@mkdir -p $(GATE_DIR)
	python3 dv/gate/split_netlist.py --hier-cells $(GATE_BLOCK_CELLS) $(GATE_NETLIST) $(GATE_DIR)/netlist \
	  > $(GATE_DIR)/split.log
	@head -n 1 $(GATE_DIR)/split.log

# One random top-level run with the reference model on the netlist. The
# netlist build carries no coverage, its C++ is compiled at -O0, and
# at most GATE_JOBS Verilator runs or compiles go at once. The testbench keeps
# its own checks, its assertions and the reference model.
GATE_JOBS    ?= 2
GATE_OPT      = -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
GATE_XFLAGS   = --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style
GATE_VFLAGS   = --binary --timing --assert -Irtl -Idv -Idv/tb +define+TNL_GATE_NETLIST $(GATE_XFLAGS)
# Warnings of the ASAP7 cell models
GATE_WAIVERS := -Wno-SPECIFYIGN -Wno-TIMESCALEMOD
GATE_TIMED    = /usr/bin/time -v -o $(GATE_DIR)/$(1).time
gate_figures  = awk -F': ' '/Elapsed/ {wall = $$2} /Maximum resident/ {peak = $$2} \
                  END {printf "gate: $(1) %s wall, %.1f GB largest process\n", wall, peak / 1048576}' $(GATE_DIR)/$(1).time

-include $(GATE_DIR)/netlist/blocks.mk
GATE_LIBS     = $(foreach block,$(GATE_BLOCKS),$(GATE_DIR)/blocks/$(block)/lib$(block).a)
GATE_WRAPPERS = $(foreach block,$(GATE_BLOCKS),$(GATE_DIR)/blocks/$(block)/$(block).sv)
$(GATE_LIBS): dv/gate/asap7_seq.sv

# $(1) block, $(2) the blocks below it, already built
define gate_block
@mkdir -p $(GATE_DIR)/blocks
$(call GATE_TIMED,blocks/$(1)) $(VERILATOR) --cc --build -j 1 $(GATE_XFLAGS) $(GATE_WAIVERS) $(GATE_OPT) \
  --lib-create $(1) --top-module $(1) -Mdir $(GATE_DIR)/blocks/$(1) $(GATE_DIR)/netlist/$(1).v \
  $(foreach child,$(2),$(GATE_DIR)/blocks/$(child)/$(child).sv) -y $(GATE_DIR)/netlist $(GATE_VCELLS) $(MACRO_FILES) \
  > $(GATE_DIR)/blocks/$(1).log 2>&1 || { tail -n 20 $(GATE_DIR)/blocks/$(1).log; exit 1; }
@$(call gate_figures,blocks/$(1))
endef

gate-blocks: $(GATE_LIBS)

gate-units:
	@test -s $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) missing"; exit 1; }
	@mkdir -p $(GATE_DIR)
	python3 dv/gate/unit_netlist.py --rtl rtl $(GATE_UNIT_FLAGS) $(GATE_NETLIST) $(GATE_DIR)/units.v $(GATE_DIR)/units.sv $(GATE_UNITS)

gate-test: $(if $(GATE_UNITS),gate-units,$(if $(filter tnl_top,$(GATE_MODULE)),gate-split,$(GATE_DIR)/netlist.v))
	@rm -rf $(GATE_DIR)/top
	$(if $(GATE_UNITS),,$(if $(filter tnl_top,$(GATE_MODULE)),$(call GATE_TIMED,blocks) $(MAKE) --no-print-directory -j $(GATE_JOBS) gate-blocks))
	@$(if $(GATE_UNITS),,$(if $(filter tnl_top,$(GATE_MODULE)),$(call gate_figures,blocks)))
	$(MAKE) --no-print-directory gate-top

gate-top:
	$(call GATE_TIMED,top) $(VERILATOR) $(GATE_VFLAGS) $(GATE_WAIVERS) -j $(GATE_JOBS) $(GATE_OPT) \
	  --top-module tb_top $(PNR_PARAMS) -Mdir $(GATE_DIR)/top -o Vgate \
	  $(GATE_DESIGN) $(GATE_VCELLS) $(MACRO_FILES) \
	  dv/tb/tnl_tb_if.sv dv/tb/tnl_tb_pkg.sv dv/tb/tnl_tb_sva.sv dv/tb/tb_top.sv > $(GATE_DIR)/top.build.log 2>&1 || \
	  { tail -n 30 $(GATE_DIR)/top.build.log; exit 1; }
	@$(call gate_figures,top)
	$(call GATE_TIMED,run) $(GATE_DIR)/top/Vgate +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) +test=random \
	  +seed=$(GATE_SEED) +ops=$(GATE_OPS) > $(GATE_DIR)/top.log 2>&1; \
	grep -E "^(MEASURE|TEST)" $(GATE_DIR)/top.log | tail -n 5
	@$(call gate_figures,run)
	@grep -q "^TEST PASSED" $(GATE_DIR)/top.log && ! grep -q "TEST FAILED" $(GATE_DIR)/top.log || \
	  { tail -n 20 $(GATE_DIR)/top.log; exit 1; }

# The flip-flop models of dv/gate/asap7_seq.sv against a shift register. The
# flow's own models run the same bench, and their result is only printed.
gate-cells:
	@mkdir -p $(GATE_DIR)/cells
	@for models in ours flow; do \
	  if [ $$models = ours ]; then cells="$(GATE_VCELLS)"; else cells="$(GATE_CELLS)"; fi; \
	  $(VERILATOR) --binary --timing -j 1 $(GATE_XFLAGS) $(GATE_WAIVERS) --top-module tb_gate_cells \
	    -Mdir $(GATE_DIR)/cells/$$models -o Vcells dv/gate/tb_gate_cells.sv $$cells \
	    > $(GATE_DIR)/cells/$$models.build.log 2>&1 || { tail -n 20 $(GATE_DIR)/cells/$$models.build.log; exit 1; }; \
	  $(GATE_DIR)/cells/$$models/Vcells +verilator+rand+reset+2 > $(GATE_DIR)/cells/$$models.log 2>&1; \
	  echo "gate-cells: $$models models: $$(grep -h '^TEST' $(GATE_DIR)/cells/$$models.log || echo no result)"; \
	done
	@grep -q "^TEST PASSED" $(GATE_DIR)/cells/ours.log

# Reset from unknown state in Icarus: every control output known after it.
# The run without reset must find unknown outputs, or the check proves nothing.
gate_port_bits = $$(awk '/^module tnl_top\(/ {top = 1} top && /^endmodule/ {exit} \
                   top && /^ *output \[[0-9]+:0\] $(1);/ {gsub(/[^0-9:]/, "", $$2); split($$2, range, ":"); \
                   print range[1] + 1; exit}' $(GATE_NETLIST))
gate-reset:
	@test "$(GATE_MODULE)" = tnl_top || { echo "gate-reset: the whole netlist only"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "gate: netlist $(GATE_NETLIST) missing"; exit 1; }
	@mkdir -p $(GATE_DIR)
	$(call GATE_TIMED,reset.build) $(IVERILOG) -g2012 -o $(GATE_DIR)/reset.vvp -s tb_gate_reset \
	  -Ptb_gate_reset.WAKEUP_BITS=$(call gate_port_bits,wakeup_o) \
	  -Ptb_gate_reset.WRITEBACK_BITS=$(call gate_port_bits,writeback_o) \
	  -Ptb_gate_reset.COMPLETION_BITS=$(call gate_port_bits,completion_o) \
	  -Ptb_gate_reset.FLUSH_BITS=$(call gate_port_bits,flush_request_o) \
	  -Ptb_gate_reset.ERROR_BITS=$(call gate_port_bits,bus_error_o) \
	  -Ptb_gate_reset.LQ_FREE_BITS=$(call gate_port_bits,lq_free_o) \
	  -Ptb_gate_reset.SQ_FREE_BITS=$(call gate_port_bits,sq_free_o) \
	  dv/gate/tb_gate_reset.sv $(GATE_NETLIST) $(GATE_CELLS) $(MACRO_FILES) > $(GATE_DIR)/reset.build.log 2>&1 || \
	  { tail -n 30 $(GATE_DIR)/reset.build.log; exit 1; }
	@$(call gate_figures,reset.build)
	$(call GATE_TIMED,reset.run) $(VVP) $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1; grep "^TEST" $(GATE_DIR)/reset.log
	$(call GATE_TIMED,reset.none) $(VVP) $(GATE_DIR)/reset.vvp +no_reset > $(GATE_DIR)/reset_none.log 2>&1; \
	grep "^TEST" $(GATE_DIR)/reset_none.log
	@$(call gate_figures,reset.run)
	@$(call gate_figures,reset.none)
	@grep -q "^TEST PASSED" $(GATE_DIR)/reset.log || { echo "gate-reset: unknown control outputs after reset"; exit 1; }
	@grep -q "^TEST FAILED: [1-9]" $(GATE_DIR)/reset_none.log || \
	  { echo "gate-reset: the run without reset found no unknown output, so the check cannot fail"; exit 1; }
