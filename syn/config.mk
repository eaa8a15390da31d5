SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
GLG_ROOT := $(abspath $(SYN_DIR)/..)
GLG_BUILD ?= full
GLG_TOP ?= glg_mss
GLG_EXTRA_FILES ?=

export PLATFORM = asap7
export DESIGN_NAME = $(GLG_TOP)
export DESIGN_NICKNAME = $(GLG_TOP)_$(GLG_BUILD)

# sources: the shipped list without checkers, with the macro-backed RAM wrappers
GLG_LIST := $(GLG_ROOT)/rtl/glg_$(GLG_BUILD).f
GLG_SIM_ONLY := rtl/glg_sram_1p.sv rtl/glg_sram_1r1w.sv %_chk.sv
GLG_LIST_FILES := $(shell grep -v '^+' $(GLG_LIST))
export VERILOG_FILES = $(addprefix $(GLG_ROOT)/,$(filter-out $(GLG_SIM_ONLY),$(GLG_LIST_FILES))) \
  $(GLG_ROOT)/rtl/syn/glg_sram_1p_asap7.sv \
  $(GLG_ROOT)/rtl/syn/glg_sram_1r1w_asap7.sv \
  $(GLG_EXTRA_FILES)
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(shell grep '^+define+' $(GLG_LIST)))
export SDC_FILE = $(SYN_DIR)/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
# no resource sharing, which puts muxes in front of shared operators and
# spends most of the synthesis time in its SAT search
export SYNTH_ARGS = -noabc -noshare

# synchronous resets as gates at the flop inputs, out of reach of ABC (see the script)
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/reset_gate.tcl

# arrays up to 16 Kib may be built from flops, and larger RAMs must go
# through the SRAM wrappers, which instantiate macros
export SYNTH_MEMORY_MAX_BITS = 16384

# macros
GLG_MACROS = fakeram7_2048x39 fakeram7_256x34 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(GLG_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GLG_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# keep the Kogge-Stone carry logic instead of chains of full-adder cells
export ADDER_MAP_FILE :=

# slow corner for synthesis, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 10
