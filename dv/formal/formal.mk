BUILD ?= build
SBY ?= sby
FORMAL_JOBS ?= 2

# proof name and sby task, with the depth of each bmc task in its sby file
FORMAL_MESH_RUNS := mesh:tt mesh:link mesh:cut
FORMAL_RUNS := $(FORMAL_MESH_RUNS) guard:bmc guard:prove router:link router:worm router:wait router:bmc

# too slow for make formal, run on its own
FORMAL_COVER_RUNS := mesh:cover

.PHONY: formal formal-mesh formal-cover

formal:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_RUNS)

formal-mesh:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_MESH_RUNS)

formal-cover:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_COVER_RUNS)
