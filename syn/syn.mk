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
PLACE_UNIT_BUILD := build/place-unit

# One flow run and its timing report, which lands in the work area as report.txt.
# Arguments: work area, design name, file list, build, flow target, placed.
define FLOW_REPORT
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=$(4) NUM_CORES=3 \
	  DESIGN_NAME=$(2) DESIGN_NICKNAME=$(2) PMAP_FILE_LIST=$(CURDIR)/$(3) $(5)
	rm -rf $(1)/report $(1)/report.log $(1)/report.txt
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=$(4) NUM_CORES=3 \
	  DESIGN_NAME=$(2) DESIGN_NICKNAME=$(2) PMAP_FILE_LIST=$(CURDIR)/$(3) \
	  PMAP_PLACED=$(6) PMAP_REPORT_DIR=$(CURDIR)/$(1)/report RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  run > $(1)/report.log 2>&1
	$(PYTHON) syn/synth_figures.py $(1)/report $(1)/results/asap7/$(2)/base/mem.json > $(1)/report.txt
	@cat $(1)/report.txt
endef

# full-size synthesis of the top
.PHONY: synth
synth:
	$(call FLOW_REPORT,$(SYNTH_BUILD),pmap_top,rtl/pmap_full.f,full,synth,0)

# one unit from its own file list
UNIT_NAME = $(patsubst pmap_%,%,$(UNIT))
UNIT_FILE_LIST = $(firstword $(wildcard rtl/unit_$(UNIT_NAME).f rtl/unit_$(firstword $(subst _, ,$(UNIT_NAME))).f))

.PHONY: unit-check
unit-check:
	@test -n "$(UNIT)" || (echo "UNIT is not set"; exit 1)
	@test -n "$(UNIT_FILE_LIST)" || (echo "no file list for $(UNIT)"; exit 1)

# full-size synthesis of one unit
.PHONY: synth-unit
synth-unit: unit-check
	$(call FLOW_REPORT,$(SYNTH_UNIT_BUILD)/$(UNIT),$(UNIT),$(UNIT_FILE_LIST),full,synth,0)

# layout-size placement of one unit with repair_design, without routing
.PHONY: place-unit
place-unit: unit-check
	$(call FLOW_REPORT,$(PLACE_UNIT_BUILD)/$(UNIT),$(UNIT),$(UNIT_FILE_LIST),layout,place,1)

# layout build through routing and the final report
.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/build/pnr PMAP_BUILD=layout finish
