VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= $(shell nproc)

# A run of a model compiled at -O0 takes five times as long, so the fast path is compiled at -O1.
# The runtime library is compiled once, by ccache, and gets -O2. Testbench processes are compiled
# at -O0 (dv/common/verilated_opt.mk).
BUILD_JOBS ?= 2

# Generated C++ is left in Verilator's own files rather than grouped, so a mutant copy compiles only
# the files its fault changed and takes the others from the compiler cache.
OUTPUT_GROUPS ?= 0
VERILATOR_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2

VFLAGS_COMMON = -Wall -Wno-fatal --timescale 1ns/1ps
VFLAGS_BUILD = $(VFLAGS_COMMON) --binary --timing --assert --x-assign unique --x-initial unique -O2 \
  --build-jobs $(BUILD_JOBS) --verilate-jobs $(BUILD_JOBS) --output-groups $(OUTPUT_GROUPS) \
  -MAKEFLAGS "$(VERILATOR_OPT) MAKEFILES=$(VERILATED_OPT_MK)"
VERILATED_OPT_MK = $(CURDIR)/dv/common/verilated_opt.mk
VFLAGS_LINT = -Wall --lint-only --timing

# Every testbench is built once, with coverage of the RTL, so the test runs give the data that
# make coverage merges. A run writes its data under a temporary name, kept only when it passes.
VFLAGS_COVERAGE = --coverage-line --coverage-user dv/coverage/rtl_only.vlt
VFLAGS_TEST = $(VFLAGS_BUILD) $(VFLAGS_COVERAGE)
COVERAGE_DATA_DIR := build/coverage/data
coverage_file = $(COVERAGE_DATA_DIR)/$(1).dat
coverage_run = +verilator+coverage+file+$(call coverage_file,$(1)).part
coverage_keep = bash dv/coverage/keep.sh $(call coverage_file,$(1)) $(2) $(3)

# the mutant copies share this cache, so each build compiles only what its fault changed
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
# Every build makes its own precompiled header, which ccache hashes only with these settings, so
# without them no generated file of a mutant copy is ever found in the cache.
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

TESTS :=

.PHONY: all lint test elab model synth pnr clean
all: lint test elab

# binaries that several test targets share are built once, ahead of the parallel runs
TEST_BINARIES :=

include $(sort $(wildcard dv/unit/*/test.mk dv/top/test.mk dv/formal/test.mk))
include dv/top/throughput.mk
include dv/model/model.mk
include syn/syn.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk

TEST_JOBS ?= $(JOBS)

# These testbenches run for seconds but take minutes to compile at -O1, so their models are
# compiled at -O0.
$(DECOMPRESS_IMAGE_BUILD)/Vpmap_decompress_image_tb $(CRC_BUILD)/Vpmap_crc_tb: \
  VERILATOR_OPT = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2

# The processes of these testbenches drive and check every cycle, and at -O0 their runs took more
# CPU time than the compile saves, so they keep -O1.
$(REALIGNER_BUILD)/Vpmap_realigner_tb $(FORMAL_SVA_BUILD)/%/Vpmap_formal_sva_tb: VERILATED_OPT_MK =

# each test runs in its own make, so one failure does not stop the others
run-%:
	@mkdir -p build/logs
	@if $(MAKE) --no-print-directory $* > build/logs/$*.log 2>&1; then \
	  echo "PASS $*" > build/logs/$*.result; \
	elif grep -qx '$*' dv/known_failures.txt; then \
	  echo "KNOWN-FAIL $* (listed in dv/known_failures.txt, log build/logs/$*.log)" > build/logs/$*.result; \
	else \
	  echo "FAIL $* (log build/logs/$*.log)" > build/logs/$*.result; \
	  tail -n 30 build/logs/$*.log >> build/logs/$*.result; \
	fi
	@cat build/logs/$*.result

# A result counts by its first line alone, because the log tail behind a failure holds PASS and
# FAIL lines of its own. A target that left no result has failed.
test:
	@mkdir -p build/logs
	@rm -f build/logs/*.result
	@mkdir -p $(COVERAGE_DATA_DIR)
	@$(MAKE) --no-print-directory -j $(TEST_JOBS) $(TEST_BINARIES) > build/logs/binaries.log 2>&1 || \
	  echo "a shared test binary did not build, see build/logs/binaries.log"
	@$(MAKE) --no-print-directory -j $(TEST_JOBS) $(addprefix run-,$(TESTS)) || \
	  echo "a test run stopped before it wrote its result"
	@pass=0; fail=0; known=0; \
	 for target in $(sort $(TESTS)); do \
	   result=$$(head -n 1 build/logs/$$target.result 2>/dev/null); \
	   case "$$result" in \
	     "PASS $$target") pass=$$((pass + 1)) ;; \
	     "KNOWN-FAIL $$target "*) known=$$((known + 1)) ;; \
	     "FAIL $$target "*) fail=$$((fail + 1)) ;; \
	     *) fail=$$((fail + 1)); echo "FAIL $$target (no result)" ;; \
	   esac; \
	 done; \
	 echo "$$known known failures, listed in dv/known_failures.txt"; \
	 echo "$$pass passed, $$fail failed"; \
	 [ "$$pass" -gt 0 ] && [ "$$fail" -eq 0 ]

# slang waivers: package constants, types and functions are shared with the testbenches, the
# bound checkers and the software header, and unused signals are Verilator's check, where each
# waiver names its signals
SLANG_LINT = --quiet -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-package-typedef \
  -Wno-unused-package-subroutine \
  -Wno-unused-but-set-variable

# the four lint runs are independent, so they run side by side
.PHONY: lint-verilator lint-verilator-layout lint-slang lint-slang-layout
lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) lint-verilator lint-verilator-layout lint-slang lint-slang-layout

lint-verilator:
	$(VERILATOR) $(VFLAGS_LINT) rtl/pmap_lint.vlt -f rtl/pmap_full.f --top-module pmap_top

lint-verilator-layout:
	$(VERILATOR) $(VFLAGS_LINT) +define+PMAP_LAYOUT rtl/pmap_lint.vlt -f rtl/pmap_full.f --top-module pmap_top

lint-slang:
	$(SLANG) $(SLANG_LINT) -f rtl/pmap_full.f --top pmap_top

lint-slang-layout:
	$(SLANG) $(SLANG_LINT) -DPMAP_LAYOUT -f rtl/pmap_full.f --top pmap_top

clean:
	rm -rf build

# the test runs write their coverage here
$(TESTS) $(addprefix lookup-run-,$(LOOKUP_RUNS)): | $(COVERAGE_DATA_DIR)
$(COVERAGE_DATA_DIR):
	@mkdir -p $@
