TESTS += test-reset_sync

RESET_SYNC_DIR := dv/unit/reset_sync
RESET_SYNC_BUILD := build/reset_sync
RESET_SYNC_SEEDS := 1 2 3
RESET_SYNC_SOURCES := rtl/pmap_reset_sync.sv $(RESET_SYNC_DIR)/pmap_reset_sync_tb.sv

$(RESET_SYNC_BUILD)/Vpmap_reset_sync_tb: $(RESET_SYNC_SOURCES) $(RESET_SYNC_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_reset_sync_tb --Mdir $(@D) \
	  $(RESET_SYNC_SOURCES) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-reset_sync
test-reset_sync: $(RESET_SYNC_BUILD)/Vpmap_reset_sync_tb
	@status=0; \
	for seed in $(RESET_SYNC_SEEDS); do \
	  log=$(RESET_SYNC_BUILD)/seed$$seed.log; \
	  $(RESET_SYNC_BUILD)/Vpmap_reset_sync_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,reset_sync.$$seed) > $$log 2>&1; \
	  result=$$?; \
	  $(call coverage_keep,reset_sync.$$seed,$$log,$$result); \
	  [ $$result -eq 0 ] || status=1; \
	  grep -q '^PASS reset_sync' $$log || status=1; \
	  grep -E '^(PASS|FAIL) reset_sync' $$log || (tail -n 20 $$log; echo "FAIL reset_sync seed=$$seed no result line"); \
	done; \
	exit $$status
