TESTS += test-classifier

CLASSIFIER_DIR := dv/unit/classifier
CLASSIFIER_BUILD := build/parser/classifier_sim
CLASSIFIER_SEEDS := 1 2 3
CLASSIFIER_RTL := $(shell cat rtl/unit_classifier.f)
CLASSIFIER_TB := $(CLASSIFIER_DIR)/pmap_classifier_tb.sv

$(CLASSIFIER_BUILD)/Vpmap_classifier_tb: $(CLASSIFIER_RTL) $(CLASSIFIER_TB) \
  dv/common/pmap_programs.svh rtl/unit_classifier.f $(CLASSIFIER_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) -Idv/common --top-module pmap_classifier_tb --Mdir $(@D) \
	  -f rtl/unit_classifier.f $(CLASSIFIER_TB) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-classifier
test-classifier: $(CLASSIFIER_BUILD)/Vpmap_classifier_tb
	@status=0; \
	for seed in $(CLASSIFIER_SEEDS); do \
	  log=$(CLASSIFIER_BUILD)/seed$$seed.log; \
	  $(CLASSIFIER_BUILD)/Vpmap_classifier_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,classifier.$$seed) > $$log 2>&1; \
	  result=$$?; \
	  $(call coverage_keep,classifier.$$seed,$$log,$$result); \
	  [ $$result -eq 0 ] || status=1; \
	  grep -q '^PASS classifier' $$log || status=1; \
	  grep -E '^(PASS|FAIL) classifier' $$log || (tail -n 20 $$log; echo "FAIL classifier seed=$$seed no result line"); \
	done; \
	exit $$status
