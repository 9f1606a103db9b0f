TESTS += test-crc

CRC_DIR := dv/unit/crc
CRC_BUILD := build/crc/crc
CRC_SEEDS := 1 2 3
CRC_CASES := dv/tests/cases/crc
CRC_VECTORS := $(CRC_CASES)/check.txt $(CRC_CASES)/lengths.txt $(CRC_CASES)/random.txt \
  $(CRC_CASES)/zero.txt $(CRC_CASES)/zlib.txt
CRC_SOURCES := $(shell cat rtl/unit_crc.f) $(CRC_DIR)/pmap_crc_tb.sv

# the committed vectors are used as they are; the script runs only when one is missing
$(CRC_VECTORS) &:
	$(PYTHON) dv/scripts/crc_vectors.py --out $(CRC_CASES)

$(CRC_BUILD)/Vpmap_crc_tb: $(CRC_SOURCES) rtl/unit_crc.f $(CRC_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_crc_tb --Mdir $(@D) \
	  -f rtl/unit_crc.f $(CRC_DIR)/pmap_crc_tb.sv > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# seeds run in parallel
.PHONY: test-crc
test-crc: $(CRC_BUILD)/Vpmap_crc_tb $(CRC_VECTORS)
	@status=0; \
	for seed in $(CRC_SEEDS); do \
	  { $(CRC_BUILD)/Vpmap_crc_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +cases=$(CRC_CASES) $(call coverage_run,crc.$$seed) > $(CRC_BUILD)/seed$$seed.log 2>&1; \
	    $(call coverage_keep,crc.$$seed,$(CRC_BUILD)/seed$$seed.log,$$?); } & \
	done; \
	wait; \
	for seed in $(CRC_SEEDS); do \
	  log=$(CRC_BUILD)/seed$$seed.log; \
	  grep -q '^PASS crc' $$log || status=1; \
	  grep -E '^(PASS|FAIL) crc' $$log || (tail -n 20 $$log; echo "FAIL crc seed=$$seed no result line"); \
	done; \
	exit $$status
