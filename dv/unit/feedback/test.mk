TESTS += test-feedback

FEEDBACK_DIR := dv/unit/feedback
FEEDBACK_BUILD := build/feedback
FEEDBACK_SEEDS := 1 2 3
FEEDBACK_SOURCES := $(shell cat rtl/unit_feedback.f) $(FEEDBACK_DIR)/pmap_feedback_tb.sv

$(FEEDBACK_BUILD)/Vpmap_feedback_tb: $(FEEDBACK_SOURCES) rtl/unit_feedback.f $(FEEDBACK_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_feedback_tb --Mdir $(@D) \
	  -f rtl/unit_feedback.f $(FEEDBACK_DIR)/pmap_feedback_tb.sv > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-feedback
test-feedback: $(FEEDBACK_BUILD)/Vpmap_feedback_tb
	@status=0; \
	for seed in $(FEEDBACK_SEEDS); do \
	  log=$(FEEDBACK_BUILD)/seed$$seed.log; \
	  $(FEEDBACK_BUILD)/Vpmap_feedback_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,feedback.$$seed) > $$log 2>&1; \
	  result=$$?; \
	  $(call coverage_keep,feedback.$$seed,$$log,$$result); \
	  [ $$result -eq 0 ] || status=1; \
	  grep -q '^PASS feedback' $$log || status=1; \
	  ! grep -qE 'Assertion failed|%Error' $$log || status=1; \
	  grep -E '^(PASS|FAIL) feedback' $$log || (tail -n 20 $$log; echo "FAIL feedback seed=$$seed no result line"); \
	done; \
	exit $$status
