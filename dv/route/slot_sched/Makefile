SIM ?= verilator
TOPLEVEL_LANG = verilog
BUILD ?= reduced

ROOT := $(realpath $(CURDIR)/../../..)
RTL := $(ROOT)/rtl

VERILOG_SOURCES = \
	$(RTL)/glg_pkg.sv \
	$(RTL)/glg_cfg_if.sv \
	$(RTL)/glg_lockstep_pipe.sv \
	$(RTL)/glg_lockstep_cmp.sv \
	$(RTL)/glg_slot_core.sv \
	$(RTL)/glg_slot_sched.sv \
	$(RTL)/glg_slot_sched_chk.sv \
	$(CURDIR)/tb_slot_sched.sv

COCOTB_TOPLEVEL = tb_slot_sched
SIM_BUILD = $(ROOT)/build/route/slot_sched_$(BUILD)
COCOTB_RESULTS_FILE = $(SIM_BUILD)/results.xml

ifeq ($(BUILD),reduced)
COMPILE_ARGS += +define+GLG_REDUCED
endif
EXTRA_ARGS += --assert --public-flat-rw $(RTL)/lint.vlt

export COCOTB_RANDOM_SEED ?= 1
export GLG_BUILD := $(BUILD)
export PYTHONPATH := $(CURDIR)/..:$(ROOT)/dv/common:$(ROOT)/dv/model:$(PYTHONPATH)

# Fault and self-test tests run in a second simulation with +glg_faults, which turns the
# checker's error assertions off, after the others. The second run goes ahead when the first
# fails, and the suite fails if either does. A run that names its own tests (the mutant
# runner) is one simulation, with +glg_faults when it runs test_slot_sched_faults.
COCOTB_TEST_MODULES ?= test_slot_sched
comma := ,
ifneq ($(filter test_slot_sched_faults,$(subst $(comma), ,$(COCOTB_TEST_MODULES))),)
COCOTB_PLUSARGS += +glg_faults
endif

.PHONY: suite faults
ifeq ($(origin COCOTB_TEST_FILTER),undefined)
suite:
	@$(MAKE) --no-print-directory sim; status=$$?; $(MAKE) --no-print-directory faults && exit $$status
else
suite: sim
endif

faults:
	$(MAKE) --no-print-directory sim -o $(SIM_BUILD)/Vtop.mk -o $(SIM_BUILD)/Vtop \
	  COCOTB_TEST_MODULES=test_slot_sched_faults COCOTB_RESULTS_FILE=$(basename $(COCOTB_RESULTS_FILE))_faults.xml

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim

.DEFAULT_GOAL := suite
