FORMAL_DIR := dv/formal
FORMAL_BUILD := build/formal
FORMAL_PROOFS := $(sort $(wildcard $(FORMAL_DIR)/*.sby))
FORMAL_JOBS ?= $(JOBS)

.PHONY: formal
formal:
	@rm -rf $(FORMAL_BUILD)/proofs
	@FORMAL_JOBS=$(FORMAL_JOBS) bash $(FORMAL_DIR)/run_proofs.sh $(FORMAL_BUILD)/proofs $(FORMAL_PROOFS)

# the proof properties as bound concurrent assertions, under random stimulus
TESTS += test-formal-sva

FORMAL_SVA_BUILD := $(FORMAL_BUILD)/sva
FORMAL_SVA_SEEDS := 1 2 3
FORMAL_SVA_CONFIGS := proof layout
FORMAL_SVA_DEFINE_proof := +define+PMAP_PROOF
FORMAL_SVA_DEFINE_layout := +define+PMAP_LAYOUT
FORMAL_SVA_SOURCES := \
  rtl/pmap_pkg.sv \
  rtl/pmap_crc_pkg.sv \
  rtl/pmap_format_pkg.sv \
  rtl/pmap_lookup_pkg.sv \
  rtl/pmap_decompress_pkg.sv \
  rtl/pmap_compress_pkg.sv \
  rtl/pmap_ctx_pkg.sv \
  rtl/pmap_ram_1r1w.sv \
  rtl/pmap_ram_1r1w_checker.sv \
  rtl/pmap_pipe_delay.sv \
  rtl/pmap_pipe_delay_formal_checker.sv \
  rtl/pmap_egress.sv \
  rtl/pmap_egress_checker.sv \
  rtl/pmap_egress_formal_checker.sv \
  rtl/pmap_ingress.sv \
  rtl/pmap_ingress_checker.sv \
  rtl/pmap_ingress_formal_checker.sv \
  rtl/pmap_timebase.sv \
  rtl/pmap_timebase_checker.sv \
  rtl/pmap_timebase_formal_checker.sv \
  rtl/pmap_decompress_prepare.sv \
  rtl/pmap_decompress_decode.sv \
  rtl/pmap_ctx_engine_track.sv \
  rtl/pmap_ctx_engine_fit.sv \
  rtl/pmap_ctx_engine_comp_row.sv \
  rtl/pmap_ctx_engine_comp_pick.sv \
  rtl/pmap_ctx_engine_comp_prep.sv \
  rtl/pmap_ctx_engine_comp.sv \
  rtl/pmap_ctx_engine_decomp.sv \
  rtl/pmap_ctx_engine_store.sv \
  rtl/pmap_ctx_engine.sv \
  rtl/pmap_ctx_engine_formal_checker.sv \
  rtl/pmap_ctx_engine_comp_formal_checker.sv \
  rtl/pmap_lsb_roundtrip_checker.sv \
  $(FORMAL_DIR)/pmap_formal_sva_tb.sv

$(FORMAL_SVA_BUILD)/%/Vpmap_formal_sva_tb: $(FORMAL_SVA_SOURCES) $(FORMAL_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) $(FORMAL_SVA_DEFINE_$*) --top-module pmap_formal_sva_tb \
	  --Mdir $(@D) $(FORMAL_SVA_SOURCES) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; exit 1)

# every configuration and seed, each judged by its result line, with arguments (log prefix,
# plusargs, coverage run name kept when not empty)
define formal_sva_runs
status=0; \
for config in $(FORMAL_SVA_CONFIGS); do \
  for seed in $(FORMAL_SVA_SEEDS); do \
    log=$(FORMAL_SVA_BUILD)/$$config/$(1)seed$$seed.log; \
    $(FORMAL_SVA_BUILD)/$$config/Vpmap_formal_sva_tb +verilator+rand+reset+2 \
      +verilator+seed+$$seed +seed=$$seed $(2) \
      $(if $(3),$(call coverage_run,$(3)-$$config.$$seed)) > $$log 2>&1; \
    result=$$?; \
    $(if $(3),$(call coverage_keep,$(3)-$$config.$$seed,$$log,$$result);) \
    [ $$result -eq 0 ] || status=1; \
    grep -q '^PASS formal-sva' $$log || status=1; \
    grep -E '^(PASS|FAIL) formal-sva' $$log \
      || (tail -n 20 $$log; echo "FAIL formal-sva build=$$config seed=$$seed no result line"); \
  done; \
done; \
exit $$status
endef

.PHONY: test-formal-sva
test-formal-sva: $(foreach config,$(FORMAL_SVA_CONFIGS),$(FORMAL_SVA_BUILD)/$(config)/Vpmap_formal_sva_tb)
	@$(call formal_sva_runs,,,formal_sva)

# the same runs with timestamp moves that only 32-bit windows judge correctly
TESTS += test-formal-sva-ts-jumps
TEST_BINARIES += $(foreach config,$(FORMAL_SVA_CONFIGS),$(FORMAL_SVA_BUILD)/$(config)/Vpmap_formal_sva_tb)

.PHONY: test-formal-sva-ts-jumps
test-formal-sva-ts-jumps: $(foreach config,$(FORMAL_SVA_CONFIGS),$(FORMAL_SVA_BUILD)/$(config)/Vpmap_formal_sva_tb)
	@$(call formal_sva_runs,ts_jumps-,+ts_jumps,formal_sva_ts_jumps)
