SHELL := /bin/bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)
PYTHON ?= python3

SIM_F := rtl/fb_top.f
SYN_F := rtl/fb_top_asap7.f
SYN_SDC := syn/fb_top.sdc
SYN_OUT := $(BUILD)/syn
# seed of synthesis; every run of one tree with one seed gives the same netlist
SYN_SEED ?= 0
# top-level units whose paths between each other are reported
SYN_UNITS := u_cmd_proc u_dma g_cluster[0].u_cluster g_cluster[1].u_cluster g_cluster[2].u_cluster \
  g_cluster[3].u_cluster u_ring
# modules laid out alone with make pnr; make synth checks the synchronized reset at every instance
# of them against the reset budget that their layouts assume
LAYOUT_UNITS := fb_isect fb_repeat fb_crd_drop fb_value_unit fb_reducer fb_writer fb_xbar fb_ring_stop \
  fb_lb_tile fb_scanner fb_cluster_cfg fb_merge_acc fb_cmd_proc fb_dma_fill fb_dma_wr_drain fb_dma_tags \
  fb_dma_wr_resp fb_dma_rob fb_dma_wr_stage fb_dma_gather fb_dma_rd_req fb_dma_wr_pick fb_dma_wr fb_dma
RESET_SOURCE := u_rst_sync
RESET_BUDGET := pnr/reset_budget.tcl
SYN_RESET_SDC := syn/fb_top_reset.sdc
RAM_MODELS := $(wildcard rtl/asap7/fakeram*.sv rtl/asap7/fakeregfile*.sv)
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS = $(sort $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_*.lib*)) \
  $(wildcard $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib)

include tools/tools.mk

VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
VLT_JOBS ?= 0
VLT_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VLT_JOBS) -O1
LINT_WAIVERS := lint/verilator.vlt

UNIT_TESTS := $(sort $(patsubst dv/unit/%/test.f,%,$(wildcard dv/unit/*/test.f)))
TOP_TESTS := $(shell awk '!/^\#/ && NF {print $$1}' dv/tests/tests.txt 2>/dev/null)
KNOWN_FAIL := dv/tests/known_failures.txt

# make -j starts jobs in the order it meets them, so the longest runs are listed first
UNIT_FIRST := dma cluster scanner merge cmd fb_props fp32 prims isect
UNIT_ORDER := $(filter $(UNIT_TESTS),$(UNIT_FIRST)) $(filter-out $(UNIT_FIRST),$(UNIT_TESTS))
TOP_FIRST := rand_seed4 rand_seed2 rand_seed5 gather_measure isolation rand write_bw gather_spmm_512 \
  closure_cfg_interrupt gather_mask_rows closure_wdog_load rand_seed3 rand_seed6 spmm_measure_gather \
  spmm_measure random spmm_512 fork_stall
TOP_ORDER := $(filter $(TOP_TESTS),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_TESTS))

UNIT_RESULTS := $(UNIT_ORDER:%=$(BUILD)/test/vlt-unit-%.result) \
  $(UNIT_ORDER:%=$(BUILD)/test/sim-unit-%.result)
VLT_TOP_RESULTS := $(TOP_ORDER:%=$(BUILD)/test/vlt-top-%.result)

# The random regression draws its jobs with the constraint solver, and the two simulators draw
# different jobs from one seed, so its tests run in both. Every other top-level test runs its
# generated case, the same jobs in both, and CI runs it in Verilator alone, whose runs give coverage.
SOLVER_TOP_TESTS := $(shell awk '!/^\#/ && NF && $$2 == "+test=rand" {print $$1}' dv/tests/tests.txt 2>/dev/null)
RANDOM_START_TESTS := regs smoke
SOLVER_ORDER := $(filter $(SOLVER_TOP_TESTS),$(TOP_ORDER))
TOP_RESULTS := $(SOLVER_ORDER:%=$(BUILD)/test/sim-top-%.result) \
  $(RANDOM_START_TESTS:%=$(BUILD)/test/rand-top-%.result)
SIM_TOP_RESULTS := $(TOP_ORDER:%=$(BUILD)/test/sim-top-%.result)
CI_RESULTS := $(UNIT_RESULTS) $(TOP_RESULTS) $(VLT_TOP_RESULTS)
FULL_RESULTS := $(UNIT_RESULTS) $(SIM_TOP_RESULTS) $(filter-out $(SIM_TOP_RESULTS),$(TOP_RESULTS)) \
  $(VLT_TOP_RESULTS)

# coverage of lines, branches and cover points, counted by the Verilator runs of the unit and
# top-level tests
COV := $(BUILD)/cov
COV_CONFIG := dv/cov/coverage.vlt
COV_FLAGS := --coverage-line --coverage-user $(COV_CONFIG)
COV_WAIVERS := dv/cov/waivers.txt
COV_RUNS := $(UNIT_TESTS:%=vlt-unit-%) $(TOP_TESTS:%=vlt-top-%)

# C++ at -O1 rather than -Os, because -Os on a testbench's one large coroutine is the long pole of
# a coverage or top-level build
VLT_CXX_OPT := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# one Verilator model of the top-level testbench, with coverage counters, serves every top-level test
# and the coverage target. Its small files are compiled in groups, because each compile first loads
# the model's precompiled header of about 170 MB.
VLT_TOP := $(BUILD)/test/vlt-top
VLT_TOP_FLAGS := $(COV_FLAGS) --output-groups 48 $(VLT_CXX_OPT)

.PHONY: all lint test test-full test-unit test-top test-sim-top test-vlt-top vlt-top-runs test-summary \
  elab synth mutants coverage clean

all: lint test elab

# lint of each shipped build, the four checks side by side
LINT_CHECKS := lint-vlt-sim lint-vlt-syn lint-slang-sim lint-slang-syn lint-reads
.PHONY: $(LINT_CHECKS)
lint: $(LINT_CHECKS)

lint-vlt-sim:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(SIM_F) --top-module fb_top

lint-vlt-syn:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(SYN_F) $(RAM_MODELS) --top-module fb_top

lint-slang-sim:
	$(SLANG) -q -f $(SIM_F) --top fb_top

lint-slang-syn:
	$(SLANG) -q -f $(SYN_F) $(RAM_MODELS) --top fb_top

# the tests of CI; a listed known failure is reported but does not fail the target
test: test-unit test-top test-vlt-top
	@dv/tests/summary.sh $(KNOWN_FAIL) $(CI_RESULTS)

# the summary of results already run, for a caller that runs the tests among other targets
test-summary:
	@dv/tests/summary.sh $(KNOWN_FAIL) $(CI_RESULTS)

# every test, with the simulator's run of each top-level test as well
test-full: test-unit test-top test-sim-top test-vlt-top
	@dv/tests/summary.sh $(KNOWN_FAIL) $(FULL_RESULTS)

test-unit: $(UNIT_RESULTS)
test-top: $(TOP_RESULTS)
test-sim-top: $(SIM_TOP_RESULTS)

# the top-level tests in Verilator; a failed or timed-out build fails every one of them
test-vlt-top: vlt-top-runs
	@dv/tests/summary.sh $(KNOWN_FAIL) $(VLT_TOP_RESULTS)

# A make of its own builds the model and runs the tests, so that they start as soon as the model is
# built rather than after every other job of the caller has started. It shares the caller's job slots.
vlt-top-runs:
	@$(MAKE) --no-print-directory $(VLT_TOP_RESULTS)

$(BUILD)/test/sim-unit-%.result: $(BUILD)/test/unit-%.f FORCE
	@mkdir -p $(BUILD)/test/sim-unit-$*
	@cd $(BUILD)/test/sim-unit-$* && timeout 300 $(call sim_run,$(abspath $(BUILD))/test/unit-$*.f,tb_$*,$(SEED),) \
	  > ../sim-unit-$*.log 2>&1; echo $$? > ../sim-unit-$*.rc; true
	@dv/tests/judge.sh sim-unit-$* $(BUILD)/test/sim-unit-$*.log $(BUILD)/test/sim-unit-$*.rc > $@

# built with coverage counters, so that each run leaves the coverage data of its unit
$(BUILD)/test/vlt-unit-%.result: $(BUILD)/test/unit-%.f FORCE
	@mkdir -p $(BUILD)/test/vlt-unit-$*
	@( timeout 1200 $(VERILATOR) $(VLT_FLAGS) $(VLT_CXX_OPT) $(COV_FLAGS) -f $(BUILD)/test/unit-$*.f \
	    --top-module tb_$* -Mdir $(BUILD)/test/vlt-unit-$* -o Vtb && \
	  cd $(BUILD)/test/vlt-unit-$* && rm -f coverage.dat && timeout 900 ./Vtb +verilator+seed+$(SEED) ) \
	  > $(BUILD)/test/vlt-unit-$*.log 2>&1; echo $$? > $(BUILD)/test/vlt-unit-$*.rc; true
	@dv/tests/judge.sh vlt-unit-$* $(BUILD)/test/vlt-unit-$*.log $(BUILD)/test/vlt-unit-$*.rc > $@

# file lists with nested lists expanded and absolute paths, so that runs can start in their own folders
$(BUILD)/test/unit-%.f: FORCE
	@mkdir -p $(BUILD)/test
	@dv/tests/flatten.sh dv/unit/$*/test.f > $@

$(BUILD)/test/top.f: FORCE
	@mkdir -p $(BUILD)/test
	@cat $(SIM_F) dv/tb/tb.f > $(BUILD)/test/top-raw.f
	@dv/tests/flatten.sh $(BUILD)/test/top-raw.f > $@

# wall-clock limit of one top-level run; the random regression's seeds take about five minutes on
# a loaded machine and twice that beside every other test of CI
TOP_TIMEOUT ?= 1200

$(BUILD)/test/sim-top-%.result: $(BUILD)/test/top.f FORCE
	@mkdir -p $(BUILD)/test/sim-top-$*
	@( read -r seed args < <(dv/tests/top_case.sh $* $(BUILD)/test/sim-top-$*) && \
	  cd $(BUILD)/test/sim-top-$* && \
	  timeout $(TOP_TIMEOUT) $(call sim_run,$(abspath $(BUILD))/test/top.f,tb_top,$$seed,$$args) ) \
	  > $(BUILD)/test/sim-top-$*.log 2>&1; echo $$? > $(BUILD)/test/sim-top-$*.rc; true
	@dv/tests/judge.sh sim-top-$* $(BUILD)/test/sim-top-$*.log $(BUILD)/test/sim-top-$*.rc > $@

# the model has a file list of its own, because the simulator's runs rewrite top.f beside its build
$(VLT_TOP).rc: FORCE
	@mkdir -p $(VLT_TOP)
	@cat $(SIM_F) dv/tb/tb.f > $(VLT_TOP)/top-raw.f
	@dv/tests/flatten.sh $(VLT_TOP)/top-raw.f > $(VLT_TOP)/top.f
	@timeout 1800 $(VERILATOR) $(VLT_FLAGS) $(VLT_TOP_FLAGS) -f $(VLT_TOP)/top.f --top-module tb_top \
	  -Mdir $(VLT_TOP) -o Vtb > $(VLT_TOP)-build.log 2>&1; echo $$? > $@

$(BUILD)/test/vlt-top-%.result: $(VLT_TOP).rc FORCE
	@mkdir -p $(BUILD)/test/vlt-top-$*
	@( read -r seed args < <(dv/tests/top_case.sh $* $(BUILD)/test/vlt-top-$*) && \
	  { [[ $$(cat $<) == 0 ]] || { echo "%Error: model build failed, see $(VLT_TOP)-build.log"; exit 1; }; } && \
	  cd $(BUILD)/test/vlt-top-$* && rm -f coverage.dat && \
	  timeout $(TOP_TIMEOUT) $(abspath $(VLT_TOP))/Vtb +verilator+seed+$$seed $$args ) \
	  > $(BUILD)/test/vlt-top-$*.log 2>&1; echo $$? > $(BUILD)/test/vlt-top-$*.rc; true
	@dv/tests/judge.sh vlt-top-$* $(BUILD)/test/vlt-top-$*.log $(BUILD)/test/vlt-top-$*.rc > $@

# the same tests from a random two-state start of every register in the block
$(BUILD)/test/rand-top-%.result: $(BUILD)/test/top.f FORCE
	@mkdir -p $(BUILD)/test/rand-top-$*
	@( read -r seed args < <(dv/tests/top_case.sh $* $(BUILD)/test/rand-top-$*) && \
	  cd $(BUILD)/test/rand-top-$* && \
	  timeout $(TOP_TIMEOUT) $(call sim_run_random,$(abspath $(BUILD))/test/top.f,tb_top,$$seed,$$args,fb_top) ) \
	  > $(BUILD)/test/rand-top-$*.log 2>&1; echo $$? > $(BUILD)/test/rand-top-$*.rc; true
	@dv/tests/judge.sh rand-top-$* $(BUILD)/test/rand-top-$*.log $(BUILD)/test/rand-top-$*.rc > $@

# coverage of the Verilator runs of the tests, which must have passed (or be listed as known
# failures) and left their data; the report fails below 90% of the lines or branches under rtl/,
# in total or in any file, and on any cover point not hit that has no exclusion
coverage: vlt-top-runs $(UNIT_ORDER:%=$(BUILD)/test/vlt-unit-%.result)
	@mkdir -p $(COV)
	@status=0; data=(); \
	for run in $(COV_RUNS); do \
	  if ! grep -q ' PASS$$' $(BUILD)/test/$$run.result 2>/dev/null && \
	    ! awk '!/^#/ && NF {print $$1}' $(KNOWN_FAIL) | grep -qx "$$run"; then \
	    echo "coverage: $$run did not pass: $$(cat $(BUILD)/test/$$run.result 2>/dev/null)"; status=1; \
	  elif [[ ! -s $(BUILD)/test/$$run/coverage.dat ]] && \
	    awk '!/^#/ && NF {print $$1}' $(KNOWN_FAIL) | grep -qx "$$run"; then \
	    echo "coverage: $$run is a known failure and left no coverage data"; \
	  elif [[ ! -s $(BUILD)/test/$$run/coverage.dat ]]; then \
	    echo "coverage: $$run left no coverage data"; status=1; \
	  else data+=($(BUILD)/test/$$run/coverage.dat); fi; \
	done; \
	if (( $${#data[@]} == 0 )); then echo "coverage: no coverage data"; exit 1; fi; \
	$(VERILATOR_COVERAGE) --write $(COV)/merged.dat "$${data[@]}" || exit 1; \
	set -o pipefail; \
	$(PYTHON) dv/cov/report.py --min 90 --waivers $(COV_WAIVERS) --known-misses dv/cov/known_misses.txt $(COV)/merged.dat | tee $(COV)/report.txt || status=1; \
	echo "coverage: $${#data[@]} of $(words $(COV_RUNS)) runs merged"; \
	exit $$status

FORCE:

# structural checks: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(elab_run)

# synthesis of the whole block against the slow corner
synth:
	@mkdir -p $(SYN_OUT)
	$(synth_run)

# layout of one unit from its own synthesis, with one configuration and SDC for every unit;
# make pnr UNIT=fb_isect
UNIT ?= fb_isect
NUM_CORES ?= 2
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/unit.sdc
PNR_OUT = $(BUILD)/pnr/$(UNIT)
# The DMA whole is laid out with one cluster, its synthesis and equivalence alone given the define,
# because at the block's four clusters it is far past what the flow takes in one piece.
LAYOUT_CLUSTERS ?= 1
REDUCED_UNITS ?= fb_dma
VERILOG_DEFINES ?= $(if $(filter $(UNIT),$(REDUCED_UNITS)),-D FB_LAYOUT_CLUSTERS=$(LAYOUT_CLUSTERS))
PNR_RESULTS = $(PNR_OUT)/flow/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_OUT)/flow/reports/asap7/$(UNIT)/base
PNR_LOGS = $(PNR_OUT)/flow/logs/asap7/$(UNIT)/base

.PHONY: synth-unit pnr pnr-check equiv
synth-unit:
	@mkdir -p $(PNR_OUT)/syn
	$(call synth_unit_run,$(UNIT),$(PNR_OUT)/syn) > $(PNR_OUT)/syn/synth.log 2>&1 || \
	  { tail -20 $(PNR_OUT)/syn/synth.log; exit 1; }

pnr: synth-unit
	@rm -rf $(PNR_OUT)/flow && mkdir -p $(PNR_OUT)/flow
	$(call pnr_run,$(UNIT),$(PNR_OUT)/syn/$(UNIT).v,$(PNR_OUT)/flow) > $(PNR_OUT)/flow.log 2>&1 || \
	  { tail -30 $(PNR_OUT)/flow.log; $(MAKE) pnr-check UNIT=$(UNIT); exit 1; }
	$(MAKE) pnr-check UNIT=$(UNIT)

# judges a finished layout from the flow's own reports and logs
pnr-check:
	set -o pipefail; $(PYTHON) pnr/check.py --unit $(UNIT) --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
	  --results $(PNR_RESULTS) | tee $(PNR_OUT)/summary.txt

# equivalence of the routed netlist of UNIT to its RTL; only a proof passes
EQUIV_BUDGET ?= 900
equiv:
	@mkdir -p $(PNR_OUT)
	$(call equiv_run,$(UNIT),$(PNR_RESULTS)/6_final.v,$(PNR_OUT)/syn/stages,$(PNR_OUT)/equiv)

# gate level, outside CI: the whole-block netlist of make synth with the ASAP7 cell models and the
# macros' own simulation models; gl-reset starts it from X and checks its control outputs after
# reset, gl-smoke runs the smoke test on it. FB_GATE_LEVEL leaves out of the testbench the binds
# into the block's units and the tests that name signals inside it. gl-macros checks the macros'
# models alone: contents not reset, and unknown enables and addresses corrupting
GL := $(BUILD)/gl
GL_NETLIST := $(SYN_OUT)/fb_top.v
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GL_PACKAGES := rtl/pkg/fb_pkg.sv rtl/cluster/fb_scanner_pkg.sv rtl/dma/fb_dma_pkg.sv rtl/cmd/fb_cmd_pkg.sv

.PHONY: gl-reset gl-smoke gl-macros
$(GL)/design.f: FORCE
	@test -s $(GL_NETLIST) || { echo "gate level: no netlist $(GL_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GL)
	@printf '%s\n' +incdir+rtl/include $(GL_PACKAGES) $(ASAP7_CELL_MODELS) $(RAM_MODELS) $(GL_NETLIST) \
	  > $(GL)/design-raw.f
	@dv/tests/flatten.sh $(GL)/design-raw.f > $@

gl-reset: $(GL)/design.f
	@mkdir -p $(GL)/reset
	@cat $< > $(GL)/reset.f && realpath syn/tb_gl_reset.sv >> $(GL)/reset.f
	cd $(GL)/reset && timeout 1800 $(call gl_run,$(abspath $(GL))/reset.f,tb_gl_reset,$(SEED),) \
	  > ../reset.log 2>&1; echo $$? > ../reset.rc; true
	@dv/tests/judge.sh gl-reset $(GL)/reset.log $(GL)/reset.rc | tee $(GL)/reset.result
	@grep -q ' PASS$$' $(GL)/reset.result

# the test of tests.txt that gl-smoke runs; make gl-smoke GL_TEST=regs
GL_TEST ?= smoke
GL_TOP = $(GL)/top-$(GL_TEST)

gl-smoke: $(GL)/design.f
	@mkdir -p $(GL_TOP)
	@{ echo +define+FB_GATE_LEVEL; cat $<; dv/tests/flatten.sh dv/tb/tb.f; } > $(GL_TOP).f
	@( read -r seed args < <(dv/tests/top_case.sh $(GL_TEST) $(GL_TOP)) && \
	  cd $(GL_TOP) && timeout 3600 $(call gl_run,$(abspath $(GL_TOP)).f,tb_top,$$seed,$$args) ) \
	  > $(GL_TOP).log 2>&1; echo $$? > $(GL_TOP).rc; true
	@dv/tests/judge.sh gl-$(GL_TEST) $(GL_TOP).log $(GL_TOP).rc | tee $(GL_TOP).result
	@grep -q ' PASS$$' $(GL_TOP).result

# the macros' simulation models from X, without the netlist
gl-macros:
	@mkdir -p $(GL)/macros
	@realpath $(RAM_MODELS) syn/tb_gl_macros.sv > $(GL)/macros.f
	@cd $(GL)/macros && timeout 300 $(call sim_run,$(abspath $(GL))/macros.f,tb_gl_macros,$(SEED),) \
	  > ../macros.log 2>&1; echo $$? > ../macros.rc; true
	@dv/tests/judge.sh gl-macros $(GL)/macros.log $(GL)/macros.rc | tee $(GL)/macros.result
	@grep -q ' PASS$$' $(GL)/macros.result

# planted faults, each applied to a copy of the tree; the rows run MUTANT_JOBS at a time, outside
# the job slots of make
MUTANT_JOBS ?= 3
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(BUILD)/mutants

# formal proofs, one make job per file in formal/, whose tasks take job slots of make; any status
# but PASS fails the target. The wall-clock limits are far above the proofs' CPU time, because CI
# runs them beside every other check
FORMAL_TIMEOUT ?= 4500
FORMAL_FIRST := fb_dma_rd_req fb_merge_node fb_dma_read fb_cmd_jobs fb_ring fb_xbar
FORMAL_ALL := $(sort $(basename $(notdir $(wildcard formal/*.sby))))
FORMAL_JOBS := $(filter $(FORMAL_ALL),$(FORMAL_FIRST)) $(filter-out $(FORMAL_FIRST),$(FORMAL_ALL))

.PHONY: formal $(FORMAL_JOBS:%=formal-%)
formal: $(FORMAL_JOBS:%=formal-%)
	@test -n "$(FORMAL_ALL)" || { echo "FAIL formal: no proof job in formal/"; exit 1; }

$(FORMAL_JOBS:%=formal-%): formal-%:
	@mkdir -p $(BUILD)/formal
	@TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f --prefix $(BUILD)/formal/$* formal/$*.sby \
	  > $(BUILD)/formal/$*.log 2>&1; rc=$$?; \
	grep -h 'DONE (' $(BUILD)/formal/$*.log | sed 's/^SBY [0-9:]* //'; \
	if [ $$rc -ne 0 ]; then echo "FAIL $* (exit $$rc, see $(BUILD)/formal/$*.log)"; exit 1; fi

clean:
	rm -rf $(BUILD)
.PRECIOUS: $(BUILD)/test/unit-%.f
