SIM ?= verilator
TOPLEVEL_LANG = verilog

ROOT := $(abspath ../..)
SIM_BUILD ?= $(ROOT)/build/bank

VERILOG_SOURCES = $(ROOT)/dv/bank/tb_bank.sv
EXTRA_ARGS += --assert --public-flat-rw -Wno-fatal -Wno-lint -Wno-style -j 2 $(ROOT)/dv/bank/lockstep.vlt \
  +define+GLG_REDUCED \
  $(addprefix $(ROOT)/,$(shell grep -v '^+' $(ROOT)/rtl/glg_reduced.f | grep -E 'glg_pkg|_if\.sv|glg_fifo|glg_sram|glg_ecc|glg_amo_alu|glg_aou|glg_port_skid|glg_be_arb|glg_lockstep|glg_bank')) \
  $(addprefix $(ROOT)/,$(shell grep -E 'glg_be_arb_chk|glg_fifo_ram_chk|glg_bank_chk' $(ROOT)/rtl/glg_chk.f))

# The bench drives reserved accesses and grants independently of each other, which the
# ownership check flags, so its assertion is left to the top-level benches.
SIM_ARGS += +glg_free_grants

COCOTB_TOPLEVEL = tb_bank
TOPLEVEL = tb_bank
COCOTB_TEST_MODULES = test_bank
MODULE = test_bank
export COCOTB_RANDOM_SEED ?= 20240611
export PYTHONPATH := $(ROOT)/dv/bank:$(ROOT)/dv/common:$(ROOT)/dv/model:$(PYTHONPATH)

# The lockstep fault and self-test tests raise the lockstep flags on purpose, so
# they run in a second simulation of the same build with +glg_faults, which turns
# the no-mismatch assertions off. The second run goes ahead when the first fails,
# and the suite fails if either does. A run that names its own tests (the mutant
# runner) is one simulation, with +glg_faults when it runs test_lockstep.
LOCKSTEP_RESULTS = $(basename $(COCOTB_RESULTS_FILE))_lockstep.xml
comma := ,
ifneq ($(filter test_lockstep,$(subst $(comma), ,$(COCOTB_TEST_MODULES))),)
COCOTB_PLUSARGS += +glg_faults
endif

.PHONY: bank lockstep
ifeq ($(origin COCOTB_TEST_FILTER),undefined)
bank:
	@$(MAKE) --no-print-directory sim; status=$$?; $(MAKE) --no-print-directory lockstep && exit $$status
else
bank: sim
endif

lockstep:
	$(MAKE) --no-print-directory sim -o $(SIM_BUILD)/Vtop.mk -o $(SIM_BUILD)/Vtop \
	  COCOTB_TEST_MODULES=test_lockstep MODULE=test_lockstep COCOTB_RESULTS_FILE=$(LOCKSTEP_RESULTS)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim

.DEFAULT_GOAL := bank
