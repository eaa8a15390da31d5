SIM ?= verilator
TOPLEVEL_LANG = verilog
BUILD ?= reduced

ROOT := $(realpath $(CURDIR)/../../..)
RTL := $(ROOT)/rtl

VERILOG_SOURCES = \
	$(RTL)/glg_pkg.sv \
	$(RTL)/glg_cfg_if.sv \
	$(RTL)/glg_cube_map.sv \
	$(RTL)/glg_cube_map_chk.sv \
	$(CURDIR)/tb_cube_map.sv

COCOTB_TOPLEVEL = tb_cube_map
COCOTB_TEST_MODULES = test_cube_map
SIM_BUILD = $(ROOT)/build/route/cube_map_$(BUILD)
COCOTB_RESULTS_FILE = $(SIM_BUILD)/results.xml

ifeq ($(BUILD),reduced)
COMPILE_ARGS += +define+GLG_REDUCED
endif
EXTRA_ARGS += --assert

export COCOTB_RANDOM_SEED ?= 1
export GLG_BUILD := $(BUILD)
export PYTHONPATH := $(CURDIR)/..:$(ROOT)/dv/common:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
