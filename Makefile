# =============================================================================
# Makefile : lint, test, elaboration and model runs
# =============================================================================

BUILD        ?= build
JOBS         ?= $(shell nproc)
PYTHON       ?= python3

RTL_F        := rtl/dzg_tdec.f
RTL_NW8_F    := rtl/dzg_tdec_nw8.f
MACRO_F      := dv/macros/macros.f
MACRO_MODELS := $(shell cat $(MACRO_F))
CHECKER_F    := dv/checkers/checkers.f
TB_F         := dv/tb/tb.f

.DEFAULT_GOAL := ci

include tools/tools.mk
include tools/synth.mk

.PHONY: ci lint test test-model test-units test-top sweep elab accuracy accuracy-quick mutants mutants-equiv coverage clean

ci: lint test elab

# =============================================================================
# Lint
# =============================================================================

# UNUSEDPARAM: package constants serve several builds and testbenches
LINT_WAIVERS := -Wno-UNUSEDPARAM

lint:
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module dzg_tdec -f $(RTL_F) -f $(MACRO_F)
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module dzg_tdec -f $(RTL_NW8_F) -f $(MACRO_F)
	slang --top dzg_tdec -q -f $(RTL_F) -f $(MACRO_F)
	slang --top dzg_tdec -q -f $(RTL_NW8_F) -f $(MACRO_F)

# =============================================================================
# Tests
# =============================================================================

SIM_TOP_FILES := $(RTL_F),$(MACRO_F),$(CHECKER_F),$(TB_F)
SIM_TEMPLATE   = $(call SIM_RUN,{top},{seed},{files} +VECDIR={folder} +TEST={name})

test: test-model test-units test-top

test-model:
	$(PYTHON) -m pytest -q dv/model

test-units:
	$(PYTHON) dv/run_tests.py --list dv/tests/units.txt --build $(BUILD)/units \
	  --jobs $(JOBS) --sim '$(SIM_TEMPLATE)'

test-top:
	$(PYTHON) dv/run_tests.py --list dv/tests/tests.txt --build $(BUILD)/top \
	  --top tb --files $(SIM_TOP_FILES) --skip halfiter_sweep \
	  --jobs $(JOBS) --sim '$(SIM_TEMPLATE)' --random '$(call SIM_RANDOM,{seed})'

sweep:
	$(PYTHON) dv/run_tests.py --list dv/tests/tests.txt --build $(BUILD)/top \
	  --top tb --files $(SIM_TOP_FILES) --only halfiter_sweep \
	  --jobs 1 --timeout 7200 --sim '$(SIM_TEMPLATE)'

# =============================================================================
# Coverage
# =============================================================================

coverage:
	$(PYTHON) dv/coverage/coverage.py --build $(BUILD)/coverage --jobs $(JOBS)

# =============================================================================
# Mutants
# =============================================================================

MUTANT_ARGS ?=

mutants:
	$(PYTHON) dv/mutants/run.py --sim '$(SIM_TEMPLATE)' --top-files $(SIM_TOP_FILES) \
	  --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_ARGS)

mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --all

# =============================================================================
# Elaboration
# =============================================================================

elab:
	$(call ELAB_RUN,-f $(RTL_F))
	$(call ELAB_RUN,-f $(RTL_NW8_F))

# =============================================================================
# Model
# =============================================================================

accuracy:
	$(PYTHON) dv/model/accuracy.py

accuracy-quick:
	$(PYTHON) dv/model/accuracy.py --quick

clean:
	rm -rf $(BUILD)
