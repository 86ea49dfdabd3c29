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

.PHONY: ci ci-rest lint test test-model test-units test-top sweep elab accuracy accuracy-quick accuracy-study mutants mutants-equiv coverage clean

# per-landing checks of the three blocks; synthesis, layout and the long proofs run outside it
# The addressing proof is single-threaded and the longest step, so it runs
# beside the others, which run one after another with every core.
ci:
	$(MAKE) -j3 formal-addr-ci ci-rest polar-ci

ci-rest:
	$(MAKE) -j1 lint test elab coverage formal-sva formal-order-ci mutants ldpc-ci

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
# ONLY="name ..." runs a subset of a test list
ONLY_ARGS      = $(if $(ONLY),--only $(ONLY))
SIM_TEMPLATE   = $(call SIM_RUN,{top},{seed},{files} +VECDIR={folder} +TEST={name})

test: test-model test-units test-top

test-model:
	$(PYTHON) -m pytest -q dv/model

test-units:
	$(PYTHON) dv/run_tests.py --list dv/tests/units.txt --build $(BUILD)/units \
	  --jobs $(JOBS) --sim '$(SIM_TEMPLATE)' $(ONLY_ARGS)

test-top:
	$(PYTHON) dv/run_tests.py --list dv/tests/tests.txt --build $(BUILD)/top \
	  --top tb --files $(SIM_TOP_FILES) --skip halfiter_sweep \
	  --jobs $(JOBS) --sim '$(SIM_TEMPLATE)' --random '$(call SIM_RANDOM,{seed})' $(ONLY_ARGS)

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
# Formal
# =============================================================================

FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY   := TMPDIR=/tmp TERM=xterm sby -f -j $(JOBS)
FORMAL_SVA_F := dv/formal/formal_sva.f
ADDR_TASKS   := d2_k40 d2_k48 d2_k56 d2_k64 free_pdr
ORDER_TASKS  := prove cover

.PHONY: formal formal-ci formal-sva formal-addr formal-addr-ci formal-order formal-order-ci

formal: formal-sva formal-addr formal-order

# the shortest addressing proof and the ordering induction, for the per-landing run
formal-ci: formal-sva formal-addr-ci formal-order-ci

formal-sva:
	mkdir -p $(FORMAL_BUILD)
	$(PYTHON) dv/formal/qpp_pairs.py --check
	$(call SIM_RUN,tb,1,-f $(FORMAL_SVA_F)) > $(FORMAL_BUILD)/sva_sim.log
	verilator --binary --timing --assert -Wall $(LINT_WAIVERS) --top-module tb \
	  -Mdir $(FORMAL_BUILD)/vl -o vtb -f $(FORMAL_SVA_F)
	$(FORMAL_BUILD)/vl/vtb +verilator+seed+1 +verilator+error+limit+100000 > $(FORMAL_BUILD)/sva_vl.log
	$(FORMAL_BUILD)/vl/vtb +verilator+seed+1 +ADDR_EXHAUSTIVE > $(FORMAL_BUILD)/sva_vl_exhaustive.log

formal-addr:
	$(FORMAL_SBY) --prefix $(FORMAL_BUILD)/addr dv/formal/addr.sby $(ADDR_TASKS)

formal-addr-ci:
	$(FORMAL_SBY) --prefix $(FORMAL_BUILD)/addr dv/formal/addr.sby d2_k40

formal-order:
	$(FORMAL_SBY) --prefix $(FORMAL_BUILD)/order dv/formal/order.sby $(ORDER_TASKS)

formal-order-ci:
	$(FORMAL_SBY) --prefix $(FORMAL_BUILD)/order dv/formal/order.sby prove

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
# Gate-level simulation
# =============================================================================

GLS_BUILD    := $(BUILD)/gls
GLS_NETLIST  := $(GLS_BUILD)/dzg_tdec_gates.v
GLS_FILES    := dv/gls/gls.f,$(MACRO_F),$(TB_F)
GLS_TEMPLATE  = $(call GLS_RUN,{top},{seed},{files} $(GLS_NETLIST) +VECDIR={folder} +TEST={name})

.PHONY: gls

# The netlist's top is renamed, so that the shell in dv/gls takes its place
gls: synth-nw8
	rm -rf $(GLS_BUILD) && mkdir -p $(GLS_BUILD)
	sed 's/^module dzg_tdec(/module dzg_tdec_gates(/' $(SYN_BUILD)/nw8/dzg_tdec.v > $(GLS_NETLIST)
	grep -q '^module dzg_tdec_gates(' $(GLS_NETLIST)
	$(PYTHON) dv/run_tests.py --list dv/gls/tests.txt --build $(GLS_BUILD) \
	  --top tb --files $(GLS_FILES) --nw 8 --jobs $(JOBS) --sim '$(GLS_TEMPLATE)'

# LDPC decoder at Z_MAX = 96, likewise
LDPC_GLS_BUILD    := $(BUILD)/ldpc-gls
LDPC_GLS_NETLIST  := $(LDPC_GLS_BUILD)/dzg_ldpc_gates.v
LDPC_GLS_FILES     = dv/ldpc/gls/gls.f,$(MACRO_F),$(LDPC_TB_F)
LDPC_GLS_TEMPLATE  = $(call GLS_RUN,{top},{seed},{files} $(LDPC_GLS_NETLIST) +VECDIR={folder} +TEST={name})

.PHONY: ldpc-gls

ldpc-gls: ldpc-synth-z96
	rm -rf $(LDPC_GLS_BUILD) && mkdir -p $(LDPC_GLS_BUILD)
	sed 's/^module dzg_ldpc(/module dzg_ldpc_gates(/' $(SYN_BUILD)/ldpc-z96/dzg_ldpc.v > $(LDPC_GLS_NETLIST)
	grep -q '^module dzg_ldpc_gates(' $(LDPC_GLS_NETLIST)
	$(PYTHON) dv/run_tests.py --list dv/ldpc/gls/tests.txt --build $(LDPC_GLS_BUILD) \
	  --top tb --files $(LDPC_GLS_FILES) --recipes dv/tests/ldpc_recipes.py --nw 96 \
	  --known $(LDPC_KNOWN) --jobs $(JOBS) --timeout 3600 --sim '$(LDPC_GLS_TEMPLATE)'

# Polar decoder at L_MAX = 4, likewise
POLAR_GLS_BUILD    := $(BUILD)/polar-gls
POLAR_GLS_NETLIST  := $(POLAR_GLS_BUILD)/dzg_polar_gates.v
POLAR_GLS_FILES     = dv/polar/gls/gls.f,$(MACRO_F),$(POLAR_TB_F)
POLAR_GLS_TEMPLATE  = $(call GLS_RUN,{top},{seed},{files} $(POLAR_GLS_NETLIST) +VECDIR={folder} +TEST={name})

.PHONY: polar-gls

polar-gls: polar-synth-l4
	rm -rf $(POLAR_GLS_BUILD) && mkdir -p $(POLAR_GLS_BUILD)
	sed 's/^module dzg_polar(/module dzg_polar_gates(/' $(SYN_BUILD)/polar-l4/dzg_polar.v > $(POLAR_GLS_NETLIST)
	grep -q '^module dzg_polar_gates(' $(POLAR_GLS_NETLIST)
	$(PYTHON) dv/run_tests.py --list dv/polar/gls/tests.txt --build $(POLAR_GLS_BUILD) \
	  --top tb --files $(POLAR_GLS_FILES) --recipes dv/tests/polar_recipes.py --nw 4 \
	  --known $(POLAR_KNOWN) --jobs $(JOBS) --timeout 3600 --sim '$(POLAR_GLS_TEMPLATE)'

# =============================================================================
# Model
# =============================================================================

accuracy:
	$(PYTHON) dv/model/accuracy.py

accuracy-quick:
	$(PYTHON) dv/model/accuracy.py --quick

accuracy-study:
	$(PYTHON) dv/model/accuracy.py --study

# =============================================================================
# LDPC decoder
# =============================================================================

LDPC_RTL_F       := rtl/dzg_ldpc.f
LDPC_RTL_Z96_F   := rtl/dzg_ldpc_z96.f
LDPC_CHECKER_F   := dv/ldpc/checkers/checkers.f
LDPC_TB_F        := dv/ldpc/tb/tb.f
LDPC_TOP_FILES   := $(LDPC_RTL_F),$(MACRO_F),$(LDPC_CHECKER_F),$(LDPC_TB_F)
LDPC_KNOWN       := dv/tests/ldpc_known_issues.txt
LDPC_RUN_ARGS     = --known $(LDPC_KNOWN) --jobs $(JOBS) --sim '$(SIM_TEMPLATE)' $(ONLY_ARGS)

.PHONY: ldpc-ci ldpc-lint ldpc-test ldpc-test-model ldpc-test-units ldpc-test-top \
        ldpc-sweep ldpc-elab ldpc-accuracy ldpc-accuracy-quick ldpc-table ldpc-mutants \
        ldpc-coverage

ldpc-ci: ldpc-lint ldpc-test ldpc-elab ldpc-coverage ldpc-formal-ci ldpc-mutants

ldpc-lint:
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module dzg_ldpc -f $(LDPC_RTL_F) -f $(MACRO_F)
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module dzg_ldpc -f $(LDPC_RTL_Z96_F) -f $(MACRO_F)
	slang --top dzg_ldpc -q -f $(LDPC_RTL_F) -f $(MACRO_F)
	slang --top dzg_ldpc -q -f $(LDPC_RTL_Z96_F) -f $(MACRO_F)

ldpc-test: ldpc-test-model ldpc-test-units ldpc-test-top

# the graph table must match its generator and data file
ldpc-table:
	$(PYTHON) rtl/gen/dzg_ldpc_graph_gen.py --check

ldpc-test-model: ldpc-table
	$(PYTHON) -m pytest -q dv/ldpc/model

ldpc-test-units:
	$(PYTHON) dv/run_tests.py --list dv/tests/ldpc_units.txt --build $(BUILD)/ldpc-units $(LDPC_RUN_ARGS)

ldpc-test-top:
	$(PYTHON) dv/run_tests.py --list dv/tests/ldpc_tests.txt --build $(BUILD)/ldpc-top \
	  --top tb --files $(LDPC_TOP_FILES) --recipes dv/tests/ldpc_recipes.py --nw 384 --skip ldpc_sweep \
	  --random '$(call SIM_RANDOM,{seed},dzg_ldpc)' $(LDPC_RUN_ARGS)

ldpc-sweep:
	$(PYTHON) dv/run_tests.py --list dv/tests/ldpc_tests.txt --build $(BUILD)/ldpc-top \
	  --top tb --files $(LDPC_TOP_FILES) --recipes dv/tests/ldpc_recipes.py --nw 384 --only ldpc_sweep \
	  --known $(LDPC_KNOWN) --jobs 1 --timeout 7200 --sim '$(SIM_TEMPLATE)'

ldpc-elab:
	$(call ELAB_RUN,-f $(LDPC_RTL_F),dzg_ldpc)
	$(call ELAB_RUN,-f $(LDPC_RTL_Z96_F),dzg_ldpc)

ldpc-coverage:
	$(PYTHON) dv/coverage/coverage.py --block ldpc --build $(BUILD)/ldpc-coverage --jobs $(JOBS) --top-make-jobs

# =============================================================================
# LDPC decoder, formal
# =============================================================================

LDPC_FORMAL_BUILD := $(BUILD)/ldpc-formal
LDPC_CTRL_TASKS   := abs_sb_prove abs_count_prove abs_order_prove abs_job_prove abs_edge_prove abs_deep real_ci abs_cover
LDPC_CNU_TASKS    := prove_spec bmc_job job_cover

.PHONY: ldpc-formal ldpc-formal-ci

ldpc-formal:
	$(FORMAL_SBY) --prefix $(LDPC_FORMAL_BUILD)/ctrl dv/ldpc/formal/ctrl.sby $(LDPC_CTRL_TASKS)
	$(FORMAL_SBY) --prefix $(LDPC_FORMAL_BUILD)/cnu dv/ldpc/formal/cnu.sby $(LDPC_CNU_TASKS)

# short bounded runs of both harnesses, and the cnu induction
ldpc-formal-ci:
	$(FORMAL_SBY) --prefix $(LDPC_FORMAL_BUILD)/ctrl dv/ldpc/formal/ctrl.sby abs_ci ci_sb_prove ci_count_prove ci_order_prove ci_job_prove ci_edge_prove
	$(FORMAL_SBY) --prefix $(LDPC_FORMAL_BUILD)/cnu dv/ldpc/formal/cnu.sby bmc_ci prove

ldpc-mutants:
	$(PYTHON) dv/mutants/run.py --block ldpc --sim '$(SIM_TEMPLATE)' --top-files $(LDPC_TOP_FILES) \
	  --build $(BUILD)/ldpc-mutants --jobs $(JOBS) $(MUTANT_ARGS)

ldpc-accuracy:
	$(PYTHON) dv/ldpc/model/accuracy.py

ldpc-accuracy-quick:
	$(PYTHON) dv/ldpc/model/accuracy.py --quick

# =============================================================================
# Polar decoder
# =============================================================================

POLAR_RTL_F      := rtl/dzg_polar.f
POLAR_RTL_L4_F   := rtl/dzg_polar_l4.f
POLAR_CHECKER_F  := dv/polar/checkers/checkers.f
POLAR_TB_F       := dv/polar/tb/tb.f
POLAR_TOP_FILES  := $(POLAR_RTL_F),$(MACRO_F),$(POLAR_CHECKER_F),$(POLAR_TB_F)
POLAR_KNOWN      := dv/tests/polar_known_issues.txt
POLAR_RUN_ARGS    = --known $(POLAR_KNOWN) --jobs $(JOBS) --sim '$(SIM_TEMPLATE)' $(ONLY_ARGS)

.PHONY: polar-ci polar-lint polar-test polar-table polar-test-model polar-test-units \
        polar-test-top polar-elab polar-mutants polar-accuracy polar-accuracy-quick polar-coverage

# one after another, beside the other blocks' checks in make ci
polar-ci:
	$(MAKE) -j1 polar-lint polar-test polar-elab polar-formal-ci polar-coverage polar-mutants

polar-lint:
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module dzg_polar -f $(POLAR_RTL_F) -f $(MACRO_F)
	verilator --lint-only -Wall $(LINT_WAIVERS) --top-module dzg_polar -f $(POLAR_RTL_L4_F) -f $(MACRO_F)
	slang --top dzg_polar -q -f $(POLAR_RTL_F) -f $(MACRO_F)
	slang --top dzg_polar -q -f $(POLAR_RTL_L4_F) -f $(MACRO_F)

polar-test: polar-test-model polar-test-units polar-test-top

# the reliability tables must match their generator and data file
polar-table:
	$(PYTHON) rtl/gen/dzg_polar_table_gen.py --check

polar-test-model: polar-table
	$(PYTHON) -m pytest -q dv/polar/model

polar-test-units:
	$(PYTHON) dv/run_tests.py --list dv/tests/polar_units.txt --build $(BUILD)/polar-units $(POLAR_RUN_ARGS)

polar-test-top:
	$(PYTHON) dv/run_tests.py --list dv/tests/polar_tests.txt --build $(BUILD)/polar-top \
	  --top tb --files $(POLAR_TOP_FILES) --recipes dv/tests/polar_recipes.py --nw 8 \
	  --random '$(call SIM_RANDOM,{seed},dzg_polar)' $(POLAR_RUN_ARGS)

polar-elab:
	$(call ELAB_RUN,-f $(POLAR_RTL_F),dzg_polar)
	$(call ELAB_RUN,-f $(POLAR_RTL_L4_F),dzg_polar)

polar-mutants:
	$(PYTHON) dv/mutants/run.py --block polar --sim '$(SIM_TEMPLATE)' --top-files $(POLAR_TOP_FILES) \
	  --build $(BUILD)/polar-mutants --jobs $(JOBS) $(MUTANT_ARGS)

polar-coverage:
	$(PYTHON) dv/coverage/coverage.py --block polar --build $(BUILD)/polar-coverage --jobs $(JOBS) --top-make-jobs

polar-accuracy:
	$(PYTHON) dv/polar/model/accuracy.py

polar-accuracy-quick:
	$(PYTHON) dv/polar/model/accuracy.py --quick

# =============================================================================
# Polar decoder, formal
# =============================================================================

POLAR_FORMAL_BUILD := $(BUILD)/polar-formal
POLAR_FORMAL_SVA_F := dv/polar/formal/formal_sva.f

.PHONY: polar-formal polar-formal-ci polar-formal-sva

# every proof and the cover, about twenty-five minutes
polar-formal: polar-formal-ci
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/walk dv/polar/formal/walk.sby cover
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/list dv/polar/formal/list.sby l4
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/decode_free dv/polar/formal/decode_free.sby prove

# the harness properties in simulation, the inductions and the bank check, under three minutes
polar-formal-ci: polar-formal-sva
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/packer dv/polar/formal/packer.sby prove pdr
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/ptr dv/polar/formal/ptr.sby l2 l4
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/order dv/polar/formal/order.sby prove prove_l4
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/walk dv/polar/formal/walk.sby prove
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/list dv/polar/formal/list.sby l2
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/bank dv/polar/formal/bank.sby bmc
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/construct dv/polar/formal/construct.sby prove
	$(FORMAL_SBY) --prefix $(POLAR_FORMAL_BUILD)/release dv/polar/formal/release.sby prove

polar-formal-sva: SIM_CACHE = $(POLAR_FORMAL_BUILD)/sim-cache
polar-formal-sva:
	mkdir -p $(POLAR_FORMAL_BUILD)
	$(call SIM_RUN,tb,1,-f $(POLAR_FORMAL_SVA_F)) > $(POLAR_FORMAL_BUILD)/sva_sim.log
	grep -q '^PASS' $(POLAR_FORMAL_BUILD)/sva_sim.log

clean:
	rm -rf $(BUILD)
