TESTS += test-timebase

TIMEBASE_DIR := dv/unit/timebase
TIMEBASE_BUILD := build/ingress/timebase
TIMEBASE_SEEDS := 1 2 3
TIMEBASE_CONFIGS := full layout proof
TIMEBASE_SOURCES := $(shell cat rtl/unit_timebase.f) $(TIMEBASE_DIR)/pmap_timebase_tb.sv
TIMEBASE_DEFINE_full :=
TIMEBASE_DEFINE_layout := +define+PMAP_LAYOUT
TIMEBASE_DEFINE_proof := +define+PMAP_PROOF

$(TIMEBASE_BUILD)/%/Vpmap_timebase_tb: $(TIMEBASE_SOURCES) rtl/unit_timebase.f $(TIMEBASE_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) $(TIMEBASE_DEFINE_$*) --top-module pmap_timebase_tb --Mdir $(@D) \
	  -f rtl/unit_timebase.f $(TIMEBASE_DIR)/pmap_timebase_tb.sv > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-timebase
test-timebase: $(foreach config,$(TIMEBASE_CONFIGS),$(TIMEBASE_BUILD)/$(config)/Vpmap_timebase_tb)
	@status=0; \
	for config in $(TIMEBASE_CONFIGS); do \
	  for seed in $(TIMEBASE_SEEDS); do \
	    log=$(TIMEBASE_BUILD)/$$config/seed$$seed.log; \
	    $(TIMEBASE_BUILD)/$$config/Vpmap_timebase_tb +verilator+rand+reset+2 \
	      +verilator+seed+$$seed +seed=$$seed $(call coverage_run,timebase-$$config.$$seed) > $$log 2>&1; \
	    result=$$?; \
	    $(call coverage_keep,timebase-$$config.$$seed,$$log,$$result); \
	    [ $$result -eq 0 ] || status=1; \
	    grep -q '^PASS timebase' $$log || status=1; \
	    grep -E '^(PASS|FAIL) timebase' $$log || (tail -n 20 $$log; echo "FAIL timebase build=$$config seed=$$seed no result line"); \
	  done; \
	done; \
	exit $$status
