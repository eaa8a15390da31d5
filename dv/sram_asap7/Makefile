SIM ?= verilator
TOPLEVEL_LANG = verilog

ROOT := $(abspath ../..)
SIM_BUILD ?= $(ROOT)/build/sram_asap7

VERILOG_SOURCES = $(ROOT)/dv/sram_asap7/tb_sram_asap7.sv \
  $(ROOT)/rtl/syn/glg_sram_1p_asap7.sv \
  $(ROOT)/rtl/syn/glg_sram_1r1w_asap7.sv \
  $(wildcard $(ROOT)/syn/models/*.v)
EXTRA_ARGS += --assert -Wno-fatal -Wno-lint -Wno-style -j 2

COCOTB_TOPLEVEL = tb_sram_asap7
TOPLEVEL = tb_sram_asap7
COCOTB_TEST_MODULES = test_sram_asap7
MODULE = test_sram_asap7
export COCOTB_RANDOM_SEED ?= 20240611
export PYTHONPATH := $(ROOT)/dv/sram_asap7:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
