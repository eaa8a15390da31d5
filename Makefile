# glenelg-mss build, lint and test entry points

SHELL := /bin/bash
BUILD ?= build
export TMPDIR ?= /tmp

.PHONY: ci
.PHONY: all lint test elab elab-reduced elab-full model synth synth-flat pnr netlist netlist-test netlist-reset clean

all: lint test elab

# the per-landing check, as parallel jobs that share one pool with the C++
# compiles of the testbenches and the mutant runs; the longest start first
CI_JOBS ?= 8
ci:
	$(MAKE) -j $(CI_JOBS) --output-sync=target --no-print-directory build-top mutants formal test lint elab coverage

# lint: verilator -Wall and slang on both shipped builds
lint:
	verilator --lint-only -Wall -Wno-fatal rtl/lint.vlt -f rtl/glg_reduced.f -f rtl/glg_chk.f --top-module glg_mss 2>&1 | tee $(BUILD)/lint_reduced.log; \
	  ! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_reduced.log
	verilator --lint-only -Wall -Wno-fatal rtl/lint.vlt -f rtl/glg_full.f -f rtl/glg_chk.f --top-module glg_mss 2>&1 | tee $(BUILD)/lint_full.log; \
	  ! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint_full.log
	slang --error-limit 20 -Weverything -Wno-unused-but-set-variable -f rtl/glg_reduced.f -f rtl/glg_chk.f --top glg_mss
	slang --error-limit 20 -Weverything -Wno-unused-but-set-variable -f rtl/glg_full.f -f rtl/glg_chk.f --top glg_mss

# Every suite is built once with coverage counters and run once. Its log and
# exit status are kept, and test and coverage both read them. The two
# top-level suites use one testbench and share one build, and their tests run
# as parallel jobs.
SIM_DIR = $(abspath $(BUILD))/sim
UNIT_SUITES := bank dram regs port rsv cache bfp sram_asap7
ROUTE_SUITES := $(foreach bench,cube_map slot_sched xbar,route_$(bench) route_$(bench)_full)
TOP_SUITES := top top_rsv
SUITES := $(UNIT_SUITES) $(ROUTE_SUITES) $(TOP_SUITES)

# a route suite runs one bench on the reduced build, or on the full one
route_bench = $(patsubst route_%,%,$(patsubst %_full,%,$(1)))
route_kind = $(if $(filter %_full,$(1)),full,reduced)

.PHONY: $(addprefix run-,$(SUITES)) run-model build-top

run-model:
	@mkdir -p $(SIM_DIR)
	@echo "run dv/model"
	@$(MAKE) -C dv/model test > $(SIM_DIR)/model.log 2>&1; echo $$? > $(SIM_DIR)/model.status

$(addprefix run-,$(UNIT_SUITES)): run-%:
	@mkdir -p $(SIM_DIR)/$*
	@rm -f $(SIM_DIR)/$*.status $(SIM_DIR)/$*/*_coverage.dat
	@echo "run dv/$*"
	@$(MAKE) -C dv/$* SIM_BUILD=$(SIM_DIR)/$* COCOTB_RESULTS_FILE=$(SIM_DIR)/$*/results.xml \
	  > $(SIM_DIR)/$*.log 2>&1; echo $$? > $(SIM_DIR)/$*.status

$(addprefix run-,$(ROUTE_SUITES)): run-%:
	@mkdir -p $(SIM_DIR)/$*
	@rm -f $(SIM_DIR)/$*.status $(SIM_DIR)/$*/*_coverage.dat
	@echo "run dv/route/$(call route_bench,$*) $(call route_kind,$*)"
	@$(MAKE) -C dv/route/$(call route_bench,$*) BUILD=$(call route_kind,$*) SIM_BUILD=$(SIM_DIR)/$* \
	  COCOTB_RESULTS_FILE=$(SIM_DIR)/$*/results.xml > $(SIM_DIR)/$*.log 2>&1; echo $$? > $(SIM_DIR)/$*.status

build-top:
	@mkdir -p $(SIM_DIR)/top
	@echo "build dv/top"
	@$(MAKE) -C dv/top SIM_BUILD=$(SIM_DIR)/top $(SIM_DIR)/top/Vtop > $(SIM_DIR)/top_build.log 2>&1 \
	  || { echo "dv/top build failed (log $(SIM_DIR)/top_build.log)"; exit 1; }

$(addprefix run-,$(TOP_SUITES)): run-%: build-top
	@rm -f $(SIM_DIR)/$*.status
	@echo "run dv/$*"
	@$(MAKE) -C dv/$* SIM_BUILD=$(SIM_DIR)/top > $(SIM_DIR)/$*.log 2>&1; echo $$? > $(SIM_DIR)/$*.status

# test: every suite passes; a top-level suite lists its tests
define suite_verdict
@for suite in $(1); do \
  grep -hE '^(PASS|FAIL|XFAIL) ' $(SIM_DIR)/$$suite.log | sed "s/^/  /"; \
  if [ "$$(cat $(SIM_DIR)/$$suite.status 2>/dev/null)" = 0 ]; then echo "pass $$suite"; \
  else echo "FAIL $$suite (log $(SIM_DIR)/$$suite.log)"; failed=1; fi; \
done; test -z "$$failed"
endef

.PHONY: $(addprefix test-,$(UNIT_SUITES)) test-model test-route test-top test-top-rsv
test: $(addprefix test-,$(UNIT_SUITES)) test-model test-route test-top test-top-rsv

$(addprefix test-,$(UNIT_SUITES)) test-model test-top: test-%: run-%
	$(call suite_verdict,$*)

test-route: $(addprefix run-,$(ROUTE_SUITES))
	$(call suite_verdict,$(ROUTE_SUITES))

test-top-rsv: run-top_rsv
	$(call suite_verdict,top_rsv)

# elab: yosys reads the whole design and checks for latches, loops and bad nets.
# An undriven net reaches the flattened netlist as an x constant, so any net
# tied to x fails the check. Every synthesis wrapper in rtl/syn is checked the
# same way on both builds, with the macro-backed RAM wrappers and the macro
# models in place of the behavioural RAMs, so that a wrapper cannot fall
# behind the ports of its unit.
ELAB_CHECK = proc; flatten; opt_expr -mux_undef; opt_clean; \
  check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr
ELAB_WRAPPERS := $(sort $(basename $(notdir $(wildcard rtl/syn/*_flat.sv))))
ELAB_SYN_FILES = $(filter-out rtl/glg_sram_1p.sv rtl/glg_sram_1r1w.sv,$(shell grep -v '^+' rtl/glg_$(1).f)) \
  rtl/syn/glg_sram_1p_asap7.sv rtl/syn/glg_sram_1r1w_asap7.sv $(wildcard syn/models/*.v) \
  $(addprefix rtl/syn/,$(addsuffix .sv,$(ELAB_WRAPPERS)))
ELAB_SYN_DEFINES = $(patsubst +define+%,-D %,$(shell grep '^+define+' rtl/glg_$(1).f))
ELAB_WRAPPER_SCRIPT = read_slang $(call ELAB_SYN_DEFINES,$(1)) $(call ELAB_SYN_FILES,$(1)) \
  $(addprefix --top ,$(ELAB_WRAPPERS)); \
  $(foreach top,$(ELAB_WRAPPERS),log -header $(top); design -push-copy; hierarchy -top $(top); \
    $(ELAB_CHECK); write_rtlil $(BUILD)/elab_$(1)_$(top).il; design -pop;)
x_nets_check = ! grep -E "^  connect .*[0-9]+'[01]*x" $(1) | cut -c1-160 | grep . \
  || { echo "$(2): nets tied to x (undriven)"; exit 1; }

elab: elab-reduced elab-full elab-wrappers-reduced elab-wrappers-full

elab-reduced elab-full: elab-%:
	yosys -q -l $(BUILD)/elab_$*.log \
	  -p 'read_slang -f rtl/glg_$*.f --top glg_mss; hierarchy -top glg_mss; $(ELAB_CHECK); write_rtlil $(BUILD)/elab_$*.il'
	@$(call x_nets_check,$(BUILD)/elab_$*.il,elab-$*)

.PHONY: elab-wrappers-reduced elab-wrappers-full
elab-wrappers-reduced elab-wrappers-full: elab-wrappers-%:
	test -n "$(ELAB_WRAPPERS)"
	yosys -q -l $(BUILD)/elab_wrappers_$*.log -p '$(call ELAB_WRAPPER_SCRIPT,$*)'
	@for top in $(ELAB_WRAPPERS); do $(call x_nets_check,$(BUILD)/elab_$*_$$top.il,elab-wrappers-$* $$top); done

model:
	$(MAKE) -f model/model.mk model

.PHONY: model-long
model-long:
	$(MAKE) -f model/model.mk model-long

# synth and pnr: the OpenROAD flow on ASAP7, run outside CI
FLOW_CORES ?= 2
SYN_WORK = $(abspath $(BUILD))/syn
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(FLOW_CORES)
SYNTH_FLOW = $(FLOW) GLG_BUILD=full GLG_TOP=glg_mss WORK_HOME=$(SYN_WORK)/full
SYNTH_RESULTS = $(SYN_WORK)/full/results/asap7/glg_mss_full/base
SYNTH_REPORTS = $(SYN_WORK)/full/reports/asap7/glg_mss_full/base
# the units that pass layout at the reduced size. A unit over about 40,000
# cells is laid out as its sub-units, and the README lists those not yet done.
PNR_UNITS ?= slot_sched bank_quad cache_walk regs_err regs_stream port_wr regs_dram port_rd tag bfp_enc port_rsv be_arb_quad \
  regs_part xbar_req_part xbar_rsv_req xbar_rsv_ret xbar_rsp mshr cache_ratio dram_refresh

# The twelve ports alone come to well over a million cells, too many for flat
# synthesis on one host, so make synth maps and times each unit at full size
# from the same config and constraints: the port, the crossbar, the registers,
# and the units of a partition (one cache slice with its tag and miss handling,
# the ratio controller of both slices, the quadrant arbiter, the banks with the
# atomics, the DRAM scheduler of one slice and the slot table). Apart from the
# ratio controller, glg_mss and glg_partition add only wiring and the
# timing-engine input flops. Every run keeps the modules above the platform's
# minimum size and maps them one at a time (SYNTH_HIERARCHICAL), because
# technology mapping of a flat port or partition did not finish in 98 minutes.
SYNTH_UNITS ?= axi_port xbar cache cache_ratio regs be_arb bank dram_sched slot_sched
SYNTH_DETAIL_UNITS ?= axi_port xbar cache slot_sched
SYNTH_HIER_ARGS = SYNTH_HIERARCHICAL=1
UNIT_WORK = $(SYN_WORK)/units
unit_results = $(UNIT_WORK)/results/asap7/$(call UNIT_TOP,$(1))_full/base
unit_reports = $(UNIT_WORK)/reports/asap7/$(call UNIT_TOP,$(1))_full/base
unit_logs = $(UNIT_WORK)/logs/asap7/$(call UNIT_TOP,$(1))_full/base
# the flow's run target logs no run time, so it is measured the flow's way
RUN_TIME = /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

synth: $(addprefix synth-unit-,$(SYNTH_UNITS))
	python3 syn/synth_summary.py --work $(UNIT_WORK) --syn $(SYN_WORK) \
	  --units $(foreach u,$(SYNTH_UNITS),$(u):$(call UNIT_TOP,$(u))) --detail $(SYNTH_DETAIL_UNITS) \
	  --out $(SYN_WORK)/synth_summary.txt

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
	$(FLOW) GLG_BUILD=full $(call UNIT_ARGS,$*) $(SYNTH_HIER_ARGS) WORK_HOME=$(UNIT_WORK) synth
	python3 syn/unit_paths.py units --rtlil $(call unit_results,$*)/1_1_yosys_canonicalize.rtlil \
	  --out $(SYN_WORK)/units_$*.tcl
	GLG_UNITS_TCL=$(SYN_WORK)/units_$*.tcl $(RUN_TIME) -o $(call unit_logs,$*)/synth_timing.time $(FLOW) GLG_BUILD=full $(call UNIT_ARGS,$*) $(SYNTH_HIER_ARGS) \
	  WORK_HOME=$(UNIT_WORK) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing
	python3 syn/unit_paths.py report --rtlil $(call unit_results,$*)/1_1_yosys_canonicalize.rtlil \
	  --dir $(call unit_reports,$*)/units --out $(SYN_WORK)/$(call UNIT_TOP,$*)_full_unit_paths.rpt

# netlist checks on the reduced glg_mss after synthesis. Neither simulator
# fits the whole netlist in memory (Icarus needs about 5 KB a cell to compile,
# Verilator about 7 KB a cell and many minutes of C++), so every cell is
# rewritten as its liberty function, flops as regs that start at x, and each
# unit below glg_mss runs as its own Icarus process. The top module stays with
# the testbench, where a stub stands in for each unit and exchanges its inputs,
# outputs and clock edges with it in 4-state values (dv/gate/cosim.py). The
# reset check runs the testbench in Icarus, the top-level test in Verilator.
NETLIST_WORK = $(SYN_WORK)/netlist
NETLIST = $(NETLIST_WORK)/results/asap7/glg_mss_reduced/base/1_2_yosys.v
GATE_BUILD = $(abspath $(BUILD))/gate
GATE_NETLIST = $(GATE_BUILD)/glg_mss_gates.v
GATE_UNITS = $(GATE_BUILD)/units
GATE_JOBS ?= 2
GATE_TIMEOUT ?= 3600
ASAP7_LIB = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_CELL_LIBS = $(addprefix $(ASAP7_LIB)/,asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib)
GATE_MACROS = $(wildcard $(CURDIR)/syn/models/*.v)
# dv/top runs these with GLG_NETLIST=1, which leaves out the lookup monitor and
# every other check that reads signals below the top module's units
NETLIST_TESTS ?= smoke_scratchpad reset_mid_traffic burst_crossing_partition cached_burst_crossing_channel \
  cache_fill_evict dram_error_second_channel reset_all_channels_busy chunk_crossing_burst
NETLIST_RSV_TESTS ?= smoke_reserved reserved_errors
GATE_TOP_ARGS = COVERAGE=0 SIM_BUILD=$(GATE_BUILD)/top \
  VERILOG_SOURCES="$(CURDIR)/rtl/glg_pkg.sv $(GATE_UNITS)/root.v $(CURDIR)/dv/common/glg_dram_model.sv \
  $(CURDIR)/dv/top/tb_glg.sv" EXTRA_ARGS="+define+GLG_REDUCED +define+GLG_NETLIST --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O1"
COSIM = python3 dv/gate/cosim.py run --dir $(GATE_UNITS) --timeout $(GATE_TIMEOUT)
COSIM_RUN = $(COSIM) --
# The top-level tests start every flop at a random value, as a chip powers up, and the
# reset checks start from x.
GATE_FLOP_INIT ?= +glg_flop_init=1
COSIM_TEST_RUN = $(COSIM) $(addprefix --child-arg ,$(GATE_FLOP_INIT)) --
GATE_FAULT = $(GATE_BUILD)/fault

# The reduced glg_mss is mapped module by module like the units. The netlist
# serves only simulation, so ABC's area script stands in for the speed script,
# whose five mapping rounds take most of the run time.
netlist:
	$(FLOW) GLG_BUILD=reduced GLG_TOP=glg_mss WORK_HOME=$(NETLIST_WORK) $(SYNTH_HIER_ARGS) ABC_AREA=1 \
	  $(NETLIST)

.PHONY: gate-units
gate-units: netlist
	$(MAKE) --no-print-directory $(GATE_UNITS)/built

$(GATE_NETLIST): $(NETLIST) syn/gate_netlist.py
	mkdir -p $(GATE_BUILD)
	python3 syn/gate_netlist.py --liberty $(ASAP7_CELL_LIBS) --netlist $(NETLIST) --out $@

$(GATE_UNITS)/built: $(GATE_NETLIST) dv/gate/cosim.py
	rm -f $@
	python3 dv/gate/cosim.py split --netlist $(GATE_NETLIST) --top glg_mss --dir $(GATE_UNITS)
	python3 dv/gate/cosim.py build --dir $(GATE_UNITS) --jobs $(GATE_JOBS) $(GATE_MACROS)
	touch $@

# both suites share the testbench build; every test runs before the target fails
netlist-test: gate-units
	$(MAKE) -C dv/top $(GATE_BUILD)/top/Vtop $(GATE_TOP_ARGS)
	failed=; \
	for run in $(addprefix top:,$(NETLIST_TESTS)) $(addprefix top_rsv:,$(NETLIST_RSV_TESTS)); do \
	  bench=$${run%%:*}; test=$${run#*:}; \
	  GLG_NETLIST=1 $(COSIM_TEST_RUN) $(MAKE) -C dv/$$bench run-$$test TESTS=$$test $(GATE_TOP_ARGS) \
	    && grep -qx "PASS $$test" $(GATE_BUILD)/top/$$test.verdict || failed="$$failed $$test"; \
	done; \
	test -z "$$failed" || { echo "netlist-test failed:$$failed"; exit 1; }

netlist-reset: gate-units
	iverilog -g2012 -DGLG_REDUCED -s tb_gate_reset -o $(GATE_BUILD)/reset.vvp rtl/glg_pkg.sv \
	  $(GATE_UNITS)/root.v dv/gate/tb_gate_reset.sv
	set -o pipefail; $(COSIM_RUN) vvp -n $(GATE_BUILD)/reset.vvp | tee $(GATE_BUILD)/reset.log
	grep -q '^PASS' $(GATE_BUILD)/reset.log

# the reset check on a copy of the units in which the flop behind pready keeps
# its value through reset; it passes only when the check fails on that output
.PHONY: netlist-reset-fault
netlist-reset-fault: netlist-reset
	python3 dv/gate/plant_reset.py --source $(GATE_UNITS) --dir $(GATE_FAULT) --unit glg_regs --output pready \
	  $(GATE_MACROS)
	python3 dv/gate/cosim.py run --dir $(GATE_FAULT) --timeout $(GATE_TIMEOUT) -- vvp -n $(GATE_BUILD)/reset.vvp \
	  > $(GATE_BUILD)/reset_fault.log 2>&1; test $$? != 0
	grep -q '^FAIL' $(GATE_BUILD)/reset_fault.log && grep -q 'pready x' $(GATE_BUILD)/reset_fault.log

# The reset check on the reduced RTL. Icarus cannot read the interface ports
# of the source, so yosys elaborates it to plain Verilog first, keeping the
# hierarchy, which Icarus compiles far faster than one flat module.
RESET_RTL = $(abspath $(BUILD))/reset_rtl
RESET_RTL_ELAB = read_slang -f rtl/glg_reduced.f --top glg_mss --keep-hierarchy; hierarchy -top glg_mss; \
  proc; bwmuxmap; opt_clean
reset_rtl_run = yosys -q -l $(1)/yosys.log -p '$(RESET_RTL_ELAB); write_verilog -noattr $(1)/glg_mss.v' && \
  iverilog -g2012 -DGLG_REDUCED -s tb_gate_reset -o $(1)/reset.vvp $(CURDIR)/rtl/glg_pkg.sv $(1)/glg_mss.v \
  $(CURDIR)/dv/gate/tb_gate_reset.sv && vvp -n $(1)/reset.vvp > $(1)/reset.log 2>&1

.PHONY: rtl-reset rtl-reset-fault
rtl-reset:
	mkdir -p $(RESET_RTL)
	$(call reset_rtl_run,$(RESET_RTL)); status=$$?; cat $(RESET_RTL)/reset.log; test $$status = 0
	grep -q '^PASS' $(RESET_RTL)/reset.log

# the same check on a copy whose DRAM write data flops are neither reset nor
# cleared between writes; it passes only when the check fails on them
rtl-reset-fault:
	rm -rf $(RESET_RTL)/fault
	mkdir -p $(RESET_RTL)/fault
	cp -r rtl $(RESET_RTL)/fault/
	sed -i 's/if (!rst_n || !wdata_stage) begin/if (1'"'"'b0) begin/' $(RESET_RTL)/fault/rtl/glg_dram_write_data.sv
	! cmp -s rtl/glg_dram_write_data.sv $(RESET_RTL)/fault/rtl/glg_dram_write_data.sv
	cd $(RESET_RTL)/fault && $(call reset_rtl_run,$(RESET_RTL)/fault); test $$? != 0
	grep -q '^FAIL' $(RESET_RTL)/fault/reset.log && grep -q 'write data x' $(RESET_RTL)/fault/reset.log

# the split simulation against one Icarus process of the same netlist: the
# full-size port of make synth-unit-axi_port split into its kept submodules,
# exactly equal with Icarus as the root and equal where known with Verilator
GATE_CHECK = $(GATE_BUILD)/split_check
GATE_CHECK_NETLIST ?= $(call unit_results,axi_port)/1_2_yosys.v
GATE_CHECK_TOP = glg_axi_port_flat
GATE_CHECK_SPLIT = \glg_axi_port$$glg_axi_port_flat.u_axi_port
.PHONY: netlist-split-check
netlist-split-check:
	mkdir -p $(GATE_CHECK)
	python3 syn/gate_netlist.py --liberty $(ASAP7_CELL_LIBS) --netlist $(GATE_CHECK_NETLIST) --out $(GATE_CHECK)/netlist.v
	python3 dv/gate/equiv.py tb --netlist $(GATE_CHECK)/netlist.v --top $(GATE_CHECK_TOP) \
	  --out $(GATE_CHECK)/tb_equiv.v --module-out $(GATE_CHECK)/top.v
	python3 dv/gate/cosim.py split --netlist $(GATE_CHECK)/netlist.v --top '$(GATE_CHECK_SPLIT)' --dir $(GATE_CHECK)/units
	python3 dv/gate/cosim.py build --dir $(GATE_CHECK)/units --jobs $(GATE_JOBS) $(GATE_MACROS)
	iverilog -g2012 '-DTRACE="$(GATE_CHECK)/one.txt"' -s tb_equiv -o $(GATE_CHECK)/one.vvp \
	  $(GATE_CHECK)/tb_equiv.v $(GATE_CHECK)/netlist.v $(GATE_MACROS)
	vvp -n $(GATE_CHECK)/one.vvp
	iverilog -g2012 '-DTRACE="$(GATE_CHECK)/split.txt"' -s tb_equiv -o $(GATE_CHECK)/split.vvp \
	  $(GATE_CHECK)/tb_equiv.v $(GATE_CHECK)/top.v $(GATE_CHECK)/units/root.v
	python3 dv/gate/cosim.py run --dir $(GATE_CHECK)/units -- vvp -n $(GATE_CHECK)/split.vvp
	verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style '-DTRACE="$(GATE_CHECK)/verilator.txt"' \
	  --top-module tb_equiv -Mdir $(GATE_CHECK)/verilator $(GATE_CHECK)/tb_equiv.v $(GATE_CHECK)/top.v \
	  $(GATE_CHECK)/units/root.v > $(GATE_CHECK)/verilator.log
	python3 dv/gate/cosim.py run --dir $(GATE_CHECK)/units -- $(GATE_CHECK)/verilator/Vtb_equiv
	python3 dv/gate/equiv.py compare --exact --reference $(GATE_CHECK)/one.txt --trace $(GATE_CHECK)/split.txt
	python3 dv/gate/equiv.py compare --reference $(GATE_CHECK)/one.txt --trace $(GATE_CHECK)/verilator.txt

pnr: $(addprefix pnr-,$(PNR_UNITS))

# a unit with more pins than its cells' die can hold gets a lower utilization
PNR_ARGS_xbar_req_part = CORE_UTILIZATION=25
# the read response FIFO's macro inputs lost 15 ps of hold margin in routing at BC
PNR_ARGS_be_arb_quad = HOLD_SLACK_MARGIN=40
# hold at BC ended 0.1 ps short after routing with the flow's 10 ps margin
PNR_ARGS_port_rsv = HOLD_SLACK_MARGIN=40
# hold at BC ended 4.4 ps short after routing with the flow's 10 ps margin
PNR_ARGS_port_wr = HOLD_SLACK_MARGIN=40
# routing took 85 ps from the setup slack that the repair left after clock tree synthesis, on the
# fanout of the execute stage's target select, and hold at BC ended 9.6 ps short with a 10 ps margin
PNR_ARGS_mshr = HOLD_SLACK_MARGIN=40 SETUP_SLACK_MARGIN=100
PNR_ARGS_xbar_rsv_req = CORE_UTILIZATION=25
PNR_ARGS_xbar_rsv_ret = CORE_UTILIZATION=30
PNR_ARGS_xbar_rsp = CORE_UTILIZATION=25

pnr-%:
	$(FLOW) GLG_BUILD=reduced $(call UNIT_ARGS,$*) $(PNR_ARGS_$*) WORK_HOME=$(SYN_WORK)/pnr
	$(FLOW) GLG_BUILD=reduced $(call UNIT_ARGS,$*) $(PNR_ARGS_$*) WORK_HOME=$(SYN_WORK)/pnr run \
	  RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff

# budget-check: every port that the constraints give the flop budget, checked
# in a generic Yosys netlist of the reduced parent with the sub-unit kept, where
# an input must come from a flop Q and an output feed only flop D pins. The
# parent is the nearest one in which that flop is visible.
BUDGET_WORK = $(abspath $(BUILD))/budget
BUDGET_UNITS ?= mshr cache cache_ratio xbar_req_part regs_part be_arb_quad xbar_rsv_req xbar_rsv_ret xbar_rsp dram_queue port_rsv port_wr port_rd axi_port
budget_parent_mshr = glg_cache_flat
budget_instances_mshr = u_cache.u_mshr
budget_parent_cache = glg_mss
budget_instances_cache = $(foreach part,0 1,$(foreach slice,0 1,g_part[$(part)].u_partition.g_slice[$(slice)].u_cache))
budget_parent_cache_ratio = glg_partition_flat
budget_instances_cache_ratio = u_partition.u_ratio
budget_parent_xbar_req_part = glg_mss
budget_instances_xbar_req_part = u_xbar.u_req.g_part[0].u_part u_xbar.u_req.g_part[1].u_part
budget_parent_regs_part = glg_mss
budget_instances_regs_part = u_regs.g_part[0].u_part u_regs.g_part[1].u_part
budget_parent_be_arb_quad = glg_mss
budget_instances_be_arb_quad = $(foreach part,0 1,$(foreach quad,0 1 2 3,g_part[$(part)].u_partition.u_be_arb.g_quad[$(quad)].u_quad))
budget_parent_xbar_rsv_req = glg_mss
budget_instances_xbar_rsv_req = u_xbar.u_rsv.g_part[0].u_req u_xbar.u_rsv.g_part[1].u_req
budget_parent_xbar_rsv_ret = glg_mss
budget_instances_xbar_rsv_ret = u_xbar.u_rsv.u_ret
# only the read network is laid out
budget_parent_xbar_rsp = glg_mss
budget_instances_xbar_rsp = u_xbar.u_rrsp
budget_parent_dram_queue = glg_dram_sched_flat
budget_instances_dram_queue = u_dram_sched.u_read_queue u_dram_sched.u_write_queue
budget_parent_port_rsv = glg_mss
budget_instances_port_rsv = $(foreach port,0 1 2 3,g_port[$(port)].u_port.u_rsv)
budget_parent_port_wr = glg_mss
budget_instances_port_wr = $(foreach port,0 1 2 3,g_port[$(port)].u_port.u_be.u_wr)
budget_parent_port_rd = glg_mss
budget_instances_port_rd = $(foreach port,0 1 2 3,g_port[$(port)].u_port.u_be.u_rd)
budget_parent_axi_port = glg_mss
budget_instances_axi_port = $(foreach port,0 1 2 3,g_port[$(port)].u_port)
budget_wrapper = $(if $(wildcard rtl/syn/glg_$(1)_flat.sv),glg_$(1)_flat)

.PHONY: budget-check
budget-check: $(addprefix budget-check-,$(BUDGET_UNITS))

budget-check-%:
	@mkdir -p $(BUDGET_WORK)
	BUDGET_TOP=$(budget_parent_$*) BUDGET_UNIT=glg_$* BUDGET_WRAPPER=$(call budget_wrapper,$*) \
	  BUDGET_FILES="$(wildcard rtl/syn/$(budget_parent_$*).sv rtl/syn/glg_$*_flat.sv)" BUDGET_JSON=$(BUDGET_WORK)/$*.json \
	  yosys -q -l $(BUDGET_WORK)/$*.log -c syn/budget_check.tcl
	python3 syn/budget_check.py --json $(BUDGET_WORK)/$*.json --sdc syn/constraints.sdc --top $(budget_parent_$*) \
	  --unit glg_$* --wrapper "$(call budget_wrapper,$*)" $(foreach instance,$(budget_instances_$*),--instance '$(instance)')

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))

# mutants: the mutant table rows of the units whose own tests pass, each built
# without coverage and run on a copy until its first failing test; the watchdog
# limits come from the suites' own run of the unmutated design. The rows of the
# top wiring each need a top-level build, of which two run at once.
MUTANT_UNITS = bank dram port regs route rsv cache bfp top
MUTANT_SUITES = bank dram port regs rsv cache bfp route_cube_map route_slot_sched route_xbar top
MUTANT_JOBS ?= 4
MUTANT_TOP_BUILDS ?= 2

.PHONY: mutants
mutants: $(addprefix run-,$(MUTANT_SUITES))
	+python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --top-builds $(MUTANT_TOP_BUILDS) \
	  --units $(MUTANT_UNITS) --suites $(SIM_DIR)

# coverage: line and branch coverage of the design files over the unit and
# top-level suites, merged with verilator_coverage, and the cover points of the
# checkers. It fails below COV_MIN percent of lines or branches, on a cover
# point never hit, and on a suite or test that leaves no data. A suite with a
# failing test is listed, and its data still counts. The figures cover the
# files of the full-build list, measured on the builds the suites run (mostly
# reduced). Packages are left out because they hold only types, constants and
# functions that are counted where they are called, and checkers and
# testbenches are not design files.
COV_DIR = $(abspath $(BUILD))/coverage
COV_MIN ?= 90
COV_SUITES = bank dram regs port rsv cache bfp $(ROUTE_SUITES)
# the suites that run a second simulation, and the name it gives its results
COV_RUNS_bank = lockstep
COV_RUNS_route_slot_sched = faults
COV_RUNS_route_slot_sched_full = faults
COV_DATA = $(foreach suite,$(COV_SUITES),$(foreach run,results $(addprefix results_,$(COV_RUNS_$(suite))), \
  $(SIM_DIR)/$(suite)/$(run)_coverage.dat))

.PHONY: coverage
coverage: $(addprefix run-,$(COV_SUITES) $(TOP_SUITES))
	@rm -rf $(COV_DIR) && mkdir -p $(COV_DIR)
	@missing=0; files=; \
	for data in $(COV_DATA); do \
	  if test -s $$data; then files="$$files $$data"; else echo "no coverage data in $$data"; missing=1; fi; \
	done; \
	for suite in $(TOP_SUITES); do \
	  tests=$$(sed -nE 's/^(PASS|FAIL|XFAIL) ([a-z0-9_]+).*/\2/p' $(SIM_DIR)/$$suite.log); \
	  test -n "$$tests" || { echo "no tests ran in dv/$$suite"; missing=1; }; \
	  for test in $$tests; do \
	    data=$(SIM_DIR)/top/$${test}_coverage.dat; \
	    if test -s $$data; then files="$$files $$data"; else echo "no coverage data from $$suite $$test"; missing=1; fi; \
	  done; \
	done; \
	test $$missing = 0 && verilator_coverage --write $(COV_DIR)/merged.dat $$files
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@for suite in $(COV_SUITES) $(TOP_SUITES); do \
	  test "$$(cat $(SIM_DIR)/$$suite.status)" = 0 || echo "suite with failing tests: $$suite"; \
	done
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
