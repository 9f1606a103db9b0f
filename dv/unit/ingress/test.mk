TESTS += test-ingress

INGRESS_DIR := dv/unit/ingress
INGRESS_BUILD := build/ingress/ingress
INGRESS_SEEDS := 1 2 3
INGRESS_TB := $(INGRESS_DIR)/pmap_ingress_frame_pkg.sv $(INGRESS_DIR)/pmap_ingress_tb.sv
INGRESS_SOURCES := $(shell cat rtl/unit_ingress.f) $(INGRESS_TB)

$(INGRESS_BUILD)/Vpmap_ingress_tb: $(INGRESS_SOURCES) rtl/unit_ingress.f $(INGRESS_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_ingress_tb --Mdir $(@D) \
	  -f rtl/unit_ingress.f $(INGRESS_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-ingress
test-ingress: $(INGRESS_BUILD)/Vpmap_ingress_tb
	@status=0; \
	for seed in $(INGRESS_SEEDS); do \
	  log=$(INGRESS_BUILD)/seed$$seed.log; \
	  $(INGRESS_BUILD)/Vpmap_ingress_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,ingress.$$seed) > $$log 2>&1; \
	  result=$$?; \
	  $(call coverage_keep,ingress.$$seed,$$log,$$result); \
	  [ $$result -eq 0 ] || status=1; \
	  grep -q '^PASS ingress' $$log || status=1; \
	  grep -E '^(PASS|FAIL) ingress' $$log || (tail -n 20 $$log; echo "FAIL ingress seed=$$seed no result line"); \
	done; \
	exit $$status
