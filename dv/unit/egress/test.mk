TESTS += test-egress

EGRESS_DIR := dv/unit/egress
EGRESS_BUILD := build/ingress/egress
EGRESS_SEEDS := 1 2 3
EGRESS_SOURCES := $(shell cat rtl/unit_egress.f) $(EGRESS_DIR)/pmap_egress_tb.sv

$(EGRESS_BUILD)/Vpmap_egress_tb: $(EGRESS_SOURCES) rtl/unit_egress.f $(EGRESS_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_egress_tb --Mdir $(@D) \
	  -f rtl/unit_egress.f $(EGRESS_DIR)/pmap_egress_tb.sv > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-egress
test-egress: $(EGRESS_BUILD)/Vpmap_egress_tb
	@status=0; \
	for seed in $(EGRESS_SEEDS); do \
	  log=$(EGRESS_BUILD)/seed$$seed.log; \
	  $(EGRESS_BUILD)/Vpmap_egress_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,egress.$$seed) > $$log 2>&1; \
	  result=$$?; \
	  $(call coverage_keep,egress.$$seed,$$log,$$result); \
	  [ $$result -eq 0 ] || status=1; \
	  grep -q '^PASS egress' $$log || status=1; \
	  grep -E '^(PASS|FAIL) egress' $$log || (tail -n 20 $$log; echo "FAIL egress seed=$$seed no result line"); \
	done; \
	exit $$status
