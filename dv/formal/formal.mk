BUILD ?= build
SBY ?= sby

# proof name and sby task
FORMAL_RUNS := guard:bmc guard:prove mesh:bmc mesh:prove

.PHONY: formal

formal:
	@mkdir -p $(BUILD)/formal
	@status=0; \
	for run in $(FORMAL_RUNS); do \
		name=$${run%%:*}; task=$${run##*:}; dir=$(BUILD)/formal/$${name}_$$task; \
		if $(SBY) -f dv/formal/$$name.sby $$task -d $$dir > $$dir.log 2>&1; then \
			echo "PASS formal $$name $$task"; \
		else \
			echo "FAIL formal $$name $$task ($$(grep -ho 'DONE ([A-Z]*' $$dir.log | tail -1 | cut -c7-))"; \
			status=1; \
		fi; \
	done; \
	exit $$status
