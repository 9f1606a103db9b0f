COVERAGE_DIR := dv/coverage
COVERAGE_BUILD := build/coverage
COVERAGE_TARGET := 90
COVERAGE_JOBS ?= $(JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

# The runs use the test binaries, which carry coverage, and a run already made by make test is not
# made again.
COVERAGE_UNIT_BUILDS := classifier compress crc ctrl ctx_engine decompress decompress_image deparser \
  egress feedback ingress lookup-proof lookup-layout lookup-full parser ram_1r1w-flop ram_1r1w-macro realigner \
  reset_sync timebase-full timebase-layout timebase-proof formal_sva-proof formal_sva-layout \
  formal_sva_ts_jumps-proof formal_sva_ts_jumps-layout

COVERAGE_BINARY_classifier := $(CLASSIFIER_BUILD)/Vpmap_classifier_tb
COVERAGE_BINARY_compress := $(COMPRESS_BUILD)/Vpmap_compress_tb
COVERAGE_BINARY_crc := $(CRC_BUILD)/Vpmap_crc_tb
COVERAGE_BINARY_ctrl := $(CTRL_BINARY)
COVERAGE_BINARY_ctx_engine := $(CTX_ENGINE_BUILD)/Vpmap_ctx_engine_tb
COVERAGE_BINARY_decompress := $(DECOMPRESS_BUILD)/Vpmap_decompress_tb
COVERAGE_BINARY_decompress_image := $(DECOMPRESS_IMAGE_BUILD)/Vpmap_decompress_image_tb
COVERAGE_BINARY_deparser := $(DEPARSER_BUILD)/Vpmap_deparser_tb
COVERAGE_BINARY_egress := $(EGRESS_BUILD)/Vpmap_egress_tb
COVERAGE_BINARY_feedback := $(FEEDBACK_BUILD)/Vpmap_feedback_tb
COVERAGE_BINARY_ingress := $(INGRESS_BUILD)/Vpmap_ingress_tb
COVERAGE_BINARY_parser := $(PARSER_BUILD)/Vpmap_parser_tb
COVERAGE_BINARY_realigner := $(REALIGNER_BUILD)/Vpmap_realigner_tb
COVERAGE_BINARY_reset_sync := $(RESET_SYNC_BUILD)/Vpmap_reset_sync_tb
COVERAGE_BINARY_ram_1r1w-flop := $(RAM_1R1W_BUILD)/flop/Vpmap_ram_1r1w_tb
COVERAGE_BINARY_ram_1r1w-macro := $(RAM_1R1W_BUILD)/macro/Vpmap_ram_1r1w_tb
$(foreach config,proof layout full,\
  $(eval COVERAGE_BINARY_lookup-$(config) := $(LOOKUP_BUILD)/$(config)/Vpmap_lookup_tb))
$(foreach config,$(TIMEBASE_CONFIGS),\
  $(eval COVERAGE_BINARY_timebase-$(config) := $(TIMEBASE_BUILD)/$(config)/Vpmap_timebase_tb))
$(foreach config,$(FORMAL_SVA_CONFIGS),\
  $(eval COVERAGE_BINARY_formal_sva-$(config) := $(FORMAL_SVA_BUILD)/$(config)/Vpmap_formal_sva_tb))
$(foreach config,$(FORMAL_SVA_CONFIGS),\
  $(eval COVERAGE_BINARY_formal_sva_ts_jumps-$(config) := $(FORMAL_SVA_BUILD)/$(config)/Vpmap_formal_sva_tb))
COVERAGE_BINARY_top := $(TOP_TB_BINARY)
COVERAGE_BINARY_top-proof := $(TOP_PROOF_BINARY)
COVERAGE_BINARY_top-macros := $(TOP_MACROS_BINARY)

coverage_binary = $(COVERAGE_BINARY_$(1))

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
  $(foreach seed,$(FEEDBACK_SEEDS),feedback.$(seed)) \
  $(foreach seed,$(INGRESS_SEEDS),ingress.$(seed)) \
  $(foreach run,$(LOOKUP_RUNS),lookup-$(subst -,.,$(run))) \
  $(foreach seed,$(PARSER_SEEDS),parser.$(seed)) \
  $(foreach seed,$(RAM_1R1W_SEEDS),ram_1r1w-flop.$(seed) ram_1r1w-macro.$(seed)) \
  $(foreach seed,$(REALIGNER_SEEDS),realigner.$(seed)) \
  $(foreach seed,$(RESET_SYNC_SEEDS),reset_sync.$(seed)) \
  $(foreach config,$(TIMEBASE_CONFIGS),$(foreach seed,$(TIMEBASE_SEEDS),timebase-$(config).$(seed))) \
  $(foreach config,$(FORMAL_SVA_CONFIGS),$(foreach seed,$(FORMAL_SVA_SEEDS),formal_sva-$(config).$(seed))) \
  $(foreach config,$(FORMAL_SVA_CONFIGS),$(foreach seed,$(FORMAL_SVA_SEEDS),formal_sva_ts_jumps-$(config).$(seed)))
COVERAGE_TOP_RUNS := $(addprefix top.,$(subst :,.,$(filter-out $(TOP_TB_KNOWN) $(TOP_SINGLE_KNOWN) \
  $(TOP_FB_KNOWN) $(TOP_MODES_KNOWN) $(TOP_MODES_ACK_KNOWN) $(TOP_WINDOW_KNOWN),$(TOP_TB_RUNS) \
  $(TOP_REUSE_RUNS) $(TOP_TIMEOUT_RUNS) $(TOP_SINGLE_RUNS) $(TOP_FB_RUNS) $(TOP_MODES_RUNS) \
  $(TOP_MODES_ACK_RUNS) $(TOP_WINDOW_RUNS))))
COVERAGE_TOP_PROOF_RUNS := $(addprefix top-proof.,$(subst :,.,$(filter-out $(TOP_TB_KNOWN),$(TOP_PROOF_RUNS))))
COVERAGE_TOP_MACROS_RUNS := $(addprefix top-macros.,$(subst :,.,$(TOP_MACROS_RUNS)))

$(foreach seed,$(CRC_SEEDS),$(eval COVERAGE_ARGS_crc.$(seed) := +cases=$(CRC_CASES)))
$(foreach run,$(LOOKUP_RUNS),$(eval COVERAGE_ARGS_lookup-$(subst -,.,$(run)) := $(LOOKUP_ARGS_$(run))))
COVERAGE_ARGS_decompress.1 := +exhaustive
$(foreach config,$(FORMAL_SVA_CONFIGS),$(foreach seed,$(FORMAL_SVA_SEEDS),\
  $(eval COVERAGE_ARGS_formal_sva_ts_jumps-$(config).$(seed) := +ts_jumps)))

coverage_seed = $(subst .,,$(suffix $(1)))
COVERAGE_DATA := $(foreach run,$(COVERAGE_UNIT_RUNS) $(COVERAGE_TOP_RUNS) $(COVERAGE_TOP_PROOF_RUNS) \
  $(COVERAGE_TOP_MACROS_RUNS),$(call coverage_file,$(run)))

# a run that make test left without data, because it failed or has not been made, is made here
define COVERAGE_UNIT_RUN_RULE
$(call coverage_file,$(1)): $(call coverage_binary,$(basename $(1))) $(if $(filter crc.%,$(1)),$(CRC_VECTORS))
	@mkdir -p $$(@D) $(COVERAGE_BUILD)/logs
	@log=$(COVERAGE_BUILD)/logs/$(1).log; \
	 $$< +verilator+rand+reset+2 +verilator+seed+$(call coverage_seed,$(1)) +seed=$(call coverage_seed,$(1)) \
	   $(COVERAGE_ARGS_$(1)) $(call coverage_run,$(1)) > $$$$log 2>&1; \
	 $(call coverage_keep,$(1),$$$$log,$$$$?); \
	 [ -f $$@ ] || { tail -n 20 $$$$log; echo "FAIL coverage run $(1) (log $$$$log)"; exit 1; }
endef
$(foreach run,$(COVERAGE_UNIT_RUNS),$(eval $(call COVERAGE_UNIT_RUN_RULE,$(run))))

# top-level runs are named build.test.seed
define COVERAGE_TOP_RUN_RULE
$(call coverage_file,$(1)): $(call coverage_binary,$(2))
	@mkdir -p $$(@D) $(COVERAGE_BUILD)/logs
	@COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/$(2) PYTHON=$$(PYTHON) bash $(TOP_TB_DIR)/run_test.sh $$< \
	  $(COVERAGE_BUILD)/logs $(basename $(patsubst $(2).%,%,$(1))) $(call coverage_seed,$(1)) \
	  > $(COVERAGE_BUILD)/logs/$(1).result 2>&1 \
	  || { cat $(COVERAGE_BUILD)/logs/$(1).result; echo "FAIL coverage run $(1)"; exit 1; }
endef
$(foreach run,$(COVERAGE_TOP_RUNS),$(eval $(call COVERAGE_TOP_RUN_RULE,$(run),top)))
$(foreach run,$(COVERAGE_TOP_PROOF_RUNS),$(eval $(call COVERAGE_TOP_RUN_RULE,$(run),top-proof)))
$(foreach run,$(COVERAGE_TOP_MACROS_RUNS),$(eval $(call COVERAGE_TOP_RUN_RULE,$(run),top-macros)))

# test-regs checks the register header and test-model the transaction model, and neither holds
# design logic
COVERAGE_TESTS := test-top test-top-reuse test-top-timeouts test-top-feedback test-top-modes test-top-proof \
  test-top-modes-ack test-top-modes-window test-top-macros test-regs test-model test-formal-sva \
  test-formal-sva-ts-jumps $(sort $(foreach run,$(TOP_SINGLE_RUNS),$(call top_single_target,$(run)))) \
  $(sort $(foreach run,$(COVERAGE_UNIT_RUNS),test-$(firstword $(subst -, ,$(basename $(run))))))
# a test target listed as a known failure leaves no data, because a failing run counts for nothing
COVERAGE_KNOWN := $(filter $(TESTS),$(shell cat dv/known_failures.txt))
COVERAGE_UNMEASURED = $(filter-out $(COVERAGE_TESTS) $(COVERAGE_KNOWN),$(TESTS))

# every run goes ahead after a failure, and the figures are printed either way
.PHONY: coverage
coverage:
	@rm -rf $(COVERAGE_BUILD)/annotate $(COVERAGE_BUILD)/*.dat
	@status=0; \
	 if [ -n "$(COVERAGE_UNMEASURED)" ]; then echo "FAIL coverage: no coverage run for $(COVERAGE_UNMEASURED)"; status=1; fi; \
	 $(MAKE) --no-print-directory -k -j $(COVERAGE_JOBS) $(COVERAGE_DATA) || status=1; \
	 $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $$(ls $(COVERAGE_DATA) 2> /dev/null) || status=1; \
	 $(PYTHON) $(COVERAGE_DIR)/coverage_report.py --target $(COVERAGE_TARGET) \
	   --exclusions $(COVERAGE_DIR)/exclusions.tsv --out $(COVERAGE_BUILD) $(COVERAGE_BUILD)/merged.dat || status=1; \
	 exit $$status
