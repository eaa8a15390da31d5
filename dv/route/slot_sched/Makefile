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
export PYTHONPATH := $(CURDIR)/..:$(ROOT)/dv/model:$(PYTHONPATH)

# Fault and self-test tests run in a second simulation with +glg_faults, which turns the
# checker's error assertions off, after the others.
ifeq ($(FAULTS),1)
COCOTB_TEST_MODULES = test_slot_sched_faults
COCOTB_PLUSARGS += +glg_faults
else
COCOTB_TEST_MODULES = test_slot_sched
endif

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim

ifneq ($(FAULTS),1)
.PHONY: faults
all: faults
faults: sim
	$(MAKE) FAULTS=1 COCOTB_RESULTS_FILE=$(basename $(COCOTB_RESULTS_FILE))_faults.xml
endif
