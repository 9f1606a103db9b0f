VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
JOBS ?= $(shell nproc)

VFLAGS_COMMON = -Wall -Wno-fatal --timescale 1ns/1ps
VFLAGS_TEST = $(VFLAGS_COMMON) --binary --timing --assert --x-assign unique --x-initial unique -j 4 -O2
VFLAGS_LINT = -Wall --lint-only --timing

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

TEST_JOBS ?= 4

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

test:
	@mkdir -p build/logs
	@rm -f build/logs/*.result
	@$(MAKE) --no-print-directory -j 2 $(TEST_BINARIES) > build/logs/binaries.log 2>&1 || \
	  echo "a shared test binary did not build, see build/logs/binaries.log"
	@$(MAKE) --no-print-directory -j $(TEST_JOBS) $(addprefix run-,$(TESTS))
	@pass=$$(cat build/logs/*.result 2>/dev/null | grep -c '^PASS' || true); \
	 fail=$$(cat build/logs/*.result 2>/dev/null | grep -c '^FAIL' || true); \
	 known=$$(cat build/logs/*.result 2>/dev/null | grep -c '^KNOWN-FAIL' || true); \
	 echo "$$known known failures, listed in dv/known_failures.txt"; \
	 echo "$$pass passed, $$fail failed"; \
	 [ "$$pass" -gt 0 ] && [ "$$fail" -eq 0 ]

# slang waivers: package constants, types and functions are shared with the testbenches, the
# bound checkers and the software header, and unused signals are Verilator's check, where each
# waiver names its signals
SLANG_LINT = --quiet -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-package-typedef \
  -Wno-unused-package-subroutine \
  -Wno-unused-but-set-variable

lint:
	$(VERILATOR) $(VFLAGS_LINT) rtl/pmap_lint.vlt -f rtl/pmap_full.f --top-module pmap_top
	$(VERILATOR) $(VFLAGS_LINT) +define+PMAP_LAYOUT rtl/pmap_lint.vlt -f rtl/pmap_full.f --top-module pmap_top
	$(SLANG) $(SLANG_LINT) -f rtl/pmap_full.f --top pmap_top
	$(SLANG) $(SLANG_LINT) -DPMAP_LAYOUT -f rtl/pmap_full.f --top pmap_top

clean:
	rm -rf build
