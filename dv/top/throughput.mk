# full throughput sweep, every frame size from 64 to 1,518 bytes; too long for the test budget
THROUGHPUT_BUILD := build/perf
THROUGHPUT_TABLE := $(THROUGHPUT_BUILD)/throughput.txt

.PHONY: throughput
throughput: $(TOP_TB_BINARY)
	@mkdir -p $(THROUGHPUT_BUILD)
	@status=0; \
	 PYTHON=$(PYTHON) bash $(TOP_TB_DIR)/run_test.sh $(TOP_TB_BINARY) $(THROUGHPUT_BUILD) \
	   top_throughput 1 +sweep=full +table=$(THROUGHPUT_TABLE) || status=1; \
	 grep '^INFO throughput' $(THROUGHPUT_BUILD)/top_throughput.seed1.log; \
	 exit $$status
