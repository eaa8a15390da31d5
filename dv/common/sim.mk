# Every testbench is built with line and user coverage, so one run of a suite
# gives its verdict and its coverage data. COVERAGE=0 builds without it, as the
# mutant runs do.
COVERAGE ?= 1
export COCOTB_RANDOM_SEED ?= 1
COCOTB_RESULTS_FILE ?= $(SIM_BUILD)/results.xml

# Verilator groups its output into as many files as it has jobs, which leaves
# the top-level build waiting on one large file for many minutes, so every
# file is compiled on its own
COMPILE_ARGS += --output-groups 0

# under a parallel make the C++ compile takes its jobs from the shared pool
ifeq ($(findstring jobserver,$(MAKEFLAGS)),)
BUILD_ARGS += -j 2
endif

# Coverage counters keep Verilator from splitting an always_comb block whose
# outputs feed back into it through another block, which it then reports as
# UNOPTFLAT, so that warning is off here (elab checks for real combinational
# loops). The coverage tables make the constructor code too large for gcc to
# optimize in reasonable time, so it is compiled at -O0 and the rest at -O1.
ifeq ($(COVERAGE),1)
COMPILE_ARGS += --coverage-line --coverage-user -Wno-UNOPTFLAT
SIM_ARGS += +verilator+coverage+file+$(basename $(COCOTB_RESULTS_FILE))_coverage.dat
BUILD_ARGS += OPT_FAST=-O1 OPT_SLOW=-O0 VM_USER_CFLAGS=
endif

# some testbenches take RTL files as arguments rather than sources, so every
# build depends on all of rtl/ to keep it from going stale
CUSTOM_COMPILE_DEPS += $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/*.f $(ROOT)/dv/common/*.sv)
