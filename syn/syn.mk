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

SYNTH_BUILD := build/synth
SYNTH_UNIT_BUILD := build/synth-unit

# The report is read from the netlist before placement at the slow corner.
# Arguments: work area, report folder, design name, file list.
define SYNTH_RUN
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=full NUM_CORES=3 \
	  DESIGN_NAME=$(3) DESIGN_NICKNAME=$(3) PMAP_FILE_LIST=$(CURDIR)/$(4) synth
	rm -rf $(2) $(2).log $(2).txt
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=full NUM_CORES=3 \
	  DESIGN_NAME=$(3) DESIGN_NICKNAME=$(3) PMAP_FILE_LIST=$(CURDIR)/$(4) \
	  PMAP_REPORT_DIR=$(CURDIR)/$(2) RUN_SCRIPT=$(CURDIR)/syn/timing.tcl run > $(CURDIR)/$(2).log 2>&1
	$(PYTHON) syn/synth_figures.py $(2) $(1)/results/asap7/$(3)/base/mem.json > $(2).txt
	@cat $(2).txt
endef

# full-size synthesis of the top
.PHONY: synth
synth:
	$(call SYNTH_RUN,$(SYNTH_BUILD),$(SYNTH_BUILD)/report,pmap_top,rtl/pmap_full.f)

# full-size synthesis of one unit from its own file list
UNIT_NAME = $(patsubst pmap_%,%,$(UNIT))
UNIT_FILE_LIST = $(firstword $(wildcard rtl/unit_$(UNIT_NAME).f rtl/unit_$(firstword $(subst _, ,$(UNIT_NAME))).f))

.PHONY: synth-unit
synth-unit:
	@test -n "$(UNIT)" || (echo "UNIT is not set"; exit 1)
	@test -n "$(UNIT_FILE_LIST)" || (echo "no file list for $(UNIT)"; exit 1)
	$(call SYNTH_RUN,$(SYNTH_UNIT_BUILD)/$(UNIT),$(SYNTH_UNIT_BUILD)/$(UNIT)/report,$(UNIT),$(UNIT_FILE_LIST))

# layout build through routing and the final report
.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/build/pnr PMAP_BUILD=layout finish
