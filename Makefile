SHELL := /bin/bash
SEED ?= 1
TEST ?=
BUILD ?= build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

export SEED BUILD

# compiler cache for Verilator's C++, kept in the build folder so that it works with an empty HOME
# and so that the mutant copies reuse every object their fault leaves unchanged
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(shell command -v ccache > /dev/null && echo ccache)
endif
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
# Verilator writes its headers just before compiling them and uses precompiled headers, and
# without these exceptions ccache would skip the cache for both
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_SLOPPINESS

COMMON_F := rtl/ppn_common.f
# unit tests compile without optimization, because Verilator inlines every testbench task at each
# call site and gcc at -O1 spent more time on that C++ than the unoptimized runs add
UNIT_OPT ?= -O0
VFLAGS_SIM := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	-CFLAGS $(UNIT_OPT) -LDFLAGS -lz

# shipped builds: unit tops with their file lists, and the whole block
LINT_TOPS := ppn_router:rtl/ppn_router.f ppn_ni:rtl/ppn_ni.f ppn_sched:rtl/ppn_sched.f \
	ppn_guard:rtl/ppn_guard.f ppn_time:rtl/ppn_time.f ppn_regs:rtl/ppn_regs.f \
	ppn_pwr:rtl/ppn_pwr.f ppn_top:rtl/ppn_top.f \
	ppn_agree_agent:rtl/ppn_agree.f ppn_agree_mgr:rtl/ppn_agree.f \
	ppn_mon:rtl/ppn_mon.f \
	ppn_diag:rtl/ppn_diag.f ppn_recover:rtl/ppn_recover.f

# unit test name -> extra RTL list
UNIT_RTL_router := rtl/ppn_router.f
UNIT_RTL_ni := rtl/ppn_ni.f
UNIT_RTL_sched := rtl/ppn_sched.f
UNIT_RTL_agree := rtl/ppn_agree.f
UNIT_RTL_guard := rtl/ppn_guard.f
UNIT_RTL_time := rtl/ppn_time.f
UNIT_RTL_regs := rtl/ppn_regs.f
UNIT_RTL_pwr := rtl/ppn_pwr.f
UNIT_RTL_mon := rtl/ppn_mon.f
UNIT_RTL_mon_dense := rtl/ppn_mon.f
UNIT_RTL_diag := rtl/ppn_diag.f
UNIT_RTL_recover := rtl/ppn_recover.f

.PHONY: all lint elab test mutants model clean

all: lint elab test

-include dv/model/model.mk
-include dv/tb/tb.mk
-include dv/murphi/model.mk
-include dv/formal/formal.mk
-include syn/syn.mk

lint:
	@bash dv/scripts/lint.sh $(LINT_TOPS)

elab:
	@bash dv/scripts/elab.sh $(LINT_TOPS)

# one unit test binary: make unit-build-<name>; COVERAGE (tb.mk) instruments it
unit-build-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS_SIM) $(TB_COV) --top-module tb_$* -f $(COMMON_F) \
		$(if $(UNIT_RTL_$*),-f $(UNIT_RTL_$*)) -f dv/unit/$*/tb.f \
		$(wildcard dv/unit/$*/*.c) -Mdir $(BUILD)/unit/$* -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
		|| (tail -40 $(BUILD)/unit/$*/build.log; exit 1)

test:
	@bash dv/scripts/run_tests.sh $(TEST)

mutants:
	@bash dv/mutants/run.sh

# merges the data files of make test, applies dv/coverage/exclusions.tsv and checks the figures
.PHONY: coverage
coverage:
	@python3 dv/coverage/check.py --build $(BUILD)

clean:
	rm -rf $(BUILD)
