SIM ?= verilator
TOPLEVEL_LANG = verilog

ROOT := $(abspath ../..)
SIM_BUILD ?= $(ROOT)/build/cache

RTL := $(addprefix $(ROOT)/,$(shell grep -v '^+' $(ROOT)/rtl/glg_reduced.f \
  | grep -E 'glg_pkg|_if\.sv|glg_fifo|glg_rr_arb|glg_sram|glg_ecc|glg_amo_alu|glg_aou|glg_port_skid|glg_be_arb|glg_lockstep|glg_bank|glg_slot|glg_partition|glg_cache|glg_tag|glg_mshr|glg_dram_(bank|queue|refresh|write_data|response|sched)'))
CHK := $(addprefix $(ROOT)/,$(shell grep -E 'glg_(be_arb|fifo_ram|bank|slot_sched|dram_sched|dram_response|partition|cache|cache_ratio|tag|mshr)_chk' $(ROOT)/rtl/glg_chk.f))

VERILOG_SOURCES = $(RTL) $(CHK) $(ROOT)/dv/common/glg_dram_model.sv $(ROOT)/dv/cache/tb_cache.sv
EXTRA_ARGS += --assert --public-flat-rw -Wno-fatal -Wno-lint -Wno-style -j 2 +define+GLG_REDUCED

COCOTB_TOPLEVEL = tb_cache
TOPLEVEL = tb_cache
COCOTB_TEST_MODULES = test_cache
MODULE = test_cache
COCOTB_RESULTS_FILE ?= $(SIM_BUILD)/results.xml
export COCOTB_RANDOM_SEED ?= 20240611
export PYTHONPATH := $(ROOT)/dv/cache:$(ROOT)/dv/common:$(ROOT)/dv/model:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
