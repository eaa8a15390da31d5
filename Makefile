# glenelg-mss build, lint and test entry points

SHELL := /bin/bash
BUILD ?= build
UNIT_TESTS := bank dram regs route port rsv
export TMPDIR ?= /tmp

.PHONY: all lint test elab elab-reduced elab-full model synth pnr clean $(addprefix test-,$(UNIT_TESTS)) test-top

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
test: $(addprefix test-,$(UNIT_TESTS)) test-top

$(addprefix test-,$(UNIT_TESTS)): test-%:
	$(MAKE) -C dv/$*

test-top:
	$(MAKE) -C dv/top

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

clean:
	rm -rf $(BUILD)

$(shell mkdir -p $(BUILD))

# mutants: the mutant table rows of the units whose own tests pass
MUTANT_UNITS = regs dram rsv
MUTANT_JOBS ?= 2

.PHONY: mutants
mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) --units $(MUTANT_UNITS)
