TESTS += test-ctrl

CTRL_BUILD := build/ctrl
CTRL_BINARY := $(CTRL_BUILD)/obj/pmap_ctrl_tb
CTRL_SEEDS := 1 2 3 4 5
CTRL_SOURCES := $(shell cat rtl/unit_ctrl.f) dv/unit/ctrl/pmap_ctrl_tb.sv

$(CTRL_BINARY): $(CTRL_SOURCES) rtl/unit_ctrl.f dv/unit/ctrl/test.mk
	@mkdir -p $(CTRL_BUILD)
	$(VERILATOR) $(VFLAGS_TEST) -Mdir $(CTRL_BUILD)/obj -o pmap_ctrl_tb \
	  -f rtl/unit_ctrl.f dv/unit/ctrl/pmap_ctrl_tb.sv --top-module pmap_ctrl_tb > $(CTRL_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(CTRL_BUILD)/build.log; echo "FAIL test-ctrl build"; exit 1; }

.PHONY: test-ctrl
test-ctrl: $(CTRL_BINARY)
	@status=0; for seed in $(CTRL_SEEDS); do \
	  $(CTRL_BINARY) +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    $(call coverage_run,ctrl.$$seed) > $(CTRL_BUILD)/seed$$seed.log 2>&1; \
	  $(call coverage_keep,ctrl.$$seed,$(CTRL_BUILD)/seed$$seed.log,$$?); \
	  if grep -q '^PASS' $(CTRL_BUILD)/seed$$seed.log && ! grep -qE '^FAIL|Assertion failed|%Error' $(CTRL_BUILD)/seed$$seed.log; then \
	    grep '^PASS' $(CTRL_BUILD)/seed$$seed.log; \
	  else \
	    tail -n 30 $(CTRL_BUILD)/seed$$seed.log; echo "FAIL test-ctrl seed $$seed"; status=1; \
	  fi; \
	done; exit $$status
