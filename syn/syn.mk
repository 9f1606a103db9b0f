YOSYS ?= yosys
ELAB_F ?= rtl/pmap_full.f
ELAB_TOP ?= pmap_top
ELAB_BUILD := build/elab

ORFS_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk

# latch, loop, undriven and multiple-driver check of one build
.PHONY: elab
elab:
	@mkdir -p $(ELAB_BUILD)
	TMPDIR=/tmp ELAB_F=$(ELAB_F) ELAB_TOP=$(ELAB_TOP) $(YOSYS) -q -l $(ELAB_BUILD)/yosys.log \
	  -c syn/elab.tcl

# full-size synthesis and timing at both corners
.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/build/synth PMAP_BUILD=full synth-report

# layout build through routing and the final report
.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/build/pnr PMAP_BUILD=layout finish
