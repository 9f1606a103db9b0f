TESTS += test-ctx_engine

CTX_ENGINE_DIR := dv/unit/ctx_engine
CTX_ENGINE_BUILD := build/ctx/ctx_engine
CTX_ENGINE_SEEDS := 1 2 3
CTX_ENGINE_TB := $(CTX_ENGINE_DIR)/pmap_ctx_engine_ref_pkg.sv $(CTX_ENGINE_DIR)/pmap_ctx_engine_tb.sv
CTX_ENGINE_SOURCES := $(shell cat rtl/unit_ctx_engine.f) $(CTX_ENGINE_TB)

$(CTX_ENGINE_BUILD)/Vpmap_ctx_engine_tb: $(CTX_ENGINE_SOURCES) rtl/unit_ctx_engine.f $(CTX_ENGINE_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_ctx_engine_tb --Mdir $(@D) \
	  -f rtl/unit_ctx_engine.f $(CTX_ENGINE_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# seeds run in parallel with different stall rates
.PHONY: test-ctx_engine
test-ctx_engine: $(CTX_ENGINE_BUILD)/Vpmap_ctx_engine_tb
	@status=0; \
	for seed in $(CTX_ENGINE_SEEDS); do \
	  { $(CTX_ENGINE_BUILD)/Vpmap_ctx_engine_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,ctx_engine.$$seed) > $(CTX_ENGINE_BUILD)/seed$$seed.log 2>&1; \
	    $(call coverage_keep,ctx_engine.$$seed,$(CTX_ENGINE_BUILD)/seed$$seed.log,$$?); } & \
	done; \
	wait; \
	for seed in $(CTX_ENGINE_SEEDS); do \
	  log=$(CTX_ENGINE_BUILD)/seed$$seed.log; \
	  grep -q '^PASS ctx_engine' $$log || status=1; \
	  grep -E '^(PASS|FAIL) ctx_engine' $$log || (tail -n 20 $$log; echo "FAIL ctx_engine seed=$$seed no result line"); \
	done; \
	exit $$status
