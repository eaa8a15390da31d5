# glenelg-mss build, lint and test entry points

SHELL := /bin/bash
BUILD ?= build
UNIT_TESTS := bank dram regs route port rsv cache
export TMPDIR ?= /tmp

.PHONY: all lint test elab elab-reduced elab-full model synth pnr clean $(addprefix test-,$(UNIT_TESTS)) test-top test-top-rsv

all: lint test elab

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
PNR_UNITS ?= slot_sched bank_quad

synth:
	$(SYNTH_FLOW) synth
	python3 syn/unit_paths.py units --rtlil $(SYNTH_RESULTS)/1_1_yosys_canonicalize.rtlil \
	  --out $(SYN_WORK)/units_full.tcl
	GLG_UNITS_TCL=$(SYN_WORK)/units_full.tcl $(SYNTH_FLOW) run \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=synth_timing
	python3 syn/unit_paths.py report --rtlil $(SYNTH_RESULTS)/1_1_yosys_canonicalize.rtlil \
	  --dir $(SYNTH_REPORTS)/units --out $(SYN_WORK)/glg_mss_full_unit_paths.rpt
	cp $(SYNTH_REPORTS)/synth_stat.txt $(SYN_WORK)/glg_mss_full_stat.txt
	cat $(SYNTH_REPORTS)/synth_timing_summary.rpt

pnr: $(addprefix pnr-,$(PNR_UNITS))

# a unit with interface ports is laid out through its flat wrapper in rtl/syn
PNR_TOP = $(if $(wildcard rtl/syn/glg_$(1)_flat.sv),GLG_TOP=glg_$(1)_flat \
  GLG_EXTRA_FILES=$(CURDIR)/rtl/syn/glg_$(1)_flat.sv,GLG_TOP=glg_$(1))

pnr-%:
	$(FLOW) GLG_BUILD=reduced $(call PNR_TOP,$*) WORK_HOME=$(SYN_WORK)/pnr
	$(FLOW) GLG_BUILD=reduced $(call PNR_TOP,$*) WORK_HOME=$(SYN_WORK)/pnr run \
	  RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))

# mutants: the mutant table rows of the units whose own tests pass
MUTANT_UNITS = regs dram rsv
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)
