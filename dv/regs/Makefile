SIM ?= verilator
TOPLEVEL_LANG = verilog
BUILD ?= reduced

ROOT := $(realpath $(CURDIR)/../..)
RTL := $(ROOT)/rtl

VERILOG_SOURCES = \
	$(RTL)/glg_pkg.sv \
	$(RTL)/glg_cfg_if.sv \
	$(RTL)/glg_regs_part.sv \
	$(RTL)/glg_regs_stream.sv \
	$(RTL)/glg_regs_dram.sv \
	$(RTL)/glg_regs_err.sv \
	$(RTL)/glg_regs_safety.sv \
	$(RTL)/glg_regs.sv \
	$(RTL)/glg_regs_chk.sv \
	$(CURDIR)/glg_regs_tb.sv

COCOTB_TOPLEVEL = glg_regs_tb
COCOTB_TEST_MODULES = test_regs
SIM_BUILD = $(ROOT)/build/regs/$(BUILD)
COCOTB_RESULTS_FILE = $(SIM_BUILD)/results.xml

ifeq ($(BUILD),reduced)
COMPILE_ARGS += +define+GLG_REDUCED
endif
EXTRA_ARGS += --assert
COMPILE_ARGS += --x-assign unique --x-initial unique
SIM_ARGS += +verilator+rand+reset+2 +verilator+seed+7
# the bench drives the safety reports of the partitions and the crossbar itself
SIM_ARGS += +glg_faults

export COCOTB_RANDOM_SEED ?= 1
export GLG_BUILD := $(BUILD)
export GLG_ROOT := $(ROOT)
export PYTHONPATH := $(ROOT)/dv/common:$(ROOT)/dv/model:$(CURDIR):$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim

.PHONY: both
both:
	$(MAKE) BUILD=reduced
	$(MAKE) BUILD=full
