TESTS += test-parser

PARSER_DIR := dv/unit/parser
PARSER_BUILD := build/parser/sim
PARSER_SEEDS := 1 2 3
PARSER_RTL := $(shell cat rtl/unit_parser.f)
PARSER_TB := $(PARSER_DIR)/pmap_parser_ref_pkg.sv $(PARSER_DIR)/pmap_parser_tb.sv

$(PARSER_BUILD)/Vpmap_parser_tb: $(PARSER_RTL) $(PARSER_TB) dv/common/pmap_programs.svh \
  rtl/unit_parser.f $(PARSER_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) -Idv/common --top-module pmap_parser_tb --Mdir $(@D) \
	  -f rtl/unit_parser.f $(PARSER_TB) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-parser
test-parser: $(PARSER_BUILD)/Vpmap_parser_tb
	@status=0; \
	for seed in $(PARSER_SEEDS); do \
	  log=$(PARSER_BUILD)/seed$$seed.log; \
	  $(PARSER_BUILD)/Vpmap_parser_tb +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed $(call coverage_run,parser.$$seed) > $$log 2>&1; \
	  result=$$?; \
	  $(call coverage_keep,parser.$$seed,$$log,$$result); \
	  [ $$result -eq 0 ] || status=1; \
	  grep -q '^PASS parser' $$log || status=1; \
	  grep -E '^(PASS|FAIL) parser' $$log || (tail -n 20 $$log; echo "FAIL parser seed=$$seed no result line"); \
	done; \
	exit $$status
