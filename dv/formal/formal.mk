BUILD ?= build
SBY ?= sby
FORMAL_JOBS ?= 2

# proof name and sby task, longest first, with the depth of each bmc and cover task in its sby file
FORMAL_MESH_RUNS := mesh:tt mesh:cover mesh:link mesh:cut
FORMAL_HOLD_RUNS := hold:prove hold:pair
FORMAL_RUNS := $(FORMAL_MESH_RUNS) guard:bmc guard:prove router:link router:worm router:wait router:bmc \
	$(FORMAL_HOLD_RUNS) afifo:safe afifo:open afifo:cover

.PHONY: formal formal-mesh formal-hold formal-afifo-drain

formal:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_RUNS)

formal-mesh:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_MESH_RUNS)

formal-hold:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_HOLD_RUNS)

# the FIFO drain proof runs far longer than the others and is kept out of make formal
formal-afifo-drain:
	@SBY=$(SBY) bash dv/formal/run.sh $(BUILD)/formal 1 afifo:drain
