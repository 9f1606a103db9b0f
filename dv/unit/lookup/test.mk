TESTS += test-lookup

LOOKUP_DIR := dv/unit/lookup
LOOKUP_BUILD := build/lookup
LOOKUP_FILES := $(shell cat rtl/unit_lookup.f) rtl/pmap_timebase.sv rtl/pmap_timebase_checker.sv \
  $(LOOKUP_DIR)/pmap_lookup_ref_pkg.sv $(LOOKUP_DIR)/pmap_lookup_bench_pkg.sv \
  $(LOOKUP_DIR)/pmap_lookup_tb.sv
# wide key words make long functions, which the c++ compiler handles faster in pieces
LOOKUP_VFLAGS := --output-split-cfuncs 3000 --output-split 30000
LOOKUP_DEFINE_full :=
LOOKUP_DEFINE_layout := +define+PMAP_LAYOUT
LOOKUP_DEFINE_proof := +define+PMAP_PROOF

# runs as config-seed; the proof build's 8-bit epoch wraps every 1,024 enabled cycles, and
# layout-4 and full-2 see the epoch moved to just short of the 24-bit wrap
# layout-5 and layout-6 give the sweep only every other maintenance slot of the real frame, so the
# invalidate queue runs full while timeouts are counted
LOOKUP_RUNS := proof-1 proof-2 proof-3 proof-4 layout-1 layout-2 layout-3 layout-4 layout-5 layout-6 \
  full-1 full-2
LOOKUP_ARGS_proof-4 := +cycles=40000 +reset_at=36000 +enable=96 +wraps=20
# layout-1 meets its first insert takeover and stash relearn only after 60,000 cycles
LOOKUP_ARGS_layout-1 := +cycles=90000
LOOKUP_ARGS_layout-4 := +epoch_offset=16777200 +wraps=1
LOOKUP_ARGS_layout-5 := +maint_frame=1
LOOKUP_ARGS_layout-6 := +maint_frame=1
LOOKUP_ARGS_full-2 := +epoch_offset=16777214 +wraps=1
LOOKUP_CONFIGS = $(sort $(foreach run,$(LOOKUP_RUNS),$(firstword $(subst -, ,$(run)))))

$(LOOKUP_BUILD)/%/Vpmap_lookup_tb: $(LOOKUP_FILES) rtl/unit_lookup.f $(LOOKUP_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) $(LOOKUP_VFLAGS) $(LOOKUP_DEFINE_$*) --top-module pmap_lookup_tb \
	  --Mdir $(@D) $(LOOKUP_FILES) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: $(addprefix lookup-run-,$(LOOKUP_RUNS))
$(addprefix lookup-run-,$(LOOKUP_RUNS)): lookup-run-%:
	@config=$(word 1,$(subst -, ,$*)); seed=$(word 2,$(subst -, ,$*)); \
	$(MAKE) --no-print-directory $(LOOKUP_BUILD)/$$config/Vpmap_lookup_tb > /dev/null || exit 0; \
	$(LOOKUP_BUILD)/$$config/Vpmap_lookup_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	  +seed=$$seed $(LOOKUP_ARGS_$*) $(call coverage_run,lookup-$$config.$$seed) > $(LOOKUP_BUILD)/$*.log 2>&1; \
	$(call coverage_keep,lookup-$$config.$$seed,$(LOOKUP_BUILD)/$*.log,$$?)

.PHONY: test-lookup
test-lookup:
	@rm -f $(addprefix $(LOOKUP_BUILD)/,$(addsuffix .log,$(LOOKUP_RUNS)))
	@$(MAKE) --no-print-directory $(addprefix $(LOOKUP_BUILD)/,$(addsuffix /Vpmap_lookup_tb,$(LOOKUP_CONFIGS)))
	@$(MAKE) --no-print-directory $(addprefix lookup-run-,$(LOOKUP_RUNS))
	@status=0; \
	for run in $(LOOKUP_RUNS); do \
	  log=$(LOOKUP_BUILD)/$$run.log; \
	  if [ -f $$log ] && grep -q '^PASS lookup' $$log; then \
	    grep '^PASS lookup' $$log; \
	  else \
	    status=1; \
	    if [ -f $$log ]; then tail -n 20 $$log; fi; \
	    echo "FAIL lookup run=$$run"; \
	  fi; \
	done; \
	exit $$status
