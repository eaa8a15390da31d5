# glenelg-mss build, lint and test entry points

SHELL := /bin/bash
BUILD ?= build
UNIT_TESTS := bank dram regs route port rsv cache sram_asap7
export TMPDIR ?= /tmp


.PHONY: ci
.PHONY: all lint test elab elab-reduced elab-full model synth synth-flat pnr netlist netlist-test netlist-reset clean $(addprefix test-,$(UNIT_TESTS)) test-top test-top-rsv

all: lint test elab

# the per-landing check
ci: lint test elab formal

# lint: verilator -Wall and slang on both shipped builds
lint:
	verilator --lint-only -Wall -Wno-fatal rtl/lint.vlt -f rtl/glg_reduced.f -f rtl/glg_chk.f --top-module glg_mss 2>&1 | tee $(BUILD)/lint_reduced.log; \
	  ! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_reduced.log
	verilator --lint-only -Wall -Wno-fatal rtl/lint.vlt -f rtl/glg_full.f -f rtl/glg_chk.f --top-module glg_mss 2>&1 | tee $(BUILD)/lint_full.log; \
	  ! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_full.log
	slang --error-limit 20 -Weverything -Wno-unused-but-set-variable -f rtl/glg_reduced.f -f rtl/glg_chk.f --top glg_mss
	slang --error-limit 20 -Weverything -Wno-unused-but-set-variable -f rtl/glg_full.f -f rtl/glg_chk.f --top glg_mss

# test: unit testbenches, then the top-level suite
test: $(addprefix test-,$(UNIT_TESTS)) test-top test-top-rsv

$(addprefix test-,$(UNIT_TESTS)): test-%:
	$(MAKE) -C dv/$*

test-top:
	$(MAKE) -C dv/top

test-top-rsv:
	$(MAKE) -C dv/top_rsv

# elab: yosys reads the whole design and checks for latches, loops and bad nets.
# An undriven net reaches the flattened netlist as an x constant, so any net
# tied to x fails the check.
ELAB_CHECK = hierarchy -top glg_mss; proc; flatten; opt_expr -mux_undef; opt_clean; \
  check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr

elab: elab-reduced elab-full

elab-reduced elab-full: elab-%:
	yosys -q -l $(BUILD)/elab_$*.log \
	  -p 'read_slang -f rtl/glg_$*.f --top glg_mss; $(ELAB_CHECK); write_rtlil $(BUILD)/elab_$*.il'
	@! grep -E "^  connect .*[0-9]+'[01]*x" $(BUILD)/elab_$*.il | cut -c1-160 | grep . \
	  || { echo "elab-$*: nets tied to x (undriven)"; exit 1; }

model:
	$(MAKE) -f model/model.mk model

# synth and pnr: the OpenROAD flow on ASAP7, run outside CI
FLOW_CORES ?= 2
SYN_WORK = $(abspath $(BUILD))/syn
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(FLOW_CORES)
SYNTH_FLOW = $(FLOW) GLG_BUILD=full GLG_TOP=glg_mss WORK_HOME=$(SYN_WORK)/full
SYNTH_RESULTS = $(SYN_WORK)/full/results/asap7/glg_mss_full/base
SYNTH_REPORTS = $(SYN_WORK)/full/reports/asap7/glg_mss_full/base
PNR_UNITS ?= cache axi_port be_arb xbar dram_sched regs bank_quad slot_sched

# The twelve ports alone come to well over a million cells, too many for flat
# synthesis on one host, so make synth times each top-level unit at full size
# from the same config and constraints. The partition carries the
# cache, tag, miss handling, arbiter, banks, atomics, slot table and DRAM
# scheduler. glg_mss itself adds only the timing-engine input flops.
SYNTH_UNITS ?= partition axi_port xbar regs

synth: $(addprefix synth-unit-,$(SYNTH_UNITS))
	cat $(foreach u,$(SYNTH_UNITS),$(SYN_WORK)/$(call UNIT_TOP,$(u))_full_unit_paths.rpt)

# flat synthesis of the whole design, kept for hosts with the memory for it
synth-flat:
	$(SYNTH_FLOW) synth
	python3 syn/unit_paths.py units --rtlil $(SYNTH_RESULTS)/1_1_yosys_canonicalize.rtlil \
	  --out $(SYN_WORK)/units_full.tcl
	GLG_UNITS_TCL=$(SYN_WORK)/units_full.tcl $(SYNTH_FLOW) run \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing
	python3 syn/unit_paths.py report --rtlil $(SYNTH_RESULTS)/1_1_yosys_canonicalize.rtlil \
	  --dir $(SYNTH_REPORTS)/units --out $(SYN_WORK)/glg_mss_full_unit_paths.rpt
	cp $(SYNTH_REPORTS)/synth_stat.txt $(SYN_WORK)/glg_mss_full_stat.txt
	cat $(SYNTH_REPORTS)/synth_timing_summary.rpt

# a unit with interface ports goes through its flat wrapper in rtl/syn
UNIT_TOP = $(if $(wildcard rtl/syn/glg_$(1)_flat.sv),glg_$(1)_flat,glg_$(1))
UNIT_ARGS = GLG_TOP=$(call UNIT_TOP,$(1)) \
  $(if $(wildcard rtl/syn/glg_$(1)_flat.sv),GLG_EXTRA_FILES=$(CURDIR)/rtl/syn/glg_$(1)_flat.sv)

# one unit alone at full size, timed like the whole design
synth-unit-%:
	$(FLOW) GLG_BUILD=full $(call UNIT_ARGS,$*) WORK_HOME=$(SYN_WORK)/units synth
	python3 syn/unit_paths.py units \
	  --rtlil $(SYN_WORK)/units/results/asap7/$(call UNIT_TOP,$*)_full/base/1_1_yosys_canonicalize.rtlil \
	  --out $(SYN_WORK)/units_$*.tcl
	GLG_UNITS_TCL=$(SYN_WORK)/units_$*.tcl $(FLOW) GLG_BUILD=full $(call UNIT_ARGS,$*) \
	  WORK_HOME=$(SYN_WORK)/units run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing
	python3 syn/unit_paths.py report \
	  --rtlil $(SYN_WORK)/units/results/asap7/$(call UNIT_TOP,$*)_full/base/1_1_yosys_canonicalize.rtlil \
	  --dir $(SYN_WORK)/units/reports/asap7/$(call UNIT_TOP,$*)_full/base/units \
	  --out $(SYN_WORK)/$(call UNIT_TOP,$*)_full_unit_paths.rpt

# netlist checks on the reduced glg_mss after synthesis. Verilator cannot read
# the library's flop primitives, so the flow's flop models stand in there, and
# the reset check in icarus keeps the library models, which start from x.
NETLIST_WORK = $(SYN_WORK)/netlist
NETLIST = $(NETLIST_WORK)/results/asap7/glg_mss_reduced/base/1_2_yosys.v
GATE_BUILD = $(abspath $(BUILD))/gate
ASAP7_VERILOG = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_COMB = $(addprefix $(ASAP7_VERILOG)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)
GATE_MACROS = $(wildcard $(CURDIR)/syn/models/*.v)
NETLIST_TESTS ?= smoke_scratchpad cache_fill_evict

netlist:
	$(FLOW) GLG_BUILD=reduced GLG_TOP=glg_mss WORK_HOME=$(NETLIST_WORK) synth

netlist-test: netlist
	$(MAKE) -C dv/top suite TESTS="$(NETLIST_TESTS)" SIM_BUILD=$(GATE_BUILD)/top \
	  VERILOG_SOURCES="$(CURDIR)/rtl/glg_pkg.sv $(NETLIST) $(ASAP7_COMB) $(ASAP7_VERILOG)/dff.v \
	  $(CURDIR)/dv/gate/asap7_dff_verilator.v $(GATE_MACROS) $(CURDIR)/dv/common/glg_dram_model.sv \
	  $(CURDIR)/dv/top/tb_glg.sv" \
	  EXTRA_ARGS="+define+GLG_REDUCED -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O1"

netlist-reset: netlist
	mkdir -p $(GATE_BUILD)
	rm -f $(GATE_BUILD)/reset.vvp
	iverilog -g2012 -DGLG_REDUCED -s tb_gate_reset -o $(GATE_BUILD)/reset.vvp rtl/glg_pkg.sv $(NETLIST) \
	  $(ASAP7_COMB) $(ASAP7_VERILOG)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GATE_MACROS) \
	  dv/gate/tb_gate_reset.sv 2>&1 | grep -v 'sorry: ifnone' || true
	vvp -n $(GATE_BUILD)/reset.vvp | tee $(GATE_BUILD)/reset.log
	grep -q '^PASS' $(GATE_BUILD)/reset.log

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(FLOW) GLG_BUILD=reduced $(call UNIT_ARGS,$*) WORK_HOME=$(SYN_WORK)/pnr
	$(FLOW) GLG_BUILD=reduced $(call UNIT_ARGS,$*) WORK_HOME=$(SYN_WORK)/pnr run \
	  RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))

# mutants: the mutant table rows of the units whose own tests pass
MUTANT_UNITS = bank dram port regs route rsv
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)

# coverage: line and branch coverage of the design files over the unit and
# top-level suites, merged with verilator_coverage, and the cover points of the
# checkers. It fails below COV_MIN percent of lines or branches, on a cover
# point never hit, and on a run that leaves no data. A suite with a failing test
# is listed, and its data still counts. The figures cover the files of the
# full-build list, measured on the builds the suites run (mostly reduced).
# Packages are left out because they hold only types, constants and functions
# that are counted where they are called, and checkers and testbenches are not
# design files.
#
# Every simulator names its data file after its results file, so the top-level
# suites, which start one simulator per test, keep one file per test. The two
# top-level suites build the same testbench, so they share one build. Some
# testbenches pass RTL files as arguments rather than sources, so every build
# depends on all of rtl/ to keep it from going stale. Coverage counters keep
# Verilator from splitting an always_comb block whose outputs feed back into it
# through another block, which it then reports as UNOPTFLAT, so that warning is
# off here (elab checks for real combinational loops). The coverage tables make
# the constructor code too large for gcc to optimize in reasonable time, so it
# is compiled at -O0 and the rest at -O1.
COV_DIR = $(abspath $(BUILD))/coverage
COV_MIN ?= 90
COV_UNITS = bank dram regs port rsv cache
COV_ROUTE = cube_map slot_sched xbar
COV_TOP = top top_rsv
COV_ENV = COMPILE_ARGS='--coverage-line --coverage-user -Wno-UNOPTFLAT' \
  SIM_ARGS='+verilator+coverage+file+$$(basename $$(COCOTB_RESULTS_FILE))_coverage.dat' \
  BUILD_ARGS='-j 2 OPT_FAST=-O1 OPT_SLOW=-O0 VM_USER_CFLAGS=' \
  CUSTOM_COMPILE_DEPS='$(wildcard $(CURDIR)/rtl/*.sv $(CURDIR)/rtl/*.f $(CURDIR)/dv/common/*.sv)'

.PHONY: coverage
coverage:
	@rm -f $(COV_DIR)/*/*_coverage.dat $(COV_DIR)/*/*.log $(COV_DIR)/failed.txt $(COV_DIR)/merged.dat
	@mkdir -p $(COV_DIR)
	@for unit in $(COV_UNITS); do \
	  echo "coverage run dv/$$unit"; \
	  $(COV_ENV) $(MAKE) -C dv/$$unit SIM_BUILD=$(COV_DIR)/$$unit \
	    COCOTB_RESULTS_FILE=$(COV_DIR)/$$unit/results.xml > $(COV_DIR)/$$unit.log 2>&1 \
	    || echo "dv/$$unit (log $(COV_DIR)/$$unit.log)" >> $(COV_DIR)/failed.txt; \
	done
	@for bench in $(COV_ROUTE); do for kind in reduced full; do \
	  echo "coverage run dv/route/$$bench $$kind"; \
	  $(COV_ENV) $(MAKE) -C dv/route/$$bench BUILD=$$kind SIM_BUILD=$(COV_DIR)/route_$${bench}_$$kind \
	    > $(COV_DIR)/route_$${bench}_$$kind.log 2>&1 \
	    || echo "dv/route/$$bench $$kind (log $(COV_DIR)/route_$${bench}_$$kind.log)" >> $(COV_DIR)/failed.txt; \
	done; done
	@for suite in $(COV_TOP); do \
	  echo "coverage run dv/$$suite"; \
	  $(COV_ENV) $(MAKE) -C dv/$$suite SIM_BUILD=$(COV_DIR)/top > $(COV_DIR)/$$suite.log 2>&1 \
	    || echo "dv/$$suite (log $(COV_DIR)/$$suite.log)" >> $(COV_DIR)/failed.txt; \
	done
	@missing=0; \
	for run in $(COV_UNITS) $(foreach b,$(COV_ROUTE),route_$(b)_reduced route_$(b)_full); do \
	  test -s $(COV_DIR)/$$run/results_coverage.dat || { echo "no coverage data from $$run"; missing=1; }; \
	done; \
	for suite in $(COV_TOP); do \
	  tests=$$(sed -nE 's/^(PASS|FAIL|XFAIL) ([a-z0-9_]+).*/\2/p' $(COV_DIR)/$$suite.log); \
	  test -n "$$tests" || { echo "no tests ran in dv/$$suite"; missing=1; }; \
	  for test in $$tests; do \
	    test -s $(COV_DIR)/top/$${test}_coverage.dat || { echo "no coverage data from $$suite $$test"; missing=1; }; \
	  done; \
	done; \
	test $$missing = 0
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/*/*_coverage.dat
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@test ! -s $(COV_DIR)/failed.txt || { echo "suites with failing tests:"; cat $(COV_DIR)/failed.txt; }
	python3 dv/coverage/report.py $(COV_DIR)/merged.dat --filelist rtl/glg_full.f \
	  --exclusions dv/coverage/exclusions.txt --min $(COV_MIN) --uncovered $(COV_DIR)/uncovered.txt \
	  | tee $(COV_DIR)/summary.txt; exit $${PIPESTATUS[0]}

# formal: every SymbiYosys job in dv/formal, proof and cover; sby exits nonzero on a failed,
# undecided or timed-out proof and on an unreached cover
FORMAL_JOBS = $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_TASKS = $(foreach job,$(FORMAL_JOBS),$(job)-prove $(job)-cover)

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS))
formal: $(addprefix formal-,$(FORMAL_TASKS))

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	cd dv/formal && sby -f -d $(abspath $(BUILD))/formal/$* \
	  $(word 1,$(subst -, ,$*)).sby $(word 2,$(subst -, ,$*))
