SIM ?= verilator
TOPLEVEL_LANG = verilog
ROOT := $(abspath ../..)

BUILD_KIND ?= reduced
export BUILD_KIND
SIM_BUILD ?= $(ROOT)/build/verif2/top_$(BUILD_KIND)
COCOTB_TOPLEVEL = tb_glg
TOPLEVEL = tb_glg
COCOTB_TEST_MODULES ?= test_top,test_modes,test_system,test_random,test_handover,test_protocol,test_compress,test_safety,test_channels,test_error_events,test_read_order,test_tiled_streams,test_port_rules
MODULE = $(COCOTB_TEST_MODULES)

# RTL_ROOT may point to a copy of the tree holding rtl/
RTL_ROOT ?= $(ROOT)
FILE_LISTS = $(RTL_ROOT)/rtl/glg_$(BUILD_KIND).f $(RTL_ROOT)/rtl/glg_chk.f
LIST_ENTRIES := $(shell cat $(FILE_LISTS))
VERILOG_SOURCES = $(ROOT)/dv/top/glg_faults.vlt $(addprefix $(RTL_ROOT)/,$(filter-out +%,$(LIST_ENTRIES))) \
  $(ROOT)/dv/common/glg_dram_model.sv $(ROOT)/dv/top/tb_glg.sv
EXTRA_ARGS += $(filter +%,$(LIST_ENTRIES)) --assert --public-flat-rw -y $(RTL_ROOT)/rtl \
  -Wno-lint -Wno-style -j 2 -CFLAGS -O1 $(TB_DEFINES)

TESTS ?= smoke_scratchpad bursts_every_type decode_errors register_reset_values \
  atomics_contention rmw_ordering reset_mid_traffic four_quadrant_throughput \
  burst_crossing_partition ecc_injection cache_fill_evict cache_non_allocating \
  dram_atomics cached_burst_crossing_channel dram_read_error cache_poison_writeback \
  split_grow_in_flight split_shrink_in_flight class_change_in_flight frame_start_mid_burst \
  frame_start_at_handover_end \
  atomic_joins_miss atomics_one_dram_word ratio_walks_three_ratios ratio_decision_at_disable ratio_interval_lowered ratio_interval_zero \
  cpu_isolation time_capture \
  stream_bytes_quota scrub_under_traffic reset_with_dram_in_flight dram_poison_partial_write \
  random_mixed_1 random_mixed_2 random_mixed_3 random_modes_1 random_modes_2 random_modes_3 \
  random_deferred_split_1 random_deferred_split_2 random_deferred_split_3 \
  handover_drain_seed1 handover_drain_seed2 handover_drain_seed3 \
  sector_hit_during_miss noalloc_atomic_race refetch_from_writeback read_then_write_dram \
  noalloc_write_to_writeback tag_bypass_back_to_back join_at_retire target_list_full \
  victim_in_flight two_writes_one_sector noalloc_write_behind_atomic \
  compressed_write_read_orders compressed_error_bound compressed_raw_linear compressed_misuse \
  compressed_poison_half compressed_handover compressed_mode_change compressed_reset_in_flight \
  compressed_rates compressed_dram_traffic \
  lockstep_sched_faults lockstep_arb_faults lockstep_xbar_faults lockstep_active_table_upset lockstep_table_parity \
  lockstep_frame_starts_four_apart lockstep_resets_mid_traffic lockstep_random_state_reset_1 \
  lockstep_random_state_reset_2 lockstep_random_state_reset_3 lockstep_random_state_reset_20 \
  lockstep_self_test lockstep_self_test_every_bit lockstep_fault_beside_self_test \
  chunk_crossing_burst random_both_slices handover_both_slices handover_queued_fill frame_start_one_walk_done \
  ratio_decision_one_walk_done \
  ratio_two_slices_boundary cpu_isolation_request_order atomic_miss_each_slice dram_error_second_channel \
  channel_disabled reset_all_channels_busy channel_sweep_utilization channel_sweep_allocating \
  uncached_dram_error_events scratchpad_poison_read_events \
  read_burst_behind_misses \
  tiled_streams_set_a tiled_streams_set_b tiled_streams_sweep_a tiled_streams_sweep_b tiled_streams_bank_conflict_24 tiled_streams_bank_conflict_9 tiled_streams_limit_9 random_reads_set_a random_reads_set_b \
  read_sectors_past_64_other_id read_sectors_past_64_random dram_error_port_event dram_error_burst_events \
  dram_startup_after_reset dram_timing_across_reset

# Runs that upset a unit turn off the checkers that hold every lockstep error low, and the
# random-state runs start every flop at a random value. The self-test runs keep every checker on.
FAULT_TESTS = lockstep_sched_faults lockstep_arb_faults lockstep_xbar_faults lockstep_active_table_upset lockstep_table_parity
$(addprefix run-,$(FAULT_TESTS)): export TEST_PLUSARGS = +glg_faults
$(foreach n,1 2 3 20,run-lockstep_random_state_reset_$(n)): export TEST_PLUSARGS = +verilator+rand+reset+2 +verilator+seed+5 +glg_random_state

export COCOTB_RANDOM_SEED ?= 7

# A fault placed beside a self-test must trip exactly these checker assertions, each with its
# own message, to show that the self-test exclusions are no wider than the test.
TRIPS_lockstep_fault_beside_self_test = a_no_sched_error a_no_parity_error lockstep_match arb_error_low \
  a_no_lockstep_error no_owner_error a_no_safety_error a_no_safety_alarm

# assertion failures and dram model violations do not stop the simulator, so
# every test runs to its end
PLUSARGS += +verilator+error+limit+1000000 $(TEST_PLUSARGS)
.PHONY: full
include $(ROOT)/dv/common/suite.mk

# short full-size run
full:
	$(MAKE) BUILD_KIND=full SIM_BUILD=$(ROOT)/build/verif2/top_full TESTS="smoke_scratchpad channel_sweep_utilization" suite

# tiled streams with 8 or 9 sectors outstanding per port, 320 placements a timing set, outside CI
SWEEP_TESTS = $(foreach s,a b,$(foreach k,0 1 2 3 4 5 6 7,tiled_streams_low_limit_$(s)_$(k))) tiled_streams_limit_9
.PHONY: tiled-sweep
tiled-sweep:
	$(MAKE) TESTS="$(SWEEP_TESTS)" suite
	python3 $(ROOT)/dv/top/tiled_sweep.py $(addprefix $(SIM_BUILD)/,$(addsuffix .log,$(SWEEP_TESTS)))

export PYTHONPATH := $(ROOT)/dv/top:$(ROOT)/dv/common:$(ROOT)/dv/model:$(PYTHONPATH)

include $(ROOT)/dv/common/sim.mk
include $(shell cocotb-config --makefiles)/Makefile.sim
