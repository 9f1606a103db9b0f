# full throughput sweep, every frame size from 64 to 1,518 bytes in every mode; too long for the
# test budget
THROUGHPUT_BUILD := build/perf
THROUGHPUT_TABLE := $(THROUGHPUT_BUILD)/throughput.txt

# pass-through, compression and decompression sweeps in one run, in seconds and in cycles
THROUGHPUT_TIMEOUT := 5400
THROUGHPUT_WATCHDOG := 40000000

.PHONY: throughput
throughput: $(TOP_TB_BINARY)
	@mkdir -p $(THROUGHPUT_BUILD)
	@status=0; \
	 PYTHON=$(PYTHON) RUN_TIMEOUT=$(THROUGHPUT_TIMEOUT) bash $(TOP_TB_DIR)/run_test.sh $(TOP_TB_BINARY) \
	   $(THROUGHPUT_BUILD) top_throughput 1 +sweep=full +table=$(THROUGHPUT_TABLE) \
	   +watchdog=$(THROUGHPUT_WATCHDOG) || status=1; \
	 grep '^INFO throughput' $(THROUGHPUT_BUILD)/top_throughput.seed1.log; \
	 exit $$status

# the same sweep with a feedback element offered in every cycle from the slot frame search on
THROUGHPUT_FB_BUILD := build/perf-feedback
THROUGHPUT_FB_TABLE := $(THROUGHPUT_FB_BUILD)/throughput.txt

.PHONY: throughput-feedback
throughput-feedback: $(TOP_TB_BINARY)
	@mkdir -p $(THROUGHPUT_FB_BUILD)
	@status=0; \
	 PYTHON=$(PYTHON) RUN_TIMEOUT=$(THROUGHPUT_TIMEOUT) bash $(TOP_TB_DIR)/run_test.sh $(TOP_TB_BINARY) \
	   $(THROUGHPUT_FB_BUILD) top_throughput 1 +sweep=full +table=$(THROUGHPUT_FB_TABLE) \
	   +watchdog=$(THROUGHPUT_WATCHDOG) +feedback_load || status=1; \
	 grep '^INFO throughput' $(THROUGHPUT_FB_BUILD)/top_throughput.seed1.log; \
	 exit $$status
