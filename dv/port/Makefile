SIM ?= verilator
TOPLEVEL_LANG = verilog
ROOT := $(abspath ../..)
SIM_BUILD ?= $(ROOT)/build/port/sim
COCOTB_TEST_MODULES = test_port,test_port_comp_wr,test_port_comp_rd
COCOTB_TOPLEVEL = tb_port

FILE_LISTS ?= $(ROOT)/rtl/glg_reduced.f $(ROOT)/rtl/glg_chk.f
LIST_ENTRIES := $(shell cat $(FILE_LISTS))
VERILOG_SOURCES = $(addprefix $(ROOT)/,$(filter-out +%,$(LIST_ENTRIES))) $(ROOT)/dv/port/tb_port.sv
EXTRA_ARGS += $(filter +%,$(LIST_ENTRIES)) --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O1
export COCOTB_RANDOM_SEED ?= 1234
export PYTHONPATH := $(ROOT)/dv/port:$(ROOT)/dv/model:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
