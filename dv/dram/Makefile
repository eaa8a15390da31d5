ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

SIM ?= verilator
TOPLEVEL_LANG = verilog
SIM_BUILD ?= $(ROOT)/build/dram
COCOTB_TOPLEVEL = glg_dram_tb
COCOTB_TEST_MODULES = test_dram,test_mutants_dram
COCOTB_RESULTS_FILE ?= $(SIM_BUILD)/results.xml

VERILOG_SOURCES = \
	$(ROOT)/rtl/glg_pkg.sv \
	$(ROOT)/rtl/glg_cfg_if.sv \
	$(ROOT)/rtl/glg_dreq_if.sv \
	$(ROOT)/rtl/glg_dram_if.sv \
	$(ROOT)/rtl/glg_fifo.sv \
	$(ROOT)/rtl/glg_fifo_ram.sv \
	$(ROOT)/rtl/glg_sram_1r1w.sv \
	$(ROOT)/rtl/glg_dram_bank.sv \
	$(ROOT)/rtl/glg_dram_queue.sv \
	$(ROOT)/rtl/glg_dram_refresh.sv \
	$(ROOT)/rtl/glg_dram_write_data.sv \
	$(ROOT)/rtl/glg_dram_response.sv \
	$(ROOT)/rtl/glg_dram_sched.sv \
	$(ROOT)/rtl/glg_dram_sched_chk.sv \
	$(ROOT)/rtl/glg_dram_response_chk.sv \
	$(ROOT)/rtl/glg_fifo_ram_chk.sv \
	$(ROOT)/dv/common/glg_dram_model.sv \
	$(ROOT)/dv/dram/glg_dram_tb.sv

EXTRA_ARGS += --assert +define+GLG_REDUCED -Wno-fatal -Wno-lint -Wno-style -j 2

export PYTHONPATH := $(ROOT)/dv/dram:$(ROOT)/dv/common:$(ROOT)/dv/model:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
