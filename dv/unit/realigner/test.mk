TESTS += test-realigner

REALIGNER_DIR := dv/unit/realigner
REALIGNER_BUILD := build/realign/realigner
REALIGNER_SEEDS := 1 2 3
REALIGNER_SOURCES := $(shell cat rtl/unit_realigner.f) $(REALIGNER_DIR)/pmap_realigner_tb.sv

$(REALIGNER_BUILD)/Vpmap_realigner_tb: $(REALIGNER_SOURCES) rtl/unit_realigner.f $(REALIGNER_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_realigner_tb --Mdir $(@D) \
	  -f rtl/unit_realigner.f $(REALIGNER_DIR)/pmap_realigner_tb.sv > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# seeds run in parallel
.PHONY: test-realigner
test-realigner: $(REALIGNER_BUILD)/Vpmap_realigner_tb
	@status=0; \
	for seed in $(REALIGNER_SEEDS); do \
	  { $(REALIGNER_BUILD)/Vpmap_realigner_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,realigner.$$seed) > $(REALIGNER_BUILD)/seed$$seed.log 2>&1; \
	    $(call coverage_keep,realigner.$$seed,$(REALIGNER_BUILD)/seed$$seed.log,$$?); } & \
	done; \
	wait; \
	for seed in $(REALIGNER_SEEDS); do \
	  log=$(REALIGNER_BUILD)/seed$$seed.log; \
	  grep -q '^PASS realigner' $$log || status=1; \
	  grep -E '^(PASS|FAIL) realigner' $$log || (tail -n 20 $$log; echo "FAIL realigner seed=$$seed no result line"); \
	done; \
	exit $$status
