SIM ?= verilator
TOPLEVEL_LANG ?= verilog

GLG_BUILD ?= reduced
GLG_MAP ?= real
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
SIM_BUILD ?= $(ROOT)/build/rsv/$(GLG_BUILD)_$(GLG_MAP)

RTL := $(ROOT)/rtl
VERILOG_SOURCES = \
  $(RTL)/glg_pkg.sv \
  $(RTL)/glg_cfg_if.sv \
  $(RTL)/glg_rsv_port_if.sv \
  $(RTL)/glg_rsv_rsp_if.sv \
  $(RTL)/glg_fifo.sv \
  $(RTL)/glg_sram_1r1w.sv \
  $(RTL)/glg_rsv_pkg.sv \
  $(RTL)/glg_rsv_agu.sv \
  $(RTL)/glg_rsv_dec_q.sv \
  $(RTL)/glg_rsv_rd_front.sv \
  $(RTL)/glg_rsv_wr_front.sv \
  $(RTL)/glg_rsv_book.sv \
  $(RTL)/glg_rsv_rd_ret.sv \
  $(RTL)/glg_rsv_wr_ret.sv \
  $(RTL)/glg_port_rsv.sv \
  $(RTL)/glg_port_rsv_chk.sv \
  $(RTL)/glg_rsv_rd_front_chk.sv \
  $(ROOT)/dv/rsv/tb_rsv.sv

COCOTB_TOPLEVEL = tb_rsv
COCOTB_TEST_MODULES = test_rsv,test_mutants_rsv
ifeq ($(GLG_BUILD),reduced)
  EXTRA_ARGS += +define+GLG_REDUCED
endif
ifeq ($(GLG_MAP),real)
  EXTRA_ARGS += +define+RSV_REAL_MAP
  VERILOG_SOURCES += $(RTL)/glg_cube_map.sv
endif
EXTRA_ARGS += --assert -Wno-fatal -j 2
export PYTHONPATH := $(ROOT)/dv/rsv:$(ROOT)/dv/common:$(ROOT)/dv/model:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
