BUILD ?= build
SBY ?= sby
FORMAL_JOBS ?= 2

# proof name and sby task, with the depth of each bmc task in its sby file
FORMAL_RUNS := guard:bmc guard:prove router:link router:worm router:wait router:bmc

# mesh proofs, kept out of make formal and CI until each is decided within the time budget
FORMAL_MESH_RUNS := mesh:link mesh:tt mesh:cut

.PHONY: formal formal-mesh

formal:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_RUNS)

formal-mesh:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_MESH_RUNS)
