# OpenROAD flow configuration of one unit for layout, read with DESIGN_CONFIG and UNIT
PPN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

UNIT ?= ppn_router

# the unit's file list is the one that holds its source, so a submodule can be laid out too
UNIT_SOURCE := $(firstword $(shell find $(PPN_ROOT)/rtl -name '$(UNIT).sv'))
UNIT_LIST   := $(firstword $(shell grep -l '/$(UNIT).sv$$' $(filter-out %/ppn_top.f %/ppn_common.f,$(wildcard $(PPN_ROOT)/rtl/ppn_*.f))))
ifeq ($(UNIT_LIST),)
  ifeq ($(filter rtl/common/$(UNIT).sv,$(shell cat $(PPN_ROOT)/rtl/ppn_common.f)),)
    $(error no file list holds the source of $(UNIT))
  endif
endif

export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)

export VERILOG_FILES = $(addprefix $(PPN_ROOT)/,$(shell cat $(PPN_ROOT)/rtl/ppn_common.f $(UNIT_LIST))) \
                       $(PPN_ROOT)/syn/asap7_macros.sv
export VERILOG_DEFINES = -D PPN_ASAP7_MACROS
export SDC_FILE        = $(PPN_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# synthesis maps to the slow corner, and every later step times both corners
export CORNER       = WC
export CORNERS      = WC BC
export ASAP7_USE_VT = RVT
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

MACROS := fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60

# slack per corner and the unrouted net count, for syn/pnr_summary.py
export POST_FINAL_REPORT_TCL = $(PPN_ROOT)/syn/pnr_final.tcl
