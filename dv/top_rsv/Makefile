SIM ?= verilator
TOPLEVEL_LANG = verilog
ROOT := $(abspath ../..)

BUILD_KIND ?= reduced
SIM_BUILD ?= $(ROOT)/build/rsvtop2/$(BUILD_KIND)
COCOTB_TOPLEVEL = tb_glg
TOPLEVEL = tb_glg
ifeq ($(BUILD_KIND),full)
COCOTB_TEST_MODULES ?= test_rsv_full
TESTS ?= latency_under_full_load
else
COCOTB_TEST_MODULES ?= test_rsv_top,test_rsv_atomic,test_rsv_sweep,test_rsv_class,test_rsv_change,test_rsv_safety,test_rsv_channels,test_rsv_error_log,test_rsv_reset
TESTS ?= smoke_reserved sweep_four_ports burst_handoff anchor_and_switch reserved_errors poisoned_reserved_read \
  ready_held_low conflicts_counted duplex_one_port be_rmw_under_tables full_table_stalls_be \
  latency_under_load no_grant_sectors atomic_progress_under_rewrites rsv_handover_refused \
  single_beat_rates rsv_drain_across_shrink burst_sweep_range_major burst_sweep_chirp_major \
  burst_sweep_channel_major mixed_ar_wait_bound four_ports_burst_sweep class_change_reserved_reads \
  class_change_waiting_requests class_change_write_straddle class_change_dropped class_change_restored_at_switch \
  ar_held_by_first_w_beat lockstep_grant_pipe_fault lockstep_grant_window_fault alloc_writes_beside_reserved \
  poisoned_fill_handed_to_scratchpad reserved_read_in_handover_counted \
  reset_reserved_in_flight
endif
MODULE = $(COCOTB_TEST_MODULES)
COCOTB_RESULTS_FILE ?= $(SIM_BUILD)/results.xml

RTL_ROOT ?= $(ROOT)
FILE_LISTS = $(RTL_ROOT)/rtl/glg_$(BUILD_KIND).f $(RTL_ROOT)/rtl/glg_chk.f
LIST_ENTRIES := $(shell cat $(FILE_LISTS))
VERILOG_SOURCES = $(ROOT)/dv/top/glg_faults.vlt $(addprefix $(RTL_ROOT)/,$(filter-out +%,$(LIST_ENTRIES))) \
  $(ROOT)/dv/common/glg_dram_model.sv $(ROOT)/dv/top/tb_glg.sv
EXTRA_ARGS += $(filter +%,$(LIST_ENTRIES)) --assert --public-flat-rw -y $(RTL_ROOT)/rtl \
  -Wno-lint -Wno-style -j 2 -CFLAGS -O1

# The corrupted grant tests expect ownership errors, which the checkers hold low otherwise, and
# run to their end after a failed assertion so that their own checks are seen too.
run-lockstep_grant_pipe_fault run-lockstep_grant_window_fault: export TEST_PLUSARGS = +glg_faults \
  +verilator+error+limit+1000000
PLUSARGS += $(TEST_PLUSARGS)

export COCOTB_RANDOM_SEED ?= 5
export PYTHONPATH := $(ROOT)/dv/top_rsv:$(ROOT)/dv/top:$(ROOT)/dv/model:$(ROOT)/dv/common:$(PYTHONPATH)

.PHONY: full
include $(ROOT)/dv/common/suite.mk

# SIM_BUILD and the test module are exported by the cocotb makefiles, so the
# full build names them again
full:
	$(MAKE) BUILD_KIND=full SIM_BUILD=$(ROOT)/build/rsvtop2/full COCOTB_TEST_MODULES=test_rsv_full \
	  TESTS=latency_under_full_load suite

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
