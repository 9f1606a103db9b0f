TESTS += test-deparser

DEPARSER_DIR := dv/unit/deparser
DEPARSER_BUILD := build/realign/deparser
DEPARSER_SEEDS := 1 2 3
DEPARSER_SOURCES := $(shell cat rtl/unit_deparser.f) $(DEPARSER_DIR)/pmap_deparser_tb.sv

$(DEPARSER_BUILD)/Vpmap_deparser_tb: $(DEPARSER_SOURCES) rtl/unit_deparser.f $(DEPARSER_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_deparser_tb --Mdir $(@D) \
	  -f rtl/unit_deparser.f $(DEPARSER_DIR)/pmap_deparser_tb.sv > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# seeds run in parallel
.PHONY: test-deparser
test-deparser: $(DEPARSER_BUILD)/Vpmap_deparser_tb
	@status=0; \
	for seed in $(DEPARSER_SEEDS); do \
	  { $(DEPARSER_BUILD)/Vpmap_deparser_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,deparser.$$seed) > $(DEPARSER_BUILD)/seed$$seed.log 2>&1; \
	    $(call coverage_keep,deparser.$$seed,$(DEPARSER_BUILD)/seed$$seed.log,$$?); } & \
	done; \
	wait; \
	for seed in $(DEPARSER_SEEDS); do \
	  log=$(DEPARSER_BUILD)/seed$$seed.log; \
	  grep -q '^PASS deparser' $$log || status=1; \
	  grep -E '^(PASS|FAIL) deparser' $$log || (tail -n 20 $$log; echo "FAIL deparser seed=$$seed no result line"); \
	done; \
	exit $$status
