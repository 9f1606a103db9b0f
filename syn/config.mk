export PLATFORM = asap7

export DESIGN_NAME ?= pmap_top
export DESIGN_NICKNAME ?= pmap

PMAP_HOME := $(abspath $(dir $(DESIGN_CONFIG))/..)

# layout is the reduced build, full is the 16,384-context block
PMAP_BUILD ?= layout
PMAP_FILE_LIST ?= $(PMAP_HOME)/rtl/pmap_full.f
ifeq ($(PMAP_BUILD),full)
  export VERILOG_DEFINES = -DPMAP_ASAP7_MACROS
else
  export VERILOG_DEFINES = -DPMAP_LAYOUT -DPMAP_ASAP7_MACROS
endif

# File lists hold one path per line relative to the repository root, plus +incdir+ lines.
# The unit lists also name the bound checkers, which are left out of synthesis.
PMAP_FILE_LIST_LINES := $(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(PMAP_FILE_LIST))
PMAP_ROOTED = $(foreach path,$(1),$(if $(filter /%,$(path)),$(path),$(PMAP_HOME)/$(path)))
export VERILOG_FILES = $(call PMAP_ROOTED,$(filter-out %_checker.sv,$(filter %.sv %.v,$(PMAP_FILE_LIST_LINES))))
export VERILOG_INCLUDE_DIRS = $(call PMAP_ROOTED,$(patsubst +incdir+%,%,$(filter +incdir+%,$(PMAP_FILE_LIST_LINES))))
export SDC_FILE = $(PMAP_HOME)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# register-file macros behind pmap_ram_1r1w
PMAP_REGFILES = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PMAP_REGFILES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PMAP_REGFILES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# The register-file libraries have a single corner, so both corners read the same file.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDER_MAP_FILE :=

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55
export NUM_CORES ?= 3
