# OpenROAD flow configuration of one unit for layout, read with DESIGN_CONFIG and UNIT
PPN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

UNIT ?= ppn_router

# the unit's file list is the one that holds its source, so a submodule can be laid out too
UNIT_LIST := $(firstword $(shell grep -l '/$(UNIT).sv$$' $(filter-out %/ppn_top.f %/ppn_common.f,$(wildcard $(PPN_ROOT)/rtl/ppn_*.f))))

# A clock-crossing FIFO of ppn_ni takes its payload as a type parameter, so each instance
# is laid out through a wrapper in syn/afifo that fixes the type and depth.
UNIT_WRAPPER := $(wildcard $(PPN_ROOT)/syn/afifo/$(UNIT).sv)
ifneq ($(UNIT_WRAPPER),)
  UNIT_LIST := $(PPN_ROOT)/rtl/ppn_ni.f
endif

# a tile is synthesized whole for the netlist test, from the block's file list
ifneq ($(filter rtl/top/$(UNIT).sv,$(shell cat $(PPN_ROOT)/rtl/ppn_top.f)),)
  UNIT_LIST := $(PPN_ROOT)/rtl/ppn_top.f
endif

ifeq ($(UNIT_LIST),)
  ifeq ($(filter rtl/common/$(UNIT).sv,$(shell cat $(PPN_ROOT)/rtl/ppn_common.f)),)
    $(error no file list holds the source of $(UNIT))
  endif
endif

export PLATFORM         = asap7
export DESIGN_NAME      = $(UNIT)
export DESIGN_NICKNAME  = $(UNIT)

export VERILOG_FILES = $(addprefix $(PPN_ROOT)/,$(shell cat $(PPN_ROOT)/rtl/ppn_common.f $(UNIT_LIST))) \
                       $(UNIT_WRAPPER) $(PPN_ROOT)/syn/asap7_macros.sv
export VERILOG_DEFINES = -D PPN_ASAP7_MACROS
export SDC_FILE        = $(PPN_ROOT)/syn/constraints.sdc

# ppn_top gives the register block a 5-bit records port (ppn_diag_pkg::RecordCountW for
# 12 records), and the unit netlist must have the block's ports to stand in for it
VERILOG_TOP_PARAMS_ppn_regs     = RecordsW 5
VERILOG_TOP_PARAMS_ppn_regs_mgr = RecordsW 5
# the ejector of a manager attachment collects reports and is the larger of the two
VERILOG_TOP_PARAMS_ppn_ni_eject = CollectReports 1
ifneq ($(VERILOG_TOP_PARAMS_$(UNIT)),)
  export VERILOG_TOP_PARAMS = $(VERILOG_TOP_PARAMS_$(UNIT))
endif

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

# Floorplan. Most units have far more port bits than their cell area can line, so
# those get a square die with about 0.4 um of edge per port bit, which leaves the
# router room to reach the pins. The schedule and guard RAMs are 166.6 um tall and
# the TX buffer RAM is 42 um tall, so those units get a die that fits them on end.
# Every other unit is sized from its cell area.
DIE_SIDE_ppn_time        = 56
DIE_SIDE_ppn_agree_agent = 124
DIE_SIDE_ppn_agree_mgr   = 130
DIE_SIDE_ppn_recover     = 96
DIE_SIDE_ppn_mon         = 142
DIE_SIDE_ppn_ni_axi      = 42
DIE_SIDE_ppn_ni_exec     = 96
DIE_SIDE_ppn_ni_inject   = 154
DIE_SIDE_ppn_regs_mgr    = 104
DIE_SIDE_ppn_regs_scrub  = 24
DIE_SIZE_ppn_guard       = 90 200
DIE_SIZE_ppn_sched       = 110 200
DIE_SIZE_ppn_ni_txbuf    = 44 54

# Detailed routing memory grows with the die, and the rule above gave the widest
# units dies of 156 to 332 um (ppn_regs_commit reached 14.6 GB in its first
# iteration). Those units put their pins on two layers per edge with about 0.2 um
# of edge per port bit, so each layer keeps the pin density of the rule above.
# The supply pins of the grid are on M6, and the pin placer keeps clear of them.
# ppn_ni_eject needs 80 um for its cell area. ppn_regs_commit routed only on a
# 110 um die, about 0.14 um of edge per port bit, because on 158 um its detailed
# router took more memory than the machine had beside other work.
WIDE_PORT_UNITS = ppn_ni_eject ppn_regs_commit ppn_diag_intake ppn_diag_eval
DIE_SIDE_ppn_ni_eject    = 80
DIE_SIDE_ppn_regs_commit = 110
DIE_SIDE_ppn_diag_intake = 110
DIE_SIDE_ppn_diag_eval   = 166
ifneq ($(filter $(UNIT),$(WIDE_PORT_UNITS)),)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif

ifneq ($(DIE_SIDE_$(UNIT)),)
  DIE_SIZE_$(UNIT) = $(DIE_SIDE_$(UNIT)) $(DIE_SIDE_$(UNIT))
endif
ifneq ($(DIE_SIZE_$(UNIT)),)
  export DIE_AREA  = 0 0 $(DIE_SIZE_$(UNIT))
  export CORE_AREA = 2 2 $(shell echo $$(($(word 1,$(DIE_SIZE_$(UNIT))) - 2)) $$(($(word 2,$(DIE_SIZE_$(UNIT))) - 2)))
else
  export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.60

# Hold repair after clock-tree synthesis and global routing works on estimated wires,
# and the routed parasitics at BC take up to about 20 ps more from a short path
# (ppn_guard, ppn_ni_axi). Repair therefore aims 20 ps above zero, while the final
# check stays at zero.
export HOLD_SLACK_MARGIN = 20

# Every data and address pin of the TX buffer RAM needs hold buffers for the macro's
# 50 ps hold time, and with the margin the repair in ppn_ni_txbuf reaches the
# resizer's buffer limit, which stops the flow. That unit repairs to zero instead.
ifeq ($(UNIT),ppn_ni_txbuf)
  export HOLD_SLACK_MARGIN = 0
endif

# hold repair on the routed design, then the changed nets routed again
export POST_DETAIL_ROUTE_TCL = $(PPN_ROOT)/syn/pnr_route_hold.tcl

# slack per corner and the unrouted net count, for syn/pnr_summary.py
export POST_FINAL_REPORT_TCL = $(PPN_ROOT)/syn/pnr_final.tcl
