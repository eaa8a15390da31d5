SIM ?= verilator
TOPLEVEL_LANG = verilog
ROOT := $(abspath ../..)
SIM_BUILD ?= $(ROOT)/build/bfp/sim
COCOTB_TEST_MODULES = test_bfp
COCOTB_TOPLEVEL = tb_bfp

VERILOG_SOURCES = $(addprefix $(ROOT)/rtl/,glg_pkg.sv glg_bfp_enc.sv glg_bfp_dec.sv glg_bfp_enc_chk.sv) \
  $(ROOT)/dv/bfp/tb_bfp.sv
EXTRA_ARGS += --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O1
export COCOTB_RANDOM_SEED ?= 1234
export PYTHONPATH := $(ROOT)/dv/bfp:$(ROOT)/dv/model:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
