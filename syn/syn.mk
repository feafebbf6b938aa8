.PHONY: synth synth-macros

# ASAP7 synthesis of ppn_top in the OpenROAD flow, then OpenSTA at the slow corner
synth:
	@bash syn/synth.sh $(BUILD)/syn

# the RAM wrappers' macro branches in simulation, against their behavioural models
synth-macros:
	@JOBS=$(JOBS) bash syn/macro_check/run.sh $(BUILD)/syn_macros
