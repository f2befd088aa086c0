# Rafaela-OFDM build and test

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
VL_BUILD_JOBS ?= 4
VL_OPT ?= -O2

UNITS := control ingress symbol_timing fft buffers seqgen chest pdcch equalizer pss_search ssb_detect tracking
RTL_INC := -Irtl/include
TOP_F := rtl/rfl_top.f

# Cache compiled objects when ccache is installed, so that the Verilator
# runtime and the unchanged files of the mutant copies are compiled once
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export OBJCACHE CCACHE_DIR

VL_SIM_FLAGS := --timing --assert --x-assign unique --x-initial unique \
	-Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-fatal $(RTL_INC) -Idv/checkers
VL_TEST_FLAGS := --binary $(VL_SIM_FLAGS) \
	--build-jobs $(VL_BUILD_JOBS) -MAKEFLAGS "OPT_FAST=$(VL_OPT) OPT_GLOBAL=$(VL_OPT)"

# The test command CI runs. Lint and elab run beside the tests and their
# logs are printed when everything has finished. CI runs the mutant rows
# after the check with `make mutants`.
check:
	@mkdir -p $(BUILD)
	@echo "check: lint and elab started in the background, logs in $(BUILD)"
	@BUILD=$(BUILD) scripts/lint.sh > $(BUILD)/lint.log 2>&1 & lint_pid=$$!; \
	BUILD=$(BUILD) scripts/elab.sh > $(BUILD)/elab.log 2>&1 & elab_pid=$$!; \
	BUILD=$(BUILD) scripts/test_all.sh; test_rc=$$?; \
	wait $$lint_pid; lint_rc=$$?; \
	wait $$elab_pid; elab_rc=$$?; \
	cat $(BUILD)/lint.log $(BUILD)/elab.log; \
	echo "check: lint exit $$lint_rc, elab exit $$elab_rc, tests exit $$test_rc"; \
	[ $$lint_rc = 0 ] && [ $$elab_rc = 0 ] && [ $$test_rc = 0 ]

.PHONY: all check lint test elab synth pnr formal coverage mutants test-unit test-top cellsearch-study clean $(addprefix test-,$(UNITS))

all: check

# Unit testbench build, one binary per unit. A unit's test program compiles
# to coroutines of up to 160,000 lines of C++, which gcc takes minutes to
# optimize for a small part of the run time. The files that hold only such
# coroutines (over 1 MB, with no evaluation function of the scheduler or the
# design) are therefore compiled at VL_TB_OPT, against the plain header
# because the precompiled one is tied to VL_OPT.
VL_TB_OPT ?= -O0
UNIT_MAKE = $(MAKE) --no-print-directory -C $(@D) -f Vtb_$(1).mk -j $(VL_BUILD_JOBS) OPT_GLOBAL=$(VL_OPT)
TB_OBJS = find $(@D) -maxdepth 1 -name '*.cpp' ! -name '*Slow*' -size +1000k \
	-exec grep -l -E '^VlCoroutine \w+___eval_initial__' {} + | \
	xargs -r grep -L -E '^\w+ \w+___(eval_(act|nba|ico|sample)|(act|nba|ico)_(sequent|comb)__)' | \
	xargs -r -n1 basename | sed 's/cpp$$/o/'
define unit_build
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM_FLAGS) --main --exe --top-module tb_$(1) -f $(2) -f dv/unit/$(1)/tb.f \
		-Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
	tb_objs=$$($(TB_OBJS)); \
	if [[ -n $$tb_objs ]]; then \
		{ $(UNIT_MAKE) OPT_FAST=$(VL_OPT) Vtb_$(1)__pch.h.fast.gch && \
		$(UNIT_MAKE) OPT_FAST=$(VL_TB_OPT) VK_PCH_I_FAST="-include Vtb_$(1)__pch.h" $$tb_objs; } $(TOP_LOG); \
	fi
	$(UNIT_MAKE) OPT_FAST=$(VL_OPT) Vtb $(TOP_LOG)
endef

# The PDCCH estimator lives in the chest's folder
$(BUILD)/unit_pdcch/Vtb: FORCE
	$(call unit_build,pdcch,rtl/chest/rfl_chest_pdcch.f)

$(BUILD)/unit_%/Vtb: FORCE
	$(call unit_build,$*,rtl/$*/rfl_$*.f)

$(addprefix test-,$(UNITS)): test-%: $(BUILD)/unit_%/Vtb
	scripts/run_tests.sh $(BUILD)/unit_$*/Vtb dv/unit/$*/tests.txt $(BUILD)/unit_$*

test-unit: $(addprefix test-,$(UNITS))

# Top-level environment. The model is compiled with instrumentation, run on
# the short lines of dv/tb/train.txt and compiled again with the branch
# profile they leave, which takes about a fifth off every top-level line for
# the cost of the extra compile. Both compiles also optimize across files at
# link time, which costs little more than the compiles it replaces.
TOP_OPT = $(VL_OPT) -flto=$(VL_BUILD_JOBS)
TOP_MAKE = $(MAKE) --no-print-directory -C $(@D) -f Vtb_top.mk -j $(VL_BUILD_JOBS) OPT_GLOBAL="$(TOP_OPT)"
TOP_LOG = >> $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
PGO_GEN := -fprofile-generate
PGO_USE := -fprofile-use -fprofile-partial-training -Wno-missing-profile

$(BUILD)/top/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) $(subst --binary,--main --exe,$(VL_TEST_FLAGS)) --top-module tb_top \
		-f $(TOP_F) -f dv/tb/tb.f -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
	rm -f $(@D)/*.o $(@D)/*.gch $(@D)/*.gcda
	$(TOP_MAKE) OPT_FAST="$(TOP_OPT) $(PGO_GEN)" USER_LDFLAGS="$(TOP_OPT) $(PGO_GEN)" Vtb $(TOP_LOG)
	RUN_JOBS=2 scripts/run_tests.sh $@ dv/tb/train.txt $(@D)/train > $(@D)/train.log 2>&1 || (cat $(@D)/train.log; exit 1)
	rm -f $(@D)/*.o $(@D)/*.gch
	$(TOP_MAKE) OPT_FAST="$(TOP_OPT) $(PGO_USE)" USER_LDFLAGS="$(TOP_OPT)" Vtb $(TOP_LOG)

test-top: $(BUILD)/top/Vtb
	scripts/run_tests.sh $(BUILD)/top/Vtb dv/tb/tests.txt $(BUILD)/top

test:
	BUILD=$(BUILD) scripts/test_all.sh

# Coverage builds: line, toggle and user coverage with the covergroups on
VL_COV_FLAGS := --coverage-line --coverage-toggle --coverage-user +define+RFL_COVERAGE

$(BUILD)/cov/unit_pdcch/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_COV_FLAGS) --top-module tb_pdcch -f rtl/chest/rfl_chest_pdcch.f \
		-f dv/unit/pdcch/tb.f -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(BUILD)/cov/unit_%/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_COV_FLAGS) --top-module tb_$* -f rtl/$*/rfl_$*.f -f dv/unit/$*/tb.f \
		-Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

$(BUILD)/cov/top/Vtb: FORCE
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_TEST_FLAGS) $(VL_COV_FLAGS) --top-module tb_top -f $(TOP_F) -f dv/tb/tb.f \
		-Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# Line, branch and toggle coverage per unit and the functional bins, outside CI
coverage:
	BUILD=$(BUILD) UNITS="$(UNITS)" scripts/coverage.sh

lint:
	scripts/lint.sh

elab:
	BUILD=$(BUILD) scripts/elab.sh

synth:
	BUILD=$(BUILD) scripts/synth.sh

# Layout of one unit, for example make pnr UNIT=chest
pnr:
	BUILD=$(BUILD) UNIT=$(UNIT) scripts/pnr.sh

mutants:
	BUILD=$(BUILD) python3 scripts/mutants.py run

# Proofs of the job FIFO, the contexts and the RE buffer slots, outside CI
formal:
	BUILD=$(BUILD) scripts/formal.sh

# Floating-point study of the SSB timing estimators over the cell-search
# captures, with noise and without
CS_STUDY := $(BUILD)/cellsearch_study
cellsearch-study:
	@mkdir -p $(CS_STUDY)/noise $(CS_STUDY)/clean
	$(VERILATOR) --binary --timing -Wno-lint -Wno-style -Idv/model dv/model/rfl_model_pkg.sv \
		dv/model/cellsearch_export.sv --top-module cellsearch_export --build-jobs $(VL_BUILD_JOBS) \
		-Mdir $(CS_STUDY) > $(CS_STUDY)/build.log 2>&1 || (tail -20 $(CS_STUDY)/build.log; exit 1)
	$(CS_STUDY)/Vcellsearch_export +outdir=$(CS_STUDY)/noise
	$(CS_STUDY)/Vcellsearch_export +outdir=$(CS_STUDY)/clean +SNR=60
	python3 dv/py/cellsearch_timing.py $(CS_STUDY)/noise/cellsearch_grids.txt
	python3 dv/py/cellsearch_timing.py $(CS_STUDY)/clean/cellsearch_grids.txt

clean:
	rm -rf $(BUILD)

FORCE:
