YOSYS ?= yosys
STA ?= $(shell command -v sta)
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
ROUTE_UNIT_BUILD := build/route-unit
PNR_BUILD := build/pnr
NUM_CORES ?= 3

# One flow run and its timing report, which lands in the work area as report.txt.
# Arguments: work area, design name, file list, build, flow target.
define FLOW_REPORT
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=$(4) NUM_CORES=$(NUM_CORES) \
	  DESIGN_NAME=$(2) DESIGN_NICKNAME=$(2) PMAP_FILE_LIST=$(CURDIR)/$(3) $(5)
	rm -rf $(1)/report $(1)/report.log $(1)/report.txt
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=$(4) NUM_CORES=$(NUM_CORES) \
	  DESIGN_NAME=$(2) DESIGN_NICKNAME=$(2) PMAP_FILE_LIST=$(CURDIR)/$(3) \
	  PMAP_REPORT_DIR=$(CURDIR)/$(1)/report RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	  run > $(1)/report.log 2>&1
	$(PYTHON) syn/synth_figures.py $(1)/report $(1)/results/asap7/$(2)/base/mem.json \
	  --logs $(1)/logs/asap7/$(2)/base/1_2_yosys.log > $(1)/report.txt
	@cat $(1)/report.txt
endef

# A die of DIE_SIDE microns replaces the utilization rule where a unit's pins, not its
# cells, set its size. Pins then go on every routing track of the edge.
DIE_MARGIN := 2
CORE_SIDE = $(shell awk 'BEGIN { print $(DIE_SIDE) - $(DIE_MARGIN) }')
LAYOUT_FLOOR = $(if $(DIE_SIDE),CORE_UTILIZATION= DIE_AREA="0 0 $(DIE_SIDE) $(DIE_SIDE)" \
  CORE_AREA="$(DIE_MARGIN) $(DIE_MARGIN) $(CORE_SIDE) $(CORE_SIDE)" \
  PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks")

# A layout-size flow run to a placed or a routed design, its report, and the figures
# read from it into report.txt in the work area. The flow's own metrics reports are
# skipped, because on the compressor (75,000 cells) those of one stage took over 20
# minutes. The report below times setup, hold, recovery and removal at both corners
# in their place.
# Arguments: work area, design name, file list, flow target, stage, the nickname
# where it differs from the design name, and further flow variables.
define LAYOUT_REPORT
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=layout NUM_CORES=$(NUM_CORES) \
	  DESIGN_NAME=$(2) DESIGN_NICKNAME=$(or $(6),$(2)) PMAP_FILE_LIST=$(CURDIR)/$(3) SKIP_REPORT_METRICS=1 \
	  $(LAYOUT_FLOOR) $(7) $(4)
	rm -rf $(1)/report $(1)/report.log $(1)/report.txt
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(1) PMAP_BUILD=layout NUM_CORES=$(NUM_CORES) \
	  DESIGN_NAME=$(2) DESIGN_NICKNAME=$(or $(6),$(2)) PMAP_FILE_LIST=$(CURDIR)/$(3) \
	  $(7) PMAP_STAGE=$(5) PMAP_REPORT_DIR=$(CURDIR)/$(1)/report RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl \
	  run > $(1)/report.log 2>&1
	$(PYTHON) syn/layout_figures.py $(1)/report \
	  $(if $(filter routed,$(5)),--drc $(1)/reports/asap7/$(or $(6),$(2))/base/5_route_drc.rpt) \
	  $(if $(filter $(PNR_BUILD)/%,$(1)),--signoff) > $(1)/report.txt || (cat $(1)/report.txt; exit 1)
	@cat $(1)/report.txt
endef

# one unit's file list, by module name
unit_file_list = $(firstword $(wildcard rtl/unit_$(patsubst pmap_%,%,$(1)).f \
  rtl/unit_$(firstword $(subst _, ,$(patsubst pmap_%,%,$(1)))).f))
file_list_sources = $(filter-out %_checker.sv,$(filter %.sv,$(shell sed -e 's://.*$$::' $(1))))
UNIT_NAME = $(patsubst pmap_%,%,$(UNIT))
UNIT_FILE_LIST = $(call unit_file_list,$(UNIT))

# The top is synthesized in partitions. Each partition is its own flow run at full
# size with its child partitions as black boxes, and all netlists are then linked
# into one design and timed whole. A child partition must take no parameter from its
# parent, so each is synthesized once however often it is instantiated.
SYNTH_TOP_UNITS := u_ctrl:pmap_ctrl u_timebase:pmap_timebase u_ingress:pmap_ingress \
  u_parser:pmap_parser u_classifier:pmap_classifier \
  u_decompress_unpack:pmap_decompress_unpack u_decompress_image:pmap_decompress_image \
  u_lookup:pmap_lookup u_ctx_engine:pmap_ctx_engine u_compress:pmap_compress \
  u_decompress_rebuild:pmap_decompress_rebuild u_crc:pmap_crc u_deparser:pmap_deparser \
  u_realigner:pmap_realigner u_egress:pmap_egress u_feedback:pmap_feedback
SYNTH_TOP_INSTANCES := $(foreach unit,$(SYNTH_TOP_UNITS),$(firstword $(subst :, ,$(unit)))) u_action_select

SYNTH_CHILDREN_pmap_top := $(foreach unit,$(SYNTH_TOP_UNITS),$(lastword $(subst :, ,$(unit))))
SYNTH_CHILDREN_pmap_lookup := pmap_lookup_front pmap_lookup_table pmap_lookup_stash pmap_lookup_decide \
  pmap_lookup_sweep
SYNTH_CHILDREN_pmap_ctx_engine := pmap_ctx_engine_comp pmap_ctx_engine_comp_prep pmap_ctx_engine_decomp \
  pmap_ctx_engine_store
SYNTH_CHILDREN_pmap_ctx_engine_decomp := pmap_decompress_decode
SYNTH_CHILDREN_pmap_crc := pmap_crc_lane pmap_crc_base_lane

# partitions kept hierarchical through mapping
SYNTH_HIERARCHICAL_PARTITIONS ?=

synth_descendants = $(foreach child,$(SYNTH_CHILDREN_$(1)),$(child) $(call synth_descendants,$(child)))
SYNTH_PARTITIONS := pmap_top $(call synth_descendants,pmap_top)

# a unit's own file list, or its parent's for a partition inside a unit
SYNTH_LIST_pmap_top := rtl/pmap_full.f
$(foreach unit,$(SYNTH_CHILDREN_pmap_top),$(eval SYNTH_LIST_$(unit) := $(call unit_file_list,$(unit))))
synth_child_lists = $(foreach child,$(SYNTH_CHILDREN_$(1)),\
  $(eval SYNTH_LIST_$(child) := $(SYNTH_LIST_$(1)))$(call synth_child_lists,$(child)))
$(foreach unit,$(SYNTH_CHILDREN_pmap_top),$(call synth_child_lists,$(unit)))

synth_work = $(SYNTH_BUILD)/$(1)/results/asap7/$(1)/base
SYNTH_NETLISTS := $(foreach module,$(SYNTH_PARTITIONS),$(call synth_work,$(module))/1_2_yosys.v)
SYNTH_LINKED := $(foreach module,$(SYNTH_PARTITIONS),$(SYNTH_BUILD)/$(module)/$(module).v)
SYNTH_SETUP := syn/config.mk syn/constraint.sdc

# A partition is synthesized again only when a file of its list changes.
define SYNTH_PARTITION_RULE
$(call synth_work,$(1))/1_2_yosys.v: $(call file_list_sources,$(SYNTH_LIST_$(1))) $(SYNTH_LIST_$(1)) \
  $(SYNTH_SETUP)
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	@test -n "$(SYNTH_LIST_$(1))" || (echo "no file list for $(1)"; exit 1)
	rm -rf $(SYNTH_BUILD)/$(1)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(SYNTH_BUILD)/$(1) PMAP_BUILD=full NUM_CORES=$(NUM_CORES) \
	  DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) PMAP_FILE_LIST=$(CURDIR)/$(SYNTH_LIST_$(1)) \
	  SYNTH_HIERARCHICAL=$(if $(filter $(1),$(SYNTH_HIERARCHICAL_PARTITIONS)),1,0) \
	  SYNTH_BLACKBOXES="$(SYNTH_CHILDREN_$(1))" $(CURDIR)/$$@

# The STA reader takes no parameter list on an instance, and a child partition has
# none to take, so the lists that yosys writes on the black boxes are dropped.
$(SYNTH_BUILD)/$(1)/$(1).v: $(call synth_work,$(1))/1_2_yosys.v
	perl -0pe 's/ #\(\n(?:\s*\.\w+\([^()]*\),?\n)+\s*\)//g' $$< > $$@
	! grep -q '#(' $$@
endef
$(foreach module,$(SYNTH_PARTITIONS),$(eval $(call SYNTH_PARTITION_RULE,$(module))))

.PHONY: synth-netlists
synth-netlists: $(SYNTH_LINKED)

# Full-size synthesis of the top, linked from the partition netlists and timed whole.
# OpenSTA runs the link in place of OpenROAD, whose flat database of the three million
# cells passed 15 GB before the link was done.
.PHONY: synth
synth: $(SYNTH_LINKED)
	rm -rf $(SYNTH_BUILD)/report $(SYNTH_BUILD)/report.log $(SYNTH_BUILD)/report.txt
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(SYNTH_BUILD)/link PMAP_BUILD=full \
	  OPENROAD_EXE=$(STA) DESIGN_NAME=pmap_top DESIGN_NICKNAME=pmap_top \
	  PMAP_NETLISTS="$(addprefix $(CURDIR)/,$(SYNTH_LINKED))" PMAP_UNITS="$(SYNTH_TOP_INSTANCES)" \
	  PMAP_REPORT_DIR=$(CURDIR)/$(SYNTH_BUILD)/report RUN_SCRIPT=$(CURDIR)/syn/link_timing.tcl \
	  run > $(SYNTH_BUILD)/report.log 2>&1
	$(PYTHON) syn/synth_figures.py $(SYNTH_BUILD)/report \
	  $(patsubst %/1_2_yosys.v,%/mem.json,$(SYNTH_NETLISTS)) --units "$(SYNTH_TOP_INSTANCES)" \
	  --logs "$(subst /results/,/logs/,$(SYNTH_NETLISTS:.v=.log))" \
	  --hierarchical "$(filter $(SYNTH_HIERARCHICAL_PARTITIONS),$(SYNTH_PARTITIONS))" > $(SYNTH_BUILD)/report.new
	mv $(SYNTH_BUILD)/report.new $(SYNTH_BUILD)/report.txt
	@cat $(SYNTH_BUILD)/report.txt

.PHONY: unit-check
unit-check:
	@test -n "$(UNIT)" || (echo "UNIT is not set"; exit 1)
	@test -n "$(UNIT_FILE_LIST)" || (echo "no file list for $(UNIT)"; exit 1)

# full-size synthesis of one unit
.PHONY: synth-unit
synth-unit: unit-check
	$(call FLOW_REPORT,$(SYNTH_UNIT_BUILD)/$(UNIT),$(UNIT),$(UNIT_FILE_LIST),full,synth)

# layout-size placement of one unit with repair_design, without routing
.PHONY: place-unit
place-unit: unit-check
	$(call LAYOUT_REPORT,$(PLACE_UNIT_BUILD)/$(UNIT),$(UNIT),$(UNIT_FILE_LIST),place,placed)

# Layout-size flow of one unit through routing and the final report. The GDS is not
# written, so the target is the final report's log.
.PHONY: route-unit
route-unit: unit-check
	$(call LAYOUT_REPORT,$(ROUTE_UNIT_BUILD)/$(UNIT),$(UNIT),$(UNIT_FILE_LIST),\
	  $(CURDIR)/$(ROUTE_UNIT_BUILD)/$(UNIT)/logs/asap7/$(UNIT)/base/6_report.log,routed)

# The layout build is laid out unit by unit. Each unit instance of pmap_top is its own flow
# run through routing and the final report, from the same config and constraints, with 30%
# of the period as input and output delay on its own ports. A unit whose pins, not its cells,
# set its size gets a square die (DIE_SIDE). The units run smallest first, PNR_JOBS at a
# time, and every one is taken as far as it goes before the summary fails on any miss.
# Detailed routing of one unit takes up to 15 GB, so one job at a time is the default.
PNR_UNITS := pmap_feedback pmap_timebase pmap_decompress_image pmap_decompress_unpack pmap_egress \
  pmap_decompress_rebuild pmap_classifier pmap_deparser pmap_compress pmap_realigner pmap_ingress \
  pmap_lookup pmap_parser pmap_ctrl pmap_crc pmap_ctx_engine
PNR_JOBS ?= 1
PNR_FLOOR_pmap_decompress_image := DIE_SIDE=55
PNR_FLOOR_pmap_decompress_unpack := DIE_SIDE=72
PNR_FLOOR_pmap_classifier := DIE_SIDE=244
PNR_FLOOR_pmap_compress := DIE_SIDE=180
PNR_FLOOR_pmap_ingress := DIE_SIDE=280
PNR_FLOOR_pmap_ctrl := DIE_SIDE=580
PNR_FLOOR_pmap_ctx_engine := DIE_SIDE=500

.PHONY: pnr pnr-unit $(addprefix pnr-,$(PNR_UNITS))
pnr:
	rm -f $(PNR_BUILD)/report.txt
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	$(PYTHON) syn/pnr_summary.py $(PNR_BUILD) $(PNR_UNITS) > $(PNR_BUILD)/report.new; \
	  result=$$?; mv $(PNR_BUILD)/report.new $(PNR_BUILD)/report.txt; cat $(PNR_BUILD)/report.txt; \
	  exit $$result

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@mkdir -p $(PNR_BUILD)/$*
	rm -f $(PNR_BUILD)/$*/report.txt
	$(MAKE) --no-print-directory pnr-unit UNIT=$* $(PNR_FLOOR_$*) \
	  > $(PNR_BUILD)/$*/flow.log 2>&1 || (tail -n 20 $(PNR_BUILD)/$*/flow.log; exit 1)

# one unit of make pnr, with the sign-off check
pnr-unit: unit-check
	$(call LAYOUT_REPORT,$(PNR_BUILD)/$(UNIT),$(UNIT),$(UNIT_FILE_LIST),\
	  $(CURDIR)/$(PNR_BUILD)/$(UNIT)/logs/asap7/$(UNIT)/base/6_report.log,routed)

# netlist reset check in Icarus from unknown values
# NETLIST names another netlist of the module, such as a routed one. Without it the flow's
# synthesis step alone makes the layout-size netlist in the unit's place-unit work area, or
# in a work area of its own for pmap_top.
IVERILOG ?= iverilog
VVP ?= vvp
NETLIST_RESET_BUILD := build/netlist-reset
NETLIST_RESET_TOP = $(filter pmap_top,$(UNIT))
NETLIST_RESET_WORK = $(if $(NETLIST_RESET_TOP),$(NETLIST_RESET_BUILD)/pmap_top/flow,$(PLACE_UNIT_BUILD)/$(UNIT))
NETLIST_RESET_NICKNAME = $(if $(NETLIST_RESET_TOP),pmap,$(UNIT))
NETLIST_RESET_LIST = $(if $(NETLIST_RESET_TOP),rtl/pmap_full.f,$(UNIT_FILE_LIST))
NETLIST_RESET_FLOW = $(CURDIR)/$(NETLIST_RESET_WORK)/results/asap7/$(NETLIST_RESET_NICKNAME)/base/1_2_yosys.v
NETLIST_RESET_RUN = $(NETLIST_RESET_BUILD)/$(UNIT)
STDCELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
REGFILE_MODELS := dv/models/pmap_regfile_model.sv $(wildcard dv/models/fakeregfile_*.sv)

.PHONY: netlist-reset
netlist-reset:
	@test -n "$(UNIT)" || (echo "UNIT is not set"; exit 1)
	@test -n "$(NETLIST_RESET_LIST)" || (echo "no file list for $(UNIT)"; exit 1)
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
ifeq ($(NETLIST),)
	TMPDIR=/tmp $(ORFS_MAKE) WORK_HOME=$(CURDIR)/$(NETLIST_RESET_WORK) PMAP_BUILD=layout \
	  NUM_CORES=$(NUM_CORES) DESIGN_NAME=$(UNIT) DESIGN_NICKNAME=$(NETLIST_RESET_NICKNAME) \
	  PMAP_FILE_LIST=$(CURDIR)/$(NETLIST_RESET_LIST) \
	  $(if $(NETLIST_RESET_TOP),SYNTH_HIERARCHICAL=1) $(NETLIST_RESET_FLOW)
endif
	@mkdir -p $(NETLIST_RESET_RUN)
	$(PYTHON) dv/netlist/netlist_ports.py $(or $(NETLIST),$(NETLIST_RESET_FLOW)) $(UNIT) \
	  dv/netlist/control_outputs.txt > $(NETLIST_RESET_RUN)/netlist_ports.svh
	$(IVERILOG) -g2012 -o $(NETLIST_RESET_RUN)/sim -s tb_netlist_reset -I $(NETLIST_RESET_RUN) \
	  dv/netlist/tb_netlist_reset.sv $(or $(NETLIST),$(NETLIST_RESET_FLOW)) $(STDCELL_MODELS) \
	  $(REGFILE_MODELS) > $(NETLIST_RESET_RUN)/build.log 2>&1 \
	  || (tail -n 40 $(NETLIST_RESET_RUN)/build.log; exit 1)
	$(VVP) -n $(NETLIST_RESET_RUN)/sim > $(NETLIST_RESET_RUN)/run.log 2>&1; \
	  result=$$?; cat $(NETLIST_RESET_RUN)/run.log; \
	  [ $$result -eq 0 ] && grep -q '^PASS netlist-reset' $(NETLIST_RESET_RUN)/run.log
