BUILD ?= build
SBY ?= sby
FORMAL_JOBS ?= 2

# proof name and sby task, with the depth of each bmc task in its sby file; the mesh proof
# takes longest and goes first
FORMAL_RUNS := mesh:link guard:bmc guard:prove router:link router:worm router:wait router:bmc

# mesh proofs whose induction has not finished, kept out of make formal and CI
FORMAL_OPEN_RUNS := mesh:tt mesh:cut

.PHONY: formal formal-mesh

formal:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_RUNS)

formal-mesh:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_OPEN_RUNS)
