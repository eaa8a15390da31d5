MODEL_DIR := model
MODEL_BUILD := build/model
MODELS := partition_msgs partition_msgs_one tag_pipe
LONG_MODELS := partition_msgs_ops

RUMUR := rumur
RUMUR_FLAGS := --deadlock-detection stuck --threads 2
MODEL_CC := cc -O2 -mcx16
MODEL_TIMEOUT := 300
LONG_MODEL_TIMEOUT := 2400

# the message model also runs as one slice at the sizes of a single cache, which
# reach the orders within a slice that the two-slice sizes do not
partition_msgs_one_SOURCE := partition_msgs
partition_msgs_one_SIZES := NUM_SLICES:1 NUM_LINES:3 NUM_SECTORS:2 NUM_MSHR:2 \
	NUM_READQ:2 NUM_WRITEQ:2 MAX_REQUESTS:3 MAX_CHANGES:1 CLASS_CHANGES:false ALL_OPS:true
# the two-slice model with every kind of request, at the sizes of partition_msgs, runs
# for about 20 minutes, so it is kept out of make model
partition_msgs_ops_SOURCE := partition_msgs
partition_msgs_ops_SIZES := NUM_SLICES:2 NUM_LINES:2 NUM_WAYS:2 NUM_SECTORS:1 NUM_MSHR:1 \
	NUM_TARGETS:2 NUM_READQ:1 NUM_WRITEQ:1 QUEUE_DEPTH:2 MAX_REQUESTS:3 MAX_CHANGES:2 \
	CLASS_CHANGES:true ALL_OPS:true
partition_msgs_ops_TIMEOUT := $(LONG_MODEL_TIMEOUT)
# unpacked states and no scalarset schedules cut its run time by a quarter, at the
# cost of memory and of readable traces, so variants keep the default flags
partition_msgs_ops_FLAGS := --pack-state off --scalarset-schedules off
model_source = $(MODEL_DIR)/$(or $($(1)_SOURCE),$(1)).m
model_sizes = $(foreach size,$($(1)_SIZES),-e 's/^  $(word 1,$(subst :, ,$(size))) : [a-z0-9]*;/  $(word 1,$(subst :, ,$(size))) : $(word 2,$(subst :, ,$(size)));/')

# rejected rules, each of which must fail its model
partition_msgs_VARIANTS := END_ON_ONE_WALK SPLIT_DURING_ONE_WALK RATIO_DURING_ONE_WALK \
	ALLOC_AFTER_OWN_WALK END_WITH_QUEUED_FILL
partition_msgs_ops_VARIANTS := $(partition_msgs_VARIANTS) SPLIT_NOALLOC_ATOMIC FETCH_SKIPS_WRITEBACK \
	WRITE_PASSES_READ DRAIN_PASSES_WRITEBACK
partition_msgs_one_VARIANTS := JOIN_EVERY_SECTOR SPLIT_NOALLOC_ATOMIC FETCH_SKIPS_WRITEBACK \
	WRITE_PASSES_READ DRAIN_PASSES_WRITEBACK WRITES_PASS_WRITES
tag_pipe_VARIANTS := NO_LAST_WRITE_BYPASS NO_WRITE_STAGE_BYPASS RETIRE_IGNORES_PIPE \
	RETIRE_IN_PIPE

model_timeout = $(or $($(1)_TIMEOUT),$(MODEL_TIMEOUT))

.PHONY: model model-long model-variants $(addprefix model-,$(MODELS) $(LONG_MODELS))
.SECONDARY: $(foreach m,$(MODELS) $(LONG_MODELS),$(MODEL_BUILD)/$(m).m $(MODEL_BUILD)/$(m).c $(MODEL_BUILD)/$(m).bin)

model: $(addprefix model-,$(MODELS))

model-long: $(addprefix model-,$(LONG_MODELS))

.SECONDEXPANSION:
$(MODEL_BUILD)/%.m: $$(call model_source,$$*)
	@mkdir -p $(MODEL_BUILD)
	sed -e '' $(call model_sizes,$*) $< > $@
	@for size in $($*_SIZES); do \
	  grep -q "^  $${size%%:*} : $${size#*:};" $@ || { echo "$*: $${size%%:*} not set"; exit 1; }; \
	done

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) $($*_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) -o $@ $< -lpthread

# the verifier exits non-zero on any error, and timeout fails a run past the limit
$(addprefix model-,$(MODELS) $(LONG_MODELS)): model-%: $(MODEL_BUILD)/%.bin
	timeout $(call model_timeout,$*) $< > $(MODEL_BUILD)/$*.log 2>&1 || \
		{ tail -n 40 $(MODEL_BUILD)/$*.log; exit 1; }
	@grep -E "No error found|states, " $(MODEL_BUILD)/$*.log

# a variant that passes means the model can no longer see that fault
model-variants: $(foreach m,$(MODELS) $(LONG_MODELS),$(MODEL_BUILD)/$(m).m)
	@mkdir -p $(MODEL_BUILD)/variants
	@set -e; for model in $(MODELS) $(LONG_MODELS); do \
	  limit=$(MODEL_TIMEOUT); \
	  case $$model in \
	    partition_msgs) variants="$(partition_msgs_VARIANTS)" ;; \
	    partition_msgs_ops) variants="$(partition_msgs_ops_VARIANTS)"; \
	      limit=$(call model_timeout,partition_msgs_ops) ;; \
	    partition_msgs_one) variants="$(partition_msgs_one_VARIANTS)" ;; \
	    tag_pipe) variants="$(tag_pipe_VARIANTS)" ;; \
	  esac; \
	  for v in $$variants; do \
	    out=$(MODEL_BUILD)/variants/$$model-$$v; \
	    sed "s/^  $$v : false;/  $$v : true;/" $(MODEL_BUILD)/$$model.m > $$out.m; \
	    grep -q "^  $$v : true;" $$out.m; \
	    $(RUMUR) $(RUMUR_FLAGS) --output $$out.c $$out.m; \
	    $(MODEL_CC) -o $$out.bin $$out.c -lpthread; \
	    if timeout $$limit $$out.bin > $$out.log 2>&1; then \
	      echo "$$model $$v: no error found"; exit 1; \
	    fi; \
	    grep -q "error(s) found" $$out.log || { echo "$$model $$v: run failed"; exit 1; }; \
	    echo "$$model $$v: $$(grep -m1 -E 'failed|violated|deadlock' $$out.log)"; \
	  done; \
	done
