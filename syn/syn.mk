.PHONY: synth synth-macros

# ASAP7 synthesis of ppn_top in the OpenROAD flow, then OpenSTA at the slow corner
synth:
	@bash syn/synth.sh $(BUILD)/syn

# the RAM wrappers' macro branches in simulation, against their behavioural models
synth-macros:
	@JOBS=$(JOBS) bash syn/macro_check/run.sh $(BUILD)/syn_macros

.PHONY: pnr pnr-summary netlist-check
UNIT ?=
PNR_TARGET ?= finish

# one unit through the OpenROAD flow for ASAP7; PNR_TARGET=synth stops after Yosys
pnr:
	@test -n "$(UNIT)" || { echo "FAIL pnr: name the unit, make pnr UNIT=ppn_router"; exit 1; }
	@bash syn/pnr.sh $(UNIT) $(BUILD)/pnr $(PNR_TARGET)

# the layout units: ppn_ni, ppn_diag and ppn_regs are too large to lay out whole and are laid
# out at their submodules, and the clock-crossing FIFOs of ppn_ni through the wrappers in syn/afifo
PNR_UNITS ?= ppn_router ppn_sched ppn_guard ppn_time ppn_mon ppn_agree_agent ppn_pwr \
	ppn_recover ppn_agree_mgr $(PNR_SUBUNITS)
PNR_SUBUNITS ?= ppn_ni_axi ppn_ni_txbuf ppn_ni_rxbuf ppn_ni_beq ppn_ni_exec ppn_ni_inject ppn_ni_eject \
	ppn_afifo_wbeat ppn_afifo_rcmd ppn_afifo_b ppn_afifo_r \
	ppn_diag_intake ppn_diag_queue ppn_diag_charge ppn_diag_counters ppn_diag_eval \
	ppn_regs_mgr ppn_regs_counters ppn_regs_fault_log ppn_regs_commit ppn_regs_scrub ppn_regs_route_check
# one line per unit from the reports of earlier make pnr runs
pnr-summary:
	@python3 syn/pnr_summary.py --work $(BUILD)/pnr $(PNR_UNITS)

# the netlist of make synth, checked with UNIT=ppn_top
NETLIST_TOP ?= $(BUILD)/syn/results/asap7/ppn_top/base/1_2_yosys.v

# reset check in Icarus of each unit's netlist from make pnr, the layout's where it exists
netlist-check:
	@test -n "$$FLOW_HOME" || { echo "FAIL netlist-check: FLOW_HOME is not set"; exit 1; }
	@python3 syn/netlist_check/check.py --work $(BUILD)/pnr --out $(BUILD)/netlist_check \
		--flow $$FLOW_HOME --netlist ppn_top=$(NETLIST_TOP) $(if $(UNIT),$(UNIT),$(PNR_UNITS))

.PHONY: unit-same
TREE ?=

# whether each unit elaborates to the same logic at commit TREE as here
unit-same:
	@test -n "$(TREE)" || { echo "FAIL unit-same: name the commit, make unit-same TREE=<commit> UNIT=<units>"; exit 1; }
	@bash syn/unit_same.sh $(BUILD)/unit_same $(TREE) $(if $(UNIT),$(UNIT),$(PNR_UNITS))

.PHONY: netlist-test
NETLIST_TEST ?= cold_start
# units whose make pnr synthesis netlist replaces the RTL in tile 0, or everywhere for a
# manager unit; NETLIST_CHOICES adds unit=netlist[:module][@Param=value,...] choices
# ppn_ni, ppn_diag and ppn_regs come from their layout units, and ppn_mon stays RTL, as do
# the FIFO wrappers, which are not modules of the RTL; NETLIST_UNITS="ppn_tile ppn_diag ppn_regs"
# takes tile 0 and the manager's two large units whole
NETLIST_UNITS ?= $(filter-out ppn_mon ppn_afifo_%,$(PNR_UNITS))
NETLIST_CHOICES ?=

# one top-level test with units from synthesis netlists and the rest from RTL
netlist-test:
	@JOBS=$(JOBS) SEED=$(SEED) bash syn/netlist_sim/run.sh $(BUILD)/netlist_test $(NETLIST_TEST) \
		$(foreach unit,$(NETLIST_UNITS),$(unit)=$(BUILD)/pnr/results/asap7/$(unit)/base/1_2_yosys.v) \
		$(NETLIST_CHOICES)
