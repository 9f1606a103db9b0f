TESTS += test-compress

COMPRESS_DIR := dv/unit/compress
COMPRESS_BUILD := build/comp/compress
COMPRESS_SEEDS := 1 2 3
COMPRESS_CRC := $(filter-out rtl/pmap_pkg.sv rtl/pmap_crc_pkg.sv,$(shell cat rtl/unit_crc.f))
COMPRESS_TB := $(COMPRESS_DIR)/pmap_compress_ref_pkg.sv $(COMPRESS_DIR)/pmap_compress_tb.sv
COMPRESS_SOURCES := $(shell cat rtl/unit_compress.f) $(COMPRESS_CRC) $(COMPRESS_TB)

$(COMPRESS_BUILD)/Vpmap_compress_tb: $(COMPRESS_SOURCES) rtl/unit_compress.f rtl/unit_crc.f \
  $(COMPRESS_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_compress_tb --Mdir $(@D) \
	  -f rtl/unit_compress.f $(COMPRESS_CRC) $(COMPRESS_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# seeds run in parallel
.PHONY: test-compress
test-compress: $(COMPRESS_BUILD)/Vpmap_compress_tb
	@status=0; \
	for seed in $(COMPRESS_SEEDS); do \
	  { $(COMPRESS_BUILD)/Vpmap_compress_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,compress.$$seed) > $(COMPRESS_BUILD)/seed$$seed.log 2>&1; \
	    $(call coverage_keep,compress.$$seed,$(COMPRESS_BUILD)/seed$$seed.log,$$?); } & \
	done; \
	wait; \
	for seed in $(COMPRESS_SEEDS); do \
	  log=$(COMPRESS_BUILD)/seed$$seed.log; \
	  grep -q '^PASS compress' $$log || status=1; \
	  grep -E '^(PASS|FAIL) compress' $$log || (tail -n 20 $$log; echo "FAIL compress seed=$$seed no result line"); \
	done; \
	exit $$status
