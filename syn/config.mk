# OpenROAD flow configuration of ppn_top for ASAP7, read with DESIGN_CONFIG
PPN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM    = asap7
export DESIGN_NAME = ppn_top

export VERILOG_FILES = $(addprefix $(PPN_ROOT)/,$(shell cat $(PPN_ROOT)/rtl/ppn_common.f $(PPN_ROOT)/rtl/ppn_top.f)) \
                       $(PPN_ROOT)/syn/asap7_macros.sv
export VERILOG_DEFINES = -D PPN_ASAP7_MACROS
export SDC_FILE        = $(PPN_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# read_slang gives every instance its own module; identical ones are merged before
# synthesis, and modules are kept so that each distinct one is mapped once
export SYNTH_CANONICALIZE_TCL = $(PPN_ROOT)/syn/dedupe.tcl
export SYNTH_HIERARCHICAL     = 1

# slow corner, RVT
export CORNER       = WC
export ASAP7_USE_VT = RVT

MACROS := fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
