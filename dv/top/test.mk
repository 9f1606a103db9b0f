TESTS += test-top
TEST_BINARIES += build/verif/top/Vtb_top build/verif/top_proof/Vtb_top

TOP_TB_DIR := dv/top
TOP_TB_BUILD := build/verif/top
TOP_TB_BINARY := $(TOP_TB_BUILD)/Vtb_top
TOP_TB_SOURCES := dv/tlm/pmap_model_pkg.sv dv/tlm/pmap_model_crc_pkg.sv dv/tlm/pmap_model_fields_pkg.sv \
  dv/tlm/pmap_model_context_pkg.sv $(TOP_TB_DIR)/pmap_top_tb_pkg.sv $(TOP_TB_DIR)/tb_top.sv
TOP_TB_INCLUDES := $(wildcard $(TOP_TB_DIR)/*.svh dv/tlm/*.svh)
TOP_TB_INCDIRS := -I$(TOP_TB_DIR) -Idv/tlm
TOP_TB_JOBS ?= $(JOBS)

# test and seed pairs
TOP_TB_RUNS := \
  top_passthrough_sizes:1 \
  top_shaping_lending:1 \
  top_backpressure:1 \
  top_backpressure:2 \
  top_parse_error:1 \
  top_reset_midpacket:1 \
  top_commit_inflight:1 \
  top_random:1 \
  top_random:2 \
  top_random:3 \
  top_throughput:1 \
  top_lending_rate:1 \
  top_window_gaps:1 \
  top_window_gaps:2 \
  top_commit_write_lock:1 \
  top_reset_each_port:1 \
  top_long_stall:1 \
  top_ctx_loopback:1 \
  top_ctx_loopback:2 \
  top_ctx_both_ports:1 \
  top_ctx_sn_wrap:1 \
  top_ctx_no_room:1 \
  top_ctx_refresh_count:1 \
  top_ctx_loss_bursts:1 \
  top_ctx_loss_bursts:2 \
  top_ctx_repair_last:1 \
  top_ctx_kinds:1 \
  top_ctx_kinds:2 \
  top_ctx_decomp_errors:1 \
  top_mixed:1 \
  top_mixed:2 \
  top_mixed_loss:1 \
  top_mixed_loss:2 \
  top_mixed_loss:3 \
  top_profiles:1 \
  top_profiles:2 \
  top_modes:1 \
  top_refresh_time:1 \
  top_refresh_commit:1 \
  top_length_formats:1 \
  top_crc_widths:1 \
  top_crc_commit:1 \
  top_offset_change:1 \
  top_ctx_ops:1 \
  top_readout_race:1 \
  top_full_bucket:1 \
  top_counters:1 \
  top_fill:1

# the context tests take the table programmes of the unit tests
TOP_TB_INCLUDES += dv/common/pmap_programs.svh

$(TOP_TB_BINARY): rtl/pmap_full.f rtl/pmap_checkers.f $(wildcard rtl/*.sv) $(TOP_TB_SOURCES) $(TOP_TB_INCLUDES) \
  $(TOP_TB_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module tb_top --Mdir $(@D) $(TOP_TB_INCDIRS) \
	  -f rtl/pmap_full.f -f rtl/pmap_checkers.f $(TOP_TB_SOURCES) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# runs listed as test:seed in dv/known_failures.txt are run and reported but do not fail the target
TOP_TB_KNOWN := $(filter $(TOP_TB_RUNS),$(shell cat dv/known_failures.txt))

# Every run is independent, so they share the machine, and the known failures run among the others.
# Arguments: the test:seed runs and those of them listed as known failures.
top_known_runs = @printf '%s\n' $(1) | tr ':' ' ' | \
  COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/top PYTHON=$(PYTHON) xargs -P $(TOP_TB_JOBS) -n 2 \
  sh -c 'bash $(TOP_TB_DIR)/run_test.sh $(TOP_TB_BINARY) $(TOP_TB_BUILD) "$$0" "$$1" || \
    { case " $(2) " in *" $$0:$$1 "*) echo "KNOWN-FAIL $$0:$$1 (listed in dv/known_failures.txt)" ;; \
      *) exit 1 ;; esac; }'

.PHONY: test-top
test-top: $(TOP_TB_BINARY)
	$(call top_known_runs,$(TOP_TB_RUNS),$(TOP_TB_KNOWN))

# feedback elements, a target of their own with its known failures run and reported
TESTS += test-top-feedback

TOP_FB_RUNS := \
  top_fb_locations:1 \
  top_fb_back_to_back:1 \
  top_fb_back_to_back:2 \
  top_fb_timeout_race:1 \
  top_fb_in_full:1 \
  top_fb_out_stall:1 \
  top_fb_reset:1 \
  top_fb_reset:2 \
  top_fb_rate:1

TOP_FB_KNOWN := $(filter $(TOP_FB_RUNS),$(shell cat dv/known_failures.txt))

.PHONY: test-top-feedback
test-top-feedback: $(TOP_TB_BINARY)
	$(call top_known_runs,$(TOP_FB_RUNS),$(TOP_FB_KNOWN))

# bidirectional modes over the looped feedback channel, each run on two seeds where it is short
TESTS += test-top-modes

TOP_MODES_RUNS := \
  top_modes_loss_o:1 \
  top_modes_loss_o:2 \
  top_modes_loss_r:1 \
  top_modes_loss_r:2 \
  top_modes_r_changes:1 \
  top_modes_r_changes:2 \
  top_modes_o_nack:1 \
  top_modes_o_repair:1 \
  top_modes_r_reuse:1 \
  top_modes_r_reuse:2 \
  top_modes_stale:1 \
  top_modes_r_cut:1 \
  top_modes_changes:1 \
  top_modes_meet:1 \
  top_modes_meet:2 \
  top_modes_fifos:1

TOP_MODES_KNOWN := $(filter $(TOP_MODES_RUNS),$(shell cat dv/known_failures.txt))

.PHONY: test-top-modes
test-top-modes: $(TOP_TB_BINARY)
	$(call top_known_runs,$(TOP_MODES_RUNS),$(TOP_MODES_KNOWN))

# late ACKs after a backward SN step in R and O, a target of its own with its known failures run
# and reported
TESTS += test-top-modes-ack

TOP_MODES_ACK_RUNS := \
  top_modes_ack_rotate_r:1 \
  top_modes_ack_change_r:1 \
  top_modes_ack_change_o:1 \
  top_modes_ack_range_o:1

TOP_MODES_ACK_KNOWN := $(filter $(TOP_MODES_ACK_RUNS),$(shell cat dv/known_failures.txt))

.PHONY: test-top-modes-ack
test-top-modes-ack: $(TOP_TB_BINARY)
	$(call top_known_runs,$(TOP_MODES_ACK_RUNS),$(TOP_MODES_ACK_KNOWN))

# block counts at or above the loss window, the R runs on one seed for each L from 3 to 6
TESTS += test-top-modes-window

TOP_WINDOW_RUNS := \
  top_modes_window_commit:1 \
  top_modes_window_r_back:1 \
  top_modes_window_r_back:2 \
  top_modes_window_r_back:3 \
  top_modes_window_r_back:4

TOP_WINDOW_KNOWN := $(filter $(TOP_WINDOW_RUNS),$(shell cat dv/known_failures.txt))

.PHONY: test-top-modes-window
test-top-modes-window: $(TOP_TB_BINARY)
	$(call top_known_runs,$(TOP_WINDOW_RUNS),$(TOP_WINDOW_KNOWN))

# context reuse and reset, and the timeouts, each a target of its own so a known failure of one
# leaves the others in the pass decision
TESTS += test-top-reuse test-top-timeouts

TOP_REUSE_RUNS := \
  top_reset_ctx:1 \
  top_learn_reuse:1 \
  top_cid_reuse:1 \
  top_decomp_back_to_back:1

TOP_TIMEOUT_RUNS := \
  top_timeout_bounds:1 \
  top_timeout_race:1 \
  top_two_timeouts:1 \
  top_stash_timeout:1 \
  top_timeout_queue:1

.PHONY: test-top-reuse test-top-timeouts
test-top-reuse: $(TOP_TB_BINARY)
	@printf '%s\n' $(TOP_REUSE_RUNS) | tr ':' ' ' | \
	  COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/top PYTHON=$(PYTHON) xargs -P $(TOP_TB_JOBS) -n 2 \
	  bash $(TOP_TB_DIR)/run_test.sh $(TOP_TB_BINARY) $(TOP_TB_BUILD)

# A run that fails today has a target of its own, so dv/known_failures.txt can name it alone.
TESTS += test-top-ts-wide-jump test-top-lsb-widths test-top-ts-jumps test-top-decomp-length \
  test-top-decomp-flag test-top-decomp-order

# single runs with a target of their own, each kept for coverage when it passes
TOP_SINGLE_RUNS := top_ts_wide_jump:1 top_lsb_widths:1 top_ts_jumps:1 top_decomp_length:1 \
  top_decomp_flag:1 top_decomp_order:1 top_decomp_order:2
TOP_SINGLE_RUNS += top_long_frames:1
top_single_run = @COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/top PYTHON=$(PYTHON) bash $(TOP_TB_DIR)/run_test.sh \
  $(TOP_TB_BINARY) $(TOP_TB_BUILD) $(1) 1

# single runs of a target listed in dv/known_failures.txt leave no coverage data
top_single_target = test-$(subst _,-,$(firstword $(subst :, ,$(1))))
TOP_SINGLE_KNOWN := $(foreach run,$(TOP_SINGLE_RUNS),\
  $(if $(filter $(call top_single_target,$(run)),$(shell cat dv/known_failures.txt)),$(run)))

.PHONY: test-top-ts-wide-jump test-top-lsb-widths test-top-ts-jumps test-top-decomp-length \
  test-top-decomp-flag test-top-decomp-order
test-top-ts-wide-jump: $(TOP_TB_BINARY)
	$(call top_single_run,top_ts_wide_jump)

test-top-lsb-widths: $(TOP_TB_BINARY)
	$(call top_single_run,top_lsb_widths)

test-top-ts-jumps: $(TOP_TB_BINARY)
	$(call top_single_run,top_ts_jumps)

test-top-decomp-length: $(TOP_TB_BINARY)
	$(call top_single_run,top_decomp_length)

test-top-decomp-flag: $(TOP_TB_BINARY)
	$(call top_single_run,top_decomp_flag)

# IRs and rebuilt frames past 16,383 bytes, and frames whose length contradicts their header
TESTS += test-top-long-frames

.PHONY: test-top-long-frames
test-top-long-frames: $(TOP_TB_BINARY)
	$(call top_single_run,top_long_frames)

# both seeds run whatever the first gives
test-top-decomp-order: $(TOP_TB_BINARY)
	@status=0; \
	 for seed in 1 2; do \
	   COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/top PYTHON=$(PYTHON) bash $(TOP_TB_DIR)/run_test.sh \
	     $(TOP_TB_BINARY) $(TOP_TB_BUILD) top_decomp_order $$seed || status=1; \
	 done; \
	 exit $$status

test-top-timeouts: $(TOP_TB_BINARY)
	@printf '%s\n' $(TOP_TIMEOUT_RUNS) | tr ':' ' ' | \
	  COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/top PYTHON=$(PYTHON) xargs -P $(TOP_TB_JOBS) -n 2 \
	  bash $(TOP_TB_DIR)/run_test.sh $(TOP_TB_BINARY) $(TOP_TB_BUILD)

# the proof build, whose epoch wraps every 1,024 cycles, in a binary of its own
TESTS += test-top-proof

TOP_PROOF_BUILD := build/verif/top_proof
TOP_PROOF_BINARY := $(TOP_PROOF_BUILD)/Vtb_top

TOP_PROOF_RUNS := \
  top_epoch_wrap:1

# The two top-level builds run ahead of the tests. The proof build, in four groups of generated
# C++, makes a single short run, so its model is compiled at -O0, which takes a quarter of the
# compile time. The flop build is left ungrouped, so its testbench processes go to -O0 alone.
$(TOP_TB_BINARY) $(TOP_PROOF_BINARY): BUILD_JOBS = $(JOBS)
$(TOP_PROOF_BINARY): OUTPUT_GROUPS = 4
$(TOP_PROOF_BINARY): VERILATOR_OPT = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2

$(TOP_PROOF_BINARY): rtl/pmap_full.f rtl/pmap_checkers.f $(wildcard rtl/*.sv) $(TOP_TB_SOURCES) \
  $(TOP_TB_INCLUDES) $(TOP_TB_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) +define+PMAP_PROOF --top-module tb_top --Mdir $(@D) $(TOP_TB_INCDIRS) \
	  -f rtl/pmap_full.f -f rtl/pmap_checkers.f $(TOP_TB_SOURCES) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-top-proof
test-top-proof: $(TOP_PROOF_BINARY)
	@printf '%s\n' $(TOP_PROOF_RUNS) | tr ':' ' ' | \
	  COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/top-proof PYTHON=$(PYTHON) xargs -P $(TOP_TB_JOBS) -n 2 \
	  bash $(TOP_TB_DIR)/run_test.sh $(TOP_PROOF_BINARY) $(TOP_PROOF_BUILD)

# The macro build maps every array over 4,096 bits onto the register-file models, as the
# synthesis flow does, so the tiling, bank selects and read timing of the taped-out RAMs carry
# traffic. It runs at the size of the other top-level tests.
TESTS += test-top-macros
TEST_BINARIES += build/verif/top_macros/Vtb_top

TOP_MACROS_BUILD := build/verif/top_macros
TOP_MACROS_BINARY := $(TOP_MACROS_BUILD)/Vtb_top
TOP_MACROS_MODELS := dv/models/pmap_regfile_model_pkg.sv dv/models/pmap_regfile_model.sv \
  $(sort $(wildcard dv/models/fakeregfile_*.sv))

TOP_MACROS_RUNS := \
  top_ctx_loopback:1 \
  top_random:1 \
  top_reset_ctx:1

# The three runs take seconds, so the model is compiled at -O0 like the proof build.
$(TOP_MACROS_BINARY): BUILD_JOBS = $(JOBS)
$(TOP_MACROS_BINARY): OUTPUT_GROUPS = 4
$(TOP_MACROS_BINARY): VERILATOR_OPT = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2

$(TOP_MACROS_BINARY): rtl/pmap_full.f rtl/pmap_checkers.f $(wildcard rtl/*.sv) $(TOP_MACROS_MODELS) \
  $(TOP_TB_SOURCES) $(TOP_TB_INCLUDES) $(TOP_TB_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) +define+PMAP_ASAP7_MACROS --top-module tb_top --Mdir $(@D) \
	  $(TOP_TB_INCDIRS) $(TOP_MACROS_MODELS) -f rtl/pmap_full.f -f rtl/pmap_checkers.f \
	  $(TOP_TB_SOURCES) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-top-macros
test-top-macros: $(TOP_MACROS_BINARY)
	@printf '%s\n' $(TOP_MACROS_RUNS) | tr ':' ' ' | \
	  COVERAGE_PREFIX=$(COVERAGE_DATA_DIR)/top-macros PYTHON=$(PYTHON) xargs -P $(TOP_TB_JOBS) -n 2 \
	  bash $(TOP_TB_DIR)/run_test.sh $(TOP_MACROS_BINARY) $(TOP_MACROS_BUILD)

# the transaction model alone: CRC check values and a compress then decompress round trip
TESTS += test-model

MODEL_TB_BUILD := build/verif/model
MODEL_TB_BINARY := $(MODEL_TB_BUILD)/Vtb_model
MODEL_SOURCES := $(filter dv/tlm/%,$(TOP_TB_SOURCES))
MODEL_INCLUDES := $(wildcard dv/tlm/*.svh)

$(MODEL_TB_BINARY): rtl/pmap_pkg.sv $(MODEL_SOURCES) $(MODEL_INCLUDES) $(TOP_TB_DIR)/pmap_top_tb_pkg.sv \
  dv/tlm/tb_model.sv $(TOP_TB_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_BUILD) --top-module tb_model --Mdir $(@D) -Idv/tlm rtl/pmap_pkg.sv \
	  $(MODEL_SOURCES) $(TOP_TB_DIR)/pmap_top_tb_pkg.sv dv/tlm/tb_model.sv > $(@D)/build.log 2>&1 || \
	  (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-model
test-model: $(MODEL_TB_BINARY)
	@$(MODEL_TB_BINARY) > $(MODEL_TB_BUILD)/run.log 2>&1; grep -E "^(INFO|ERROR|PASS|FAIL)" $(MODEL_TB_BUILD)/run.log | head -n 40; \
	  grep -q "^PASS model_roundtrip" $(MODEL_TB_BUILD)/run.log
