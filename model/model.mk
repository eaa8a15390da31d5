MODEL_DIR := model
MODEL_BUILD := build/model
MODELS := partition_msgs tag_pipe

RUMUR := rumur
RUMUR_FLAGS := --deadlock-detection stuck --threads 2
MODEL_CC := cc -O2 -mcx16
MODEL_TIMEOUT := 300

# rejected rules, each of which must fail its model
partition_msgs_VARIANTS := JOIN_EVERY_SECTOR SPLIT_NOALLOC_ATOMIC FETCH_SKIPS_WRITEBACK \
	WRITE_PASSES_READ DRAIN_PASSES_WRITEBACK WRITES_PASS_WRITES
tag_pipe_VARIANTS := NO_LAST_WRITE_BYPASS NO_WRITE_STAGE_BYPASS RETIRE_IGNORES_PIPE \
	RETIRE_IN_PIPE

.PHONY: model model-variants $(addprefix model-,$(MODELS))
.SECONDARY: $(foreach m,$(MODELS),$(MODEL_BUILD)/$(m).c $(MODEL_BUILD)/$(m).bin)

model: $(addprefix model-,$(MODELS))

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(MODEL_BUILD)/%.bin: $(MODEL_BUILD)/%.c
	$(MODEL_CC) -o $@ $< -lpthread

# the verifier exits non-zero on any error, and timeout fails a run past the limit
$(addprefix model-,$(MODELS)): model-%: $(MODEL_BUILD)/%.bin
	timeout $(MODEL_TIMEOUT) $< > $(MODEL_BUILD)/$*.log 2>&1 || \
		{ tail -n 40 $(MODEL_BUILD)/$*.log; exit 1; }
	@grep -E "No error found|states, " $(MODEL_BUILD)/$*.log

# a variant that passes means the model can no longer see that fault
model-variants:
	@mkdir -p $(MODEL_BUILD)/variants
	@set -e; for model in $(MODELS); do \
	  case $$model in \
	    partition_msgs) variants="$(partition_msgs_VARIANTS)" ;; \
	    tag_pipe) variants="$(tag_pipe_VARIANTS)" ;; \
	  esac; \
	  for v in $$variants; do \
	    out=$(MODEL_BUILD)/variants/$$model-$$v; \
	    sed "s/^  $$v : false;/  $$v : true;/" $(MODEL_DIR)/$$model.m > $$out.m; \
	    grep -q "^  $$v : true;" $$out.m; \
	    $(RUMUR) $(RUMUR_FLAGS) --output $$out.c $$out.m; \
	    $(MODEL_CC) -o $$out.bin $$out.c -lpthread; \
	    if timeout $(MODEL_TIMEOUT) $$out.bin > $$out.log 2>&1; then \
	      echo "$$model $$v: no error found"; exit 1; \
	    fi; \
	    grep -q "error(s) found" $$out.log || { echo "$$model $$v: run failed"; exit 1; }; \
	    echo "$$model $$v: $$(grep -m1 -E 'failed|violated|deadlock' $$out.log)"; \
	  done; \
	done
