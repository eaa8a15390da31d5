SIM ?= verilator
TOPLEVEL_LANG = verilog
BUILD ?= reduced

ROOT := $(realpath $(CURDIR)/../../..)
RTL := $(ROOT)/rtl

VERILOG_SOURCES = \
	$(RTL)/glg_pkg.sv \
	$(RTL)/glg_sreq_if.sv \
	$(RTL)/glg_rrsp_if.sv \
	$(RTL)/glg_wrsp_if.sv \
	$(RTL)/glg_rsv_port_if.sv \
	$(RTL)/glg_rsv_lane_if.sv \
	$(RTL)/glg_rsv_rsp_if.sv \
	$(RTL)/glg_fifo.sv \
	$(RTL)/glg_port_skid.sv \
	$(RTL)/glg_rr_arb.sv \
	$(RTL)/glg_lockstep_pipe.sv \
	$(RTL)/glg_lockstep_cmp.sv \
	$(RTL)/glg_rr_arb_lockstep.sv \
	$(RTL)/glg_xbar_req_part.sv \
	$(RTL)/glg_xbar_req.sv \
	$(RTL)/glg_xbar_rsp.sv \
	$(RTL)/glg_xbar_rsv_req.sv \
	$(RTL)/glg_xbar_rsv_ret.sv \
	$(RTL)/glg_xbar_rsv.sv \
	$(RTL)/glg_xbar.sv \
	$(RTL)/glg_xbar_chk.sv \
	$(CURDIR)/tb_xbar.sv

COCOTB_TOPLEVEL = tb_xbar
COCOTB_TEST_MODULES = test_xbar
SIM_BUILD = $(ROOT)/build/route/xbar_$(BUILD)
COCOTB_RESULTS_FILE = $(SIM_BUILD)/results.xml

ifeq ($(BUILD),reduced)
COMPILE_ARGS += +define+GLG_REDUCED
endif
EXTRA_ARGS += --assert --public-flat-rw
# the lockstep tests raise xbar_error on purpose, and the bench checks it in every cycle
SIM_ARGS += +glg_faults

export COCOTB_RANDOM_SEED ?= 1
export GLG_BUILD := $(BUILD)
export PYTHONPATH := $(CURDIR)/..:$(ROOT)/dv/common:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
