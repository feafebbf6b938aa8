BUILD ?= build

MODEL_CC ?= gcc
MODEL_CFLAGS ?= -std=c11 -O2 -Wall -Wextra
MODEL_LIB := dv/model/ppn_model.c dv/model/ppn_gen.c dv/model/ppn_mode.c dv/model/ppn_sim.c
MODEL_HEADERS := dv/model/ppn_model.h dv/model/ppn_gen.h dv/model/ppn_stim.h
MODEL_CASES := dv/tests/cases

$(BUILD)/model/ppn_model: dv/model/main.c $(MODEL_LIB) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ dv/model/main.c $(MODEL_LIB) -lz

$(BUILD)/model/test_model: dv/model/test_model.c $(MODEL_LIB) $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ dv/model/test_model.c $(MODEL_LIB) -lz

.PHONY: model-test model-cases model-sweep model-transients

model-test: $(BUILD)/model/test_model $(BUILD)/model/ppn_model
	$(BUILD)/model/test_model $(MODEL_CASES)

# regenerates the committed generated cases; test_model fails when they are stale
model-cases: $(BUILD)/model/ppn_model
	$(BUILD)/model/ppn_model gen-dense > $(MODEL_CASES)/dense.txt
	$(BUILD)/model/ppn_model gen-detour > $(MODEL_CASES)/detour12.txt
	$(BUILD)/model/ppn_model gen-agree > $(MODEL_CASES)/agree.txt
	$(BUILD)/model/ppn_model gen-sweep > $(MODEL_CASES)/sweep.txt
	$(BUILD)/model/ppn_model gen-modes > $(MODEL_CASES)/modes.txt
	$(BUILD)/model/ppn_model gen-eight > $(MODEL_CASES)/eight.txt
	$(BUILD)/model/ppn_model gen-replica > $(MODEL_CASES)/replica.txt
	$(BUILD)/model/ppn_model gen-agree late-eval > $(MODEL_CASES)/bad_rule5.txt
	$(BUILD)/model/ppn_model gen-agree shared-route > $(MODEL_CASES)/bad_rule6.txt
	$(BUILD)/model/ppn_model gen-agree eval-after-decision > $(MODEL_CASES)/bad_rule5_eval.txt
	$(BUILD)/model/ppn_model gen-agree missing-decision > $(MODEL_CASES)/bad_rule5_missing.txt
	$(BUILD)/model/ppn_model gen-agree shared-decision > $(MODEL_CASES)/bad_rule6_decision.txt
	$(BUILD)/model/ppn_model gen-windows > $(MODEL_CASES)/bad_windows.txt
	$(BUILD)/model/ppn_model gen-entries 1016 > $(MODEL_CASES)/bad_rule8.txt
	$(BUILD)/model/ppn_model gen-entries 1015 > $(MODEL_CASES)/entries_limit.txt

# the model's prediction of the fault sweep: every kind at every resource, permanent from cycle 2
model-sweep: $(BUILD)/model/ppn_model
	$(BUILD)/model/ppn_model sweep $(MODEL_CASES)/sweep.txt

# one-flit faults of every kind and site on every seventh tick; about four minutes
model-transients: $(BUILD)/model/ppn_model
	$(BUILD)/model/ppn_model transients $(MODEL_CASES)/sweep.txt 7
