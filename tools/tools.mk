# in-house tool invocations, included by the top Makefile

POPPY ?= poppy
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck

# simulate: $(1) file list, $(2) top, $(3) seed, $(4) plusargs
sim_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) $(4)

# simulate from a random two-state start: $(5) module whose state is drawn
sim_run_random = $(POPPY) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(5) $(4)

# structural checks on the synthesis build
elab_run = $(GATESYN) lint --rules chip --no-latches --top fb_top $(addprefix --ours ,$(RAM_MODELS)) -f $(SYN_F)

# synthesis of the whole block at the slow corner, with the paths between the units of $(SYN_UNITS)
# and the synchronized reset at every instance of $(LAYOUT_UNITS)
synth_run = set -o pipefail; rm -f $(SYN_OUT)/units.txt $(SYN_OUT)/crossing.txt $(SYN_OUT)/reset.txt && \
  rm -rf $(SYN_OUT)/crossing $(SYN_OUT)/reset && \
  NUM_CORES=$(NUM_CORES) SYNTH_SEED=$(SYN_SEED) SYNTH_UNITS='$(SYN_UNITS)' RESET_UNITS='$(LAYOUT_UNITS)' \
  RESET_BUDGET=$(RESET_BUDGET) RESET_SDC=$(SYN_RESET_SDC) \
  $(GATESYN) tools/synth.tcl $(SYN_F) $(SYN_OUT) $(SYN_SDC) fb_top $(SYN_LIBS) && \
  $(PYTHON) tools/unit_area.py $(SYN_OUT)/cell_usage.txt --top fb_top | tee $(SYN_OUT)/units.txt && \
  $(PYTHON) tools/crossing.py $(SYN_OUT) --top fb_top --output $(SYN_OUT)/crossing.txt && \
  $(PYTHON) tools/reset_budget.py $(SYN_OUT) --source $(RESET_SOURCE) --output $(SYN_OUT)/reset.txt

# synthesis of one unit for layout, with the defines of a reduced layout: $(1) unit, $(2) output folder
synth_unit_run = NUM_CORES=$(NUM_CORES) SYNTH_SEED=$(SYN_SEED) VERILOG_DEFINES='$(VERILOG_DEFINES)' $(GATESYN) tools/synth.tcl $(SYN_F) $(2) $(PNR_SDC) $(1) $(SYN_LIBS)

# the stock flow with the router as its OpenROAD executable: $(1) unit, $(2) netlist, $(3) work folder
pnr_run = $(MAKE) -C $(3) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  UNIT=$(1) UNIT_NETLIST=$(abspath $(2)) PNR_DIR=$(abspath pnr) NUM_CORES=$(NUM_CORES) \
  OPENROAD_EXE=$(shell command -v $(LAYPNR))

# equivalence of a routed unit netlist to its RTL: $(1) unit, $(2) netlist, $(3) synthesis stages,
# $(4) work folder
equiv_run = VERILOG_DEFINES='$(VERILOG_DEFINES)' tools/equiv.sh $(1) $(SYN_F) $(2) $(3) $(4) $(EQUIV_BUDGET) $(SYN_LIBS)

# a synthesized netlist from X, with the cell models' timing checks off: $(1) file list, $(2) top,
# $(3) seed, $(4) plusargs
gl_run = $(POPPY) sim -f $(1) --top $(2) --seed $(3) -nospecify --timescale 1ns/1ps $(4)

# A subroutine that reads a signal other than its arguments fails lint. The elaboration of gatesyn
# finds it (SV-222), where the netlist follows the signal at once and a simulator of the standard
# wakes only on the arguments. Poppy runs it as the netlist does unless --pedantic, and warns of
# neither, so both shipped builds are read here.
.PHONY: lint-reads
lint-reads:
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for build in sim syn; do \
	  if [[ $$build == sim ]]; then files='-f $(SIM_F)'; else files='-f $(SYN_F) $(RAM_MODELS)'; fi; \
	  log=$(BUILD)/lint/reads-$$build.log; \
	  $(GATESYN) lint --rules chip --top fb_top $$files > $$log 2>&1 || { cat $$log; status=1; }; \
	  if grep 'SV-222' $$log; then echo "lint-reads: $$build build reads signals inside subroutines"; status=1; fi; \
	done; \
	exit $$status

# the rule above is not the default goal of the Makefile
.DEFAULT_GOAL :=
