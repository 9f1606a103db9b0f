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

include $(sort $(wildcard dv/unit/*/test.mk dv/top/test.mk dv/formal/test.mk))
-include dv/model/model.mk
-include syn/syn.mk

# each test target prints PASS or FAIL; the summary line counts them
test:
	@mkdir -p build
	@rm -f build/test_results.txt
	@for t in $(TESTS); do \
	  if $(MAKE) --no-print-directory $$t > build/$$t.log 2>&1; then \
	    echo "PASS $$t" | tee -a build/test_results.txt; \
	  else \
	    echo "FAIL $$t (log build/$$t.log)" | tee -a build/test_results.txt; tail -n 20 build/$$t.log; \
	  fi; \
	done
	@pass=$$(grep -c '^PASS' build/test_results.txt || true); \
	 fail=$$(grep -c '^FAIL' build/test_results.txt || true); \
	 echo "$$pass passed, $$fail failed"; \
	 [ "$$pass" -gt 0 ] && [ "$$fail" -eq 0 ]

lint:
	$(VERILATOR) $(VFLAGS_LINT) -f rtl/pmap_full.f --top-module pmap_top
	$(VERILATOR) $(VFLAGS_LINT) +define+PMAP_LAYOUT -f rtl/pmap_full.f --top-module pmap_top
	$(SLANG) --quiet -Weverything -f rtl/pmap_full.f --top pmap_top
	$(SLANG) --quiet -Weverything -DPMAP_LAYOUT -f rtl/pmap_full.f --top pmap_top

clean:
	rm -rf build
