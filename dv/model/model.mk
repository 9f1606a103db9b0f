MODEL_SRC := dv/model
MODEL_DIR := build/model
MODEL_RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS := -O2 -mcx16

# each pipeline run overrides some constants of the one model file
MODEL_RUNS := pipeline_ways pipeline_short pipeline_rewrite pipeline_buckets timeout
MODEL_CONSTS_pipeline_ways :=
MODEL_CONSTS_pipeline_short := TIMEOUT=0
MODEL_CONSTS_pipeline_rewrite := BUCKET_KEYS=3 TIMEOUT=1 IR_TRAFFIC=true CLEARING_CHECK=false
MODEL_CONSTS_pipeline_buckets := BUCKETS=2 WAYS=1 BUCKET_KEYS=2 CLEARING_CHECK=false

model_const_name = $(word 1,$(subst =, ,$(1)))
model_const_value = $(word 2,$(subst =, ,$(1)))
model_const_edit = -e 's/^  $(call model_const_name,$(1)) : .*;/  $(call model_const_name,$(1)) : $(call model_const_value,$(1));/'
model_const_check = grep -q '^  $(call model_const_name,$(1)) : $(call model_const_value,$(1));' $@ || { echo "no constant $(call model_const_name,$(1)) in $<"; rm -f $@; exit 1; };

.PHONY: model
model: $(foreach run,$(MODEL_RUNS),$(MODEL_DIR)/$(run).bin)
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  log=$(MODEL_DIR)/$$run.log; \
	  start=$$(date +%s); \
	  if ./$(MODEL_DIR)/$$run.bin > $$log 2>&1 && grep -q "No error found" $$log; then \
	    echo "PASS model $$run: $$(grep -o '[0-9]* states, [0-9]* rules fired' $$log | tail -n 1), $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "FAIL model $$run: see $$log"; \
	    grep -E -A 2 "error trace for the error|property .* violated" $$log; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

.SECONDARY: $(foreach run,$(MODEL_RUNS),$(MODEL_DIR)/$(run).m $(MODEL_DIR)/$(run).c)

$(MODEL_DIR):
	mkdir -p $@

$(MODEL_DIR)/pipeline_%.m: $(MODEL_SRC)/pmap_ctx_pipeline.m $(MODEL_SRC)/model.mk | $(MODEL_DIR)
	sed -e '' $(foreach c,$(MODEL_CONSTS_pipeline_$*),$(call model_const_edit,$(c))) $< > $@
	@$(foreach c,$(MODEL_CONSTS_pipeline_$*),$(call model_const_check,$(c))) true

$(MODEL_DIR)/timeout.m: $(MODEL_SRC)/pmap_ctx_timeout.m | $(MODEL_DIR)
	cp $< $@

$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(MODEL_RUMUR) --quiet --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread
