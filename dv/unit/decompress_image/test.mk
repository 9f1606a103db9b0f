TESTS += test-decompress_image

DECOMPRESS_IMAGE_DIR := dv/unit/decompress_image
DECOMPRESS_IMAGE_BUILD := build/decomp/decompress_image
DECOMPRESS_IMAGE_SEEDS := 1 2 3
DECOMPRESS_IMAGE_TB := $(DECOMPRESS_IMAGE_DIR)/pmap_decompress_image_tb.sv
DECOMPRESS_IMAGE_SOURCES := $(shell cat rtl/unit_decompress_image.f) $(DECOMPRESS_IMAGE_TB)

$(DECOMPRESS_IMAGE_BUILD)/Vpmap_decompress_image_tb: $(DECOMPRESS_IMAGE_SOURCES) \
  rtl/unit_decompress_image.f $(DECOMPRESS_IMAGE_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_decompress_image_tb --Mdir $(@D) \
	  -f rtl/unit_decompress_image.f $(DECOMPRESS_IMAGE_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# seeds run in parallel
.PHONY: test-decompress_image
test-decompress_image: $(DECOMPRESS_IMAGE_BUILD)/Vpmap_decompress_image_tb
	@status=0; \
	for seed in $(DECOMPRESS_IMAGE_SEEDS); do \
	  { $(DECOMPRESS_IMAGE_BUILD)/Vpmap_decompress_image_tb +verilator+rand+reset+2 \
	    +verilator+seed+$$seed +seed=$$seed $(call coverage_run,decompress_image.$$seed) \
	    > $(DECOMPRESS_IMAGE_BUILD)/seed$$seed.log 2>&1; \
	    $(call coverage_keep,decompress_image.$$seed,$(DECOMPRESS_IMAGE_BUILD)/seed$$seed.log,$$?); } & \
	done; \
	wait; \
	for seed in $(DECOMPRESS_IMAGE_SEEDS); do \
	  log=$(DECOMPRESS_IMAGE_BUILD)/seed$$seed.log; \
	  grep -q '^PASS decompress_image' $$log || status=1; \
	  grep -E '^(PASS|FAIL) decompress_image' $$log || (tail -n 20 $$log; echo "FAIL decompress_image seed=$$seed no result line"); \
	done; \
	exit $$status
