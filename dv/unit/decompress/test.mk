TESTS += test-decompress

DECOMPRESS_DIR := dv/unit/decompress
DECOMPRESS_BUILD := build/decomp/decompress
DECOMPRESS_SEEDS := 1 2 3
DECOMPRESS_TB := $(DECOMPRESS_DIR)/pmap_decompress_ref_pkg.sv $(DECOMPRESS_DIR)/pmap_decompress_tb.sv
DECOMPRESS_SOURCES := $(shell cat rtl/unit_decompress.f) $(DECOMPRESS_TB)

$(DECOMPRESS_BUILD)/Vpmap_decompress_tb: $(DECOMPRESS_SOURCES) rtl/unit_decompress.f $(DECOMPRESS_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_decompress_tb --Mdir $(@D) \
	  -f rtl/unit_decompress.f $(DECOMPRESS_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# seeds run in parallel; the first also walks every 8-bit interval decode
.PHONY: test-decompress
test-decompress: $(DECOMPRESS_BUILD)/Vpmap_decompress_tb
	@status=0; \
	for seed in $(DECOMPRESS_SEEDS); do \
	  extra=; [ $$seed = 1 ] && extra=+exhaustive; \
	  { $(DECOMPRESS_BUILD)/Vpmap_decompress_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $$extra $(call coverage_run,decompress.$$seed) > $(DECOMPRESS_BUILD)/seed$$seed.log 2>&1; \
	    $(call coverage_keep,decompress.$$seed,$(DECOMPRESS_BUILD)/seed$$seed.log,$$?); } & \
	done; \
	wait; \
	for seed in $(DECOMPRESS_SEEDS); do \
	  log=$(DECOMPRESS_BUILD)/seed$$seed.log; \
	  grep -q '^PASS decompress' $$log || status=1; \
	  grep -E '^(PASS|FAIL) decompress' $$log || (tail -n 20 $$log; echo "FAIL decompress seed=$$seed no result line"); \
	done; \
	exit $$status
