TESTS += test-regs

REGS_BUILD := build/regs

# the C side lists every object-like macro of the header, so a value added
# to the header without a package counterpart fails as well
.PHONY: test-regs
test-regs:
	@mkdir -p $(REGS_BUILD)
	sed -n 's/^#define \(PMAP_[A-Z0-9_]*\) .*/    PMAP_NAMED(\1),/p' sw/pmap_regs.h > $(REGS_BUILD)/pmap_regs_names.inc
	$(VERILATOR) $(VFLAGS_BUILD) -Mdir $(REGS_BUILD)/obj -o pmap_regs_tb \
	  -CFLAGS "-I$(CURDIR)/sw -I$(CURDIR)/$(REGS_BUILD) -Wall -Werror" \
	  rtl/pmap_pkg.sv rtl/pmap_ctrl_pkg.sv rtl/pmap_lookup_pkg.sv rtl/pmap_crc_pkg.sv \
	  rtl/pmap_format_pkg.sv rtl/pmap_decompress_pkg.sv rtl/pmap_ctx_pkg.sv dv/unit/regs/pmap_regs_tb.sv dv/unit/regs/pmap_regs_dpi.c \
	  --top-module pmap_regs_tb > $(REGS_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(REGS_BUILD)/build.log; echo "FAIL test-regs build"; exit 1; }
	$(REGS_BUILD)/obj/pmap_regs_tb +verilator+rand+reset+2 +verilator+seed+1 +seed=1 > $(REGS_BUILD)/run.log 2>&1; \
	  cat $(REGS_BUILD)/run.log | grep -v '^- '; \
	  grep -q '^PASS' $(REGS_BUILD)/run.log && ! grep -qE '^FAIL|%Error' $(REGS_BUILD)/run.log
