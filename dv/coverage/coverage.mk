COVERAGE_DIR := dv/coverage
COVERAGE_BUILD := build/coverage
COVERAGE_TARGET := 90
COVERAGE_BUILD_JOBS ?= 4
COVERAGE_RUN_JOBS ?= 3
VERILATOR_COVERAGE ?= verilator_coverage

# Compile jobs move from each build to the builds in parallel. The C++ is optimized less than
# for the tests, because the builds take most of the time and the runs are short.
COVERAGE_VFLAGS := $(VFLAGS_TEST) --build-jobs 1 --verilate-jobs 1 --coverage-line --coverage-user \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" $(COVERAGE_DIR)/rtl_only.vlt
COVERAGE_DEPENDS := $(wildcard rtl/*.sv rtl/*.f) $(COVERAGE_DIR)/rtl_only.vlt $(COVERAGE_DIR)/coverage.mk

# unit testbench builds, with the sources and defines of their own tests
COVERAGE_UNIT_BUILDS := classifier compress crc ctrl ctx_engine decompress decompress_image deparser \
  egress ingress lookup-proof lookup-layout lookup-full parser ram_1r1w-flop ram_1r1w-macro realigner \
  reset_sync timebase-full timebase-layout timebase-proof formal_sva-proof formal_sva-layout

COVERAGE_TOP_classifier := pmap_classifier_tb
COVERAGE_SOURCES_classifier := -Idv/common $(CLASSIFIER_RTL) $(CLASSIFIER_TB)
COVERAGE_TOP_compress := pmap_compress_tb
COVERAGE_SOURCES_compress := $(COMPRESS_SOURCES)
COVERAGE_TOP_crc := pmap_crc_tb
COVERAGE_SOURCES_crc := $(CRC_SOURCES)
COVERAGE_TOP_ctrl := pmap_ctrl_tb
COVERAGE_SOURCES_ctrl := -f rtl/unit_ctrl.f dv/unit/ctrl/pmap_ctrl_tb.sv
COVERAGE_TOP_ctx_engine := pmap_ctx_engine_tb
COVERAGE_SOURCES_ctx_engine := $(CTX_ENGINE_SOURCES)
COVERAGE_TOP_decompress := pmap_decompress_tb
COVERAGE_SOURCES_decompress := $(DECOMPRESS_SOURCES)
COVERAGE_TOP_decompress_image := pmap_decompress_image_tb
COVERAGE_SOURCES_decompress_image := $(DECOMPRESS_IMAGE_SOURCES)
COVERAGE_TOP_deparser := pmap_deparser_tb
COVERAGE_SOURCES_deparser := $(DEPARSER_SOURCES)
COVERAGE_TOP_egress := pmap_egress_tb
COVERAGE_SOURCES_egress := $(EGRESS_SOURCES)
COVERAGE_TOP_ingress := pmap_ingress_tb
COVERAGE_SOURCES_ingress := $(INGRESS_SOURCES)
COVERAGE_TOP_parser := pmap_parser_tb
COVERAGE_SOURCES_parser := -Idv/common $(PARSER_RTL) $(PARSER_TB)
COVERAGE_TOP_realigner := pmap_realigner_tb
COVERAGE_SOURCES_realigner := $(REALIGNER_SOURCES)
COVERAGE_TOP_reset_sync := pmap_reset_sync_tb
COVERAGE_SOURCES_reset_sync := $(RESET_SYNC_SOURCES)
COVERAGE_TOP_ram_1r1w-flop := pmap_ram_1r1w_tb
COVERAGE_SOURCES_ram_1r1w-flop := $(RAM_1R1W_RTL) $(RAM_1R1W_TB)
COVERAGE_TOP_ram_1r1w-macro := pmap_ram_1r1w_tb
COVERAGE_SOURCES_ram_1r1w-macro := +define+PMAP_ASAP7_MACROS $(RAM_1R1W_MODELS) $(RAM_1R1W_RTL) $(RAM_1R1W_TB)

$(foreach config,proof layout full,\
  $(eval COVERAGE_TOP_lookup-$(config) := pmap_lookup_tb)\
  $(eval COVERAGE_SOURCES_lookup-$(config) := $(LOOKUP_VFLAGS) $(LOOKUP_DEFINE_$(config)) $(LOOKUP_FILES)))
$(foreach config,$(TIMEBASE_CONFIGS),\
  $(eval COVERAGE_TOP_timebase-$(config) := pmap_timebase_tb)\
  $(eval COVERAGE_SOURCES_timebase-$(config) := $(TIMEBASE_DEFINE_$(config)) $(TIMEBASE_SOURCES)))
$(foreach config,$(FORMAL_SVA_CONFIGS),\
  $(eval COVERAGE_TOP_formal_sva-$(config) := pmap_formal_sva_tb)\
  $(eval COVERAGE_SOURCES_formal_sva-$(config) := $(FORMAL_SVA_DEFINE_$(config)) $(FORMAL_SVA_SOURCES)))

COVERAGE_TOP_top := tb_top
COVERAGE_SOURCES_top := $(TOP_TB_INCDIRS) -f rtl/pmap_full.f -f rtl/pmap_checkers.f $(TOP_TB_SOURCES)

COVERAGE_TOP_top-proof := tb_top
COVERAGE_SOURCES_top-proof := +define+PMAP_PROOF $(COVERAGE_SOURCES_top)

COVERAGE_BUILDS := top top-proof $(COVERAGE_UNIT_BUILDS)
coverage_binary = $(COVERAGE_BUILD)/$(1)/V$(COVERAGE_TOP_$(1))
COVERAGE_BINARIES := $(foreach build,$(COVERAGE_BUILDS),$(call coverage_binary,$(build)))

define COVERAGE_BUILD_RULE
$(call coverage_binary,$(1)): $(COVERAGE_DEPENDS) $(filter %.sv %.svh,$(COVERAGE_SOURCES_$(1))) \
  $(wildcard $(TOP_TB_DIR)/*.svh dv/tlm/*.svh dv/common/*.svh)
	@mkdir -p $$(@D)
	@echo "build $(1)"
	@$$(VERILATOR) $$(COVERAGE_VFLAGS) --top-module $(COVERAGE_TOP_$(1)) --Mdir $$(@D) \
	  $(COVERAGE_SOURCES_$(1)) > $$(@D)/build.log 2>&1 || (tail -n 40 $$(@D)/build.log; exit 1)
endef
$(foreach build,$(COVERAGE_BUILDS),$(eval $(call COVERAGE_BUILD_RULE,$(build))))

# runs are named build.seed and take the seeds and arguments of their tests
COVERAGE_UNIT_RUNS := \
  $(foreach seed,$(CLASSIFIER_SEEDS),classifier.$(seed)) \
  $(foreach seed,$(COMPRESS_SEEDS),compress.$(seed)) \
  $(foreach seed,$(CRC_SEEDS),crc.$(seed)) \
  $(foreach seed,$(CTRL_SEEDS),ctrl.$(seed)) \
  $(foreach seed,$(CTX_ENGINE_SEEDS),ctx_engine.$(seed)) \
  $(foreach seed,$(DECOMPRESS_SEEDS),decompress.$(seed)) \
  $(foreach seed,$(DECOMPRESS_IMAGE_SEEDS),decompress_image.$(seed)) \
  $(foreach seed,$(DEPARSER_SEEDS),deparser.$(seed)) \
  $(foreach seed,$(EGRESS_SEEDS),egress.$(seed)) \
  $(foreach seed,$(INGRESS_SEEDS),ingress.$(seed)) \
  $(foreach run,$(LOOKUP_RUNS),lookup-$(subst -,.,$(run))) \
  $(foreach seed,$(PARSER_SEEDS),parser.$(seed)) \
  $(foreach seed,$(RAM_1R1W_SEEDS),ram_1r1w-flop.$(seed) ram_1r1w-macro.$(seed)) \
  $(foreach seed,$(REALIGNER_SEEDS),realigner.$(seed)) \
  $(foreach seed,$(RESET_SYNC_SEEDS),reset_sync.$(seed)) \
  $(foreach config,$(TIMEBASE_CONFIGS),$(foreach seed,$(TIMEBASE_SEEDS),timebase-$(config).$(seed))) \
  $(foreach config,$(FORMAL_SVA_CONFIGS),$(foreach seed,$(FORMAL_SVA_SEEDS),formal_sva-$(config).$(seed)))
COVERAGE_TOP_RUNS := $(addprefix top.,$(subst :,.,$(filter-out $(TOP_TB_KNOWN),$(TOP_TB_RUNS) \
  $(TOP_REUSE_RUNS) $(TOP_TIMEOUT_RUNS))))
COVERAGE_TOP_PROOF_RUNS := $(addprefix top-proof.,$(subst :,.,$(filter-out $(TOP_TB_KNOWN),$(TOP_PROOF_RUNS))))

$(foreach seed,$(CRC_SEEDS),$(eval COVERAGE_ARGS_crc.$(seed) := +cases=$(CRC_CASES)))
$(foreach run,$(LOOKUP_RUNS),$(eval COVERAGE_ARGS_lookup-$(subst -,.,$(run)) := $(LOOKUP_ARGS_$(run))))
COVERAGE_ARGS_decompress.1 := +exhaustive

coverage_data = $(COVERAGE_BUILD)/data/$(1).dat
coverage_seed = $(subst .,,$(suffix $(1)))
COVERAGE_DATA := $(foreach run,$(COVERAGE_UNIT_RUNS) $(COVERAGE_TOP_RUNS) $(COVERAGE_TOP_PROOF_RUNS),\
  $(call coverage_data,$(run)))

# a run counts only when it passes, so a failing one leaves no data file
define COVERAGE_UNIT_RUN_RULE
$(call coverage_data,$(1)): $(call coverage_binary,$(basename $(1))) $(if $(filter crc.%,$(1)),$(CRC_VECTORS))
	@mkdir -p $$(@D) $(COVERAGE_BUILD)/logs
	@rm -f $$@ $$@.part
	@log=$(COVERAGE_BUILD)/logs/$(1).log; \
	 $$< +verilator+rand+reset+2 +verilator+seed+$(call coverage_seed,$(1)) +seed=$(call coverage_seed,$(1)) \
	   $(COVERAGE_ARGS_$(1)) +verilator+coverage+file+$$@.part > $$$$log 2>&1 \
	   && grep -q '^PASS' $$$$log && ! grep -qE '^FAIL|%Error' $$$$log && mv $$@.part $$@ \
	   || { tail -n 20 $$$$log; echo "FAIL coverage run $(1) (log $$$$log)"; exit 1; }
endef
$(foreach run,$(COVERAGE_UNIT_RUNS),$(eval $(call COVERAGE_UNIT_RUN_RULE,$(run))))

# top-level runs are named build.test.seed
define COVERAGE_TOP_RUN_RULE
$(call coverage_data,$(1)): $(call coverage_binary,$(2))
	@mkdir -p $$(@D) $(COVERAGE_BUILD)/logs
	@rm -f $$@ $$@.part
	@PYTHON=$$(PYTHON) bash $(TOP_TB_DIR)/run_test.sh $$< $(COVERAGE_BUILD)/logs \
	  $(basename $(patsubst $(2).%,%,$(1))) $(call coverage_seed,$(1)) +verilator+coverage+file+$$@.part \
	  > $(COVERAGE_BUILD)/logs/$(1).result 2>&1 && mv $$@.part $$@ \
	  || { cat $(COVERAGE_BUILD)/logs/$(1).result; echo "FAIL coverage run $(1)"; exit 1; }
endef
$(foreach run,$(COVERAGE_TOP_RUNS),$(eval $(call COVERAGE_TOP_RUN_RULE,$(run),top)))
$(foreach run,$(COVERAGE_TOP_PROOF_RUNS),$(eval $(call COVERAGE_TOP_RUN_RULE,$(run),top-proof)))

# test-regs checks the register header and test-model the transaction model, and neither holds
# design logic
COVERAGE_TESTS := test-top test-top-reuse test-top-timeouts test-top-proof test-regs test-model test-formal-sva \
  $(sort $(foreach run,$(COVERAGE_UNIT_RUNS),test-$(firstword $(subst -, ,$(basename $(run))))))
# a test target listed as a known failure leaves no data, because a failing run counts for nothing
COVERAGE_KNOWN := $(filter $(TESTS),$(shell cat dv/known_failures.txt))
COVERAGE_UNMEASURED = $(filter-out $(COVERAGE_TESTS) $(COVERAGE_KNOWN),$(TESTS))

# every run goes ahead after a failure, and the figures are printed either way
.PHONY: coverage
coverage:
	@rm -rf $(COVERAGE_BUILD)/data $(COVERAGE_BUILD)/logs $(COVERAGE_BUILD)/annotate $(COVERAGE_BUILD)/*.dat
	@$(MAKE) --no-print-directory -j $(COVERAGE_BUILD_JOBS) $(COVERAGE_BINARIES)
	@status=0; \
	 if [ -n "$(COVERAGE_UNMEASURED)" ]; then echo "FAIL coverage: no coverage run for $(COVERAGE_UNMEASURED)"; status=1; fi; \
	 $(MAKE) --no-print-directory -k -j $(COVERAGE_RUN_JOBS) $(COVERAGE_DATA) || status=1; \
	 $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/data/*.dat || status=1; \
	 $(PYTHON) $(COVERAGE_DIR)/coverage_report.py --target $(COVERAGE_TARGET) \
	   --exclusions $(COVERAGE_DIR)/exclusions.tsv --out $(COVERAGE_BUILD) $(COVERAGE_BUILD)/merged.dat || status=1; \
	 exit $$status
