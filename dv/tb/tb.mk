TB_DIR := $(BUILD)/tb
TB_MODEL_C := $(filter-out dv/model/main.c dv/model/test_model.c,$(wildcard dv/model/*.c))

# line, branch and cover-point instrumentation, switched on by make test (dv/scripts/run_tests.sh)
COVERAGE ?= 0
VFLAGS_COV := --coverage-line --coverage-user dv/coverage/coverage.vlt
VFLAGS_COV_TOP := --coverage-line --coverage-user dv/coverage/coverage_top.vlt
TB_COV := $(if $(filter 1,$(COVERAGE)),$(VFLAGS_COV))
TB_COV_TOP := $(if $(filter 1,$(COVERAGE)),$(VFLAGS_COV_TOP))

.PHONY: tb-build tb-run

tb-build:
	@mkdir -p $(TB_DIR)
	$(VERILATOR) --binary --timing --assert --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
		--timescale 1ps/1ps --top-module tb_top -j $(JOBS) $(TB_COV_TOP) \
		-f rtl/ppn_common.f -f rtl/ppn_top.f -f dv/tb/tb.f \
		$(TB_MODEL_C) dv/tb/tb_files.c -CFLAGS -O1 -LDFLAGS -lz \
		-Mdir $(TB_DIR) -o Vtb_top > $(TB_DIR)/build.log 2>&1 \
		|| (tail -40 $(TB_DIR)/build.log; exit 1)

tb-run:
	$(TB_DIR)/Vtb_top +TEST=$(TEST) +SEED=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(TB_ARGS)
