TESTS += test-ram_1r1w

RAM_1R1W_DIR := dv/unit/ram_1r1w
RAM_1R1W_BUILD := build/ram_1r1w
RAM_1R1W_SEEDS := 1 2 3
RAM_1R1W_RTL := rtl/pmap_ram_1r1w.sv rtl/pmap_ram_1r1w_checker.sv
RAM_1R1W_MODELS := dv/models/pmap_regfile_model_pkg.sv dv/models/pmap_regfile_model.sv \
  dv/models/fakeregfile_128x64.sv dv/models/fakeregfile_64x64.sv dv/models/fakeregfile_32x46.sv
RAM_1R1W_TB := $(RAM_1R1W_DIR)/pmap_ram_1r1w_bench.sv $(RAM_1R1W_DIR)/pmap_ram_1r1w_tb.sv
RAM_1R1W_BINARIES := $(RAM_1R1W_BUILD)/flop/Vpmap_ram_1r1w_tb $(RAM_1R1W_BUILD)/macro/Vpmap_ram_1r1w_tb

# behavioural array
$(RAM_1R1W_BUILD)/flop/Vpmap_ram_1r1w_tb: $(RAM_1R1W_RTL) $(RAM_1R1W_TB) $(RAM_1R1W_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) --top-module pmap_ram_1r1w_tb --Mdir $(@D) \
	  $(RAM_1R1W_RTL) $(RAM_1R1W_TB) > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

# register-file tiling on the macro models
$(RAM_1R1W_BUILD)/macro/Vpmap_ram_1r1w_tb: $(RAM_1R1W_RTL) $(RAM_1R1W_MODELS) $(RAM_1R1W_TB) \
  $(RAM_1R1W_DIR)/test.mk
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS_TEST) +define+PMAP_ASAP7_MACROS --top-module pmap_ram_1r1w_tb \
	  --Mdir $(@D) $(RAM_1R1W_MODELS) $(RAM_1R1W_RTL) $(RAM_1R1W_TB) \
	  > $(@D)/build.log 2>&1 || (tail -n 40 $(@D)/build.log; exit 1)

.PHONY: test-ram_1r1w
test-ram_1r1w: $(RAM_1R1W_BINARIES)
	@status=0; \
	for implementation in flop macro; do \
	  for seed in $(RAM_1R1W_SEEDS); do \
	    log=$(RAM_1R1W_BUILD)/$$implementation/seed$$seed.log; \
	    $(RAM_1R1W_BUILD)/$$implementation/Vpmap_ram_1r1w_tb +verilator+rand+reset+2 \
	      +verilator+seed+$$seed +seed=$$seed $(call coverage_run,ram_1r1w-$$implementation.$$seed) \
	      > $$log 2>&1; \
	    result=$$?; \
	    $(call coverage_keep,ram_1r1w-$$implementation.$$seed,$$log,$$result); \
	    [ $$result -eq 0 ] || status=1; \
	    grep -q '^PASS ram_1r1w' $$log || status=1; \
	    grep -E '^(PASS|FAIL) ram_1r1w' $$log || (tail -n 20 $$log; echo "FAIL ram_1r1w impl=$$implementation seed=$$seed no result line"); \
	  done; \
	done; \
	exit $$status
