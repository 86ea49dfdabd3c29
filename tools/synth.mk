# =============================================================================
# synth.mk : synthesis, layout and equivalence command lines
# =============================================================================

SYN_BUILD      ?= $(BUILD)/syn
SYN_THREADS    ?= $(JOBS)
SYN_SDC        := syn/dzg_tdec_synth.sdc
SYN_SCRIPT     := tools/synth.tcl
SYN_CHECK      := tools/check_synth.py

SYNTH_BIN      := gatesyn
LAYOUT_BIN     := laypnr
EQUIV_BIN      := eqcheck

# ---------------------------------------------------------------------------
# Libraries: ASAP7 RVT slow corner, then the macros
# ---------------------------------------------------------------------------

ASAP7_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS  := $(addprefix $(ASAP7_LIB_DIR)/, \
                  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACROS     := fakeram7_64x25 fakeram7_256x32 fakeram7_64x256 \
                  fakeregfile_32x46 fakeregfile_64x64
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ---------------------------------------------------------------------------
# Synthesis
# ---------------------------------------------------------------------------

# Units that the 8-worker netlist keeps apart, one equivalence job each
SYN_UNITS      := dzg_reset_sync dzg_regs dzg_ingress dzg_llrbuf \
                  dzg_iterctl dzg_qpp dzg_tail dzg_extmem dzg_xbar \
                  dzg_nii_store dzg_siso dzg_crc_loop dzg_hb_delay dzg_egress

# one run: build folder, file list, kept modules, then top, SDC and block of
# the checker (the turbo decoder's when empty)
SYN_RUN = rm -rf $(1) && mkdir -p $(1) && \
          SYN_TOP=$(or $(4),dzg_tdec) /usr/bin/time -f 'wall %e s, peak %M KiB' \
          $(SYNTH_BIN) $(SYN_SCRIPT) $(abspath $(1)) $(2) $(or $(5),$(SYN_SDC)) $(SYN_THREADS) \
            '$(SYN_DONT_USE)' '$(3)' $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
            > $(1)/synth.log 2>&1; \
          status=$$?; tail -n 3 $(1)/synth.log; test $$status -eq 0 && \
          $(PYTHON) $(SYN_CHECK) --block $(or $(6),tdec) $(1)/synth.log \
            $(if $(3),$(1)/$(or $(4),dzg_tdec)_flat.v,$(1)/$(or $(4),dzg_tdec).v)

.PHONY: synth synth-nw32 synth-nw8

# every block at full size
synth: synth-nw32 ldpc-synth polar-synth

synth-nw32:
	$(call SYN_RUN,$(SYN_BUILD)/nw32,$(RTL_F))

synth-nw8:
	$(call SYN_RUN,$(SYN_BUILD)/nw8,$(RTL_NW8_F),$(SYN_UNITS))

# LDPC decoder at Z_MAX = 384 and at the layout size of 96
LDPC_SYN_SDC   := syn/dzg_ldpc_synth.sdc

# Units that the Z_MAX = 96 netlist keeps apart, one equivalence job each
LDPC_SYN_UNITS := dzg_reset_sync dzg_ldpc_regs dzg_ldpc_ingress dzg_ldpc_appmem \
                  dzg_ldpc_graph dzg_ldpc_ctrl dzg_ldpc_shift dzg_ldpc_cnu \
                  dzg_ldpc_egress

.PHONY: ldpc-synth ldpc-synth-z96

ldpc-synth:
	$(call SYN_RUN,$(SYN_BUILD)/ldpc-z384,$(LDPC_RTL_F),,dzg_ldpc,$(LDPC_SYN_SDC),ldpc)

ldpc-synth-z96:
	$(call SYN_RUN,$(SYN_BUILD)/ldpc-z96,$(LDPC_RTL_Z96_F),$(LDPC_SYN_UNITS),dzg_ldpc,$(LDPC_SYN_SDC),ldpc)

# Polar decoder at full size, and its pe and list units alone
POLAR_SYN_SDC      := syn/dzg_polar_synth.sdc
POLAR_UNIT_SYN_SDC := syn/dzg_polar_unit_synth.sdc

# a unit's own file list: the package, then the unit's files
POLAR_UNIT_LIST = mkdir -p $(SYN_BUILD) && \
                  { echo rtl/dzg_polar_pkg.sv; ls $(2); } > $(SYN_BUILD)/polar-$(1).f

# Units that the L_MAX = 4 netlist keeps apart, one equivalence job each
POLAR_SYN_UNITS    := dzg_reset_sync dzg_polar_regs dzg_polar_ingress dzg_polar_chmem \
                      dzg_polar_construct dzg_polar_sched dzg_polar_pe dzg_polar_psum \
                      dzg_polar_list dzg_polar_egress

.PHONY: polar-synth polar-synth-l4 polar-synth-pe polar-synth-list

polar-synth:
	$(call SYN_RUN,$(SYN_BUILD)/polar,$(POLAR_RTL_F),,dzg_polar,$(POLAR_SYN_SDC),polar)

polar-synth-l4:
	$(call SYN_RUN,$(SYN_BUILD)/polar-l4,$(POLAR_RTL_L4_F),$(POLAR_SYN_UNITS),dzg_polar,$(POLAR_SYN_SDC),polar)

polar-synth-pe:
	$(call POLAR_UNIT_LIST,pe,rtl/dzg_polar_pe*.sv)
	$(call SYN_RUN,$(SYN_BUILD)/polar-pe,$(SYN_BUILD)/polar-pe.f,,dzg_polar_pe,$(POLAR_UNIT_SYN_SDC),polar_unit)

polar-synth-list:
	$(call POLAR_UNIT_LIST,list,rtl/dzg_polar_list*.sv)
	$(call SYN_RUN,$(SYN_BUILD)/polar-list,$(SYN_BUILD)/polar-list.f,,dzg_polar_list,$(POLAR_UNIT_SYN_SDC),polar_unit)

# ---------------------------------------------------------------------------
# Layout: turbo NW = 8, LDPC Z_MAX = 96 and polar L_MAX = 4 through the
# OpenROAD flow, both corners
# ---------------------------------------------------------------------------

# Every block at its layout size: the layout, its routed timing and checks,
# the equivalence of the routed netlist and the gate-level test
.PHONY: pnr
pnr: equiv gls ldpc-equiv ldpc-gls polar-equiv polar-gls

PNR_HOME       ?= $(abspath $(SYN_BUILD)/pnr)
PNR_NETLIST     = $(abspath $(SYN_BUILD)/nw8/dzg_tdec.v)
PNR_CONFIG      = syn/config.mk
PNR_SDC         = syn/dzg_tdec.sdc
PNR_NICKNAME    = dzg_tdec_nw8
PNR_TARGET      = route
PNR_CORES      ?= $(JOBS)
PNR_RESULTS     = $(PNR_HOME)/results/asap7/$(PNR_NICKNAME)/base
PNR_WC_LIBS     = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
PNR_BC_LIBS     = $(subst _SS_,_FF_,$(SYN_CELL_LIBS)) $(SYN_MACRO_LIBS)
PNR_INPUTS      = $(PNR_NETLIST) $(abspath $(PNR_CONFIG) $(PNR_SDC) tools/pnr_hooks.tcl)

# LDPC decoder, laid out by the same recipes under its own settings
LDPC_PNR_HOME    ?= $(abspath $(SYN_BUILD)/ldpc-pnr)
LDPC_PNR_NETLIST  = $(abspath $(SYN_BUILD)/ldpc-z96/dzg_ldpc.v)
LDPC_PNR_ROUTED   = $(LDPC_PNR_HOME)/dzg_ldpc_routed.v

ldpc-pnr ldpc-pnr-timing: PNR_HOME     = $(LDPC_PNR_HOME)
ldpc-pnr ldpc-pnr-timing: PNR_NETLIST  = $(LDPC_PNR_NETLIST)
ldpc-pnr ldpc-pnr-timing: PNR_CONFIG   = syn/dzg_ldpc_config.mk
ldpc-pnr ldpc-pnr-timing: PNR_SDC      = syn/dzg_ldpc.sdc
ldpc-pnr ldpc-pnr-timing: PNR_NICKNAME = dzg_ldpc_z96
ldpc-pnr ldpc-pnr-timing: PNR_ROUTED   = $(LDPC_PNR_ROUTED)

# Polar decoder at L_MAX = 4, likewise
POLAR_PNR_HOME    ?= $(abspath $(SYN_BUILD)/polar-pnr)
POLAR_PNR_NETLIST  = $(abspath $(SYN_BUILD)/polar-l4/dzg_polar.v)
POLAR_PNR_ROUTED   = $(POLAR_PNR_HOME)/dzg_polar_routed.v

polar-pnr polar-pnr-timing: PNR_HOME     = $(POLAR_PNR_HOME)
polar-pnr polar-pnr-timing: PNR_NETLIST  = $(POLAR_PNR_NETLIST)
polar-pnr polar-pnr-timing: PNR_CONFIG   = syn/dzg_polar_config.mk
polar-pnr polar-pnr-timing: PNR_SDC      = syn/dzg_polar.sdc
polar-pnr polar-pnr-timing: PNR_NICKNAME = dzg_polar_l4
polar-pnr polar-pnr-timing: PNR_ROUTED   = $(POLAR_PNR_ROUTED)

# Settings of tools/pnr_hooks.tcl, ahead of every step that can change cells
PNR_HOOK_STEPS  = FLOORPLAN MACRO_PLACE TAPCELL PDN GLOBAL_PLACE_SKIP_IO \
                  IO_PLACEMENT GLOBAL_PLACE RESIZE DETAIL_PLACE \
                  REPAIR_TIMING_POST_PLACE CTS GLOBAL_ROUTE DETAIL_ROUTE FILLCELL
PNR_HOOKS       = $(foreach step,$(PNR_HOOK_STEPS),PRE_$(step)_TCL=$(abspath tools/pnr_hooks.tcl))

.PHONY: pnr-nw8 pnr-timing ldpc-pnr ldpc-pnr-timing polar-pnr polar-pnr-timing

pnr-nw8: synth-nw8
ldpc-pnr: ldpc-synth-z96
polar-pnr: polar-synth-l4
pnr-timing: pnr-nw8
ldpc-pnr-timing: ldpc-pnr
polar-pnr-timing: polar-pnr

# The flow's netlist copy is kept (-o), or each call would start again from
# the floorplan. New inputs clear the run, because -o would hide them.
pnr-nw8 ldpc-pnr polar-pnr:
	@command -v $(LAYOUT_BIN) > /dev/null || { echo "FAIL: $(LAYOUT_BIN) not found"; exit 1; }
	@test -f $(PNR_NETLIST) || { echo "FAIL: no netlist $(PNR_NETLIST)"; exit 1; }
	mkdir -p $(PNR_HOME)
	sha256sum $(PNR_INPUTS) > $(PNR_HOME)/inputs.new
	cmp -s $(PNR_HOME)/inputs.new $(PNR_HOME)/inputs.sha256 || \
	  rm -rf $(PNR_HOME)/inputs.sha256 $(PNR_HOME)/results $(PNR_HOME)/logs \
	    $(PNR_HOME)/reports $(PNR_HOME)/objects
	cd $(PNR_HOME) || exit 1; keep=""; \
	  if [ -f $(PNR_RESULTS)/1_2_yosys.v ]; then \
	    keep="-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc"; \
	  fi; \
	  /usr/bin/time -f 'wall %e s, peak %M KiB' \
	  $(MAKE) -f $(FLOW_HOME)/Makefile $$keep $(PNR_HOOKS) \
	  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(PNR_HOME) \
	  OPENROAD_EXE=$$(command -v $(LAYOUT_BIN)) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  NUM_CORES=$(PNR_CORES) \
	  $(PNR_TARGET) > $(PNR_HOME)/pnr.log 2>&1 || \
	  { tail -n 40 $(PNR_HOME)/pnr.log; echo "FAIL: layout stopped, see $(PNR_HOME)/pnr.log"; exit 1; }
	mv $(PNR_HOME)/inputs.new $(PNR_HOME)/inputs.sha256
	tail -n 1 $(PNR_HOME)/pnr.log

PNR_ROUTED      = $(PNR_HOME)/dzg_tdec_routed.v

# Timing at both corners from extracted wires, DRC, opens and the routed netlist
pnr-timing ldpc-pnr-timing polar-pnr-timing:
	@test -f $(PNR_RESULTS)/5_route.odb || { echo "FAIL: no routed layout"; exit 1; }
	@sha256sum $(PNR_INPUTS) | cmp -s - $(PNR_HOME)/inputs.sha256 || \
	  { echo "FAIL: the layout is older than its netlist or settings"; exit 1; }
	rm -f $(PNR_HOME)/timing.log $(PNR_HOME)/timing.sdc $(PNR_ROUTED)
	cd $(PNR_HOME) && \
	  RESULTS_DIR=$(PNR_RESULTS) PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  WC_LIB_FILES="$(PNR_WC_LIBS)" BC_LIB_FILES="$(PNR_BC_LIBS)" NETLIST_OUT=$(PNR_ROUTED) \
	  SDC_OUT=$(PNR_HOME)/timing.sdc \
	  /usr/bin/time -f 'wall %e s, peak %M KiB' \
	  $(LAYOUT_BIN) -exit $(abspath tools/pnr_timing.tcl) > $(PNR_HOME)/timing.log 2>&1 || \
	  { tail -n 20 $(PNR_HOME)/timing.log; echo "FAIL: timing run stopped"; exit 1; }
	$(PYTHON) tools/check_pnr.py $(PNR_HOME)/timing.log --stage-logs $(PNR_HOME)/logs/asap7/$(PNR_NICKNAME)/base \
	  --sdc $(PNR_HOME)/timing.sdc

# ---------------------------------------------------------------------------
# Equivalence: one job per unit and parameter set, and one for the top's glue
# ---------------------------------------------------------------------------

EQ_BUILD      ?= $(abspath $(SYN_BUILD)/equiv)
EQ_WALL       ?= 1800
EQ_JOBS       ?= 4
EQ_THREADS    ?= 2
EQ_ARGS        =

# one run: netlist, build folder, file list, units, top, then any further
# options of the script
EQ_RUN = $(PYTHON) tools/equiv.py --netlist $(1) --build $(2) \
           --file-list $(3) --lib $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
           --units $(4) --top $(5) --budget $(EQ_WALL) --jobs $(EQ_JOBS) \
           --threads $(EQ_THREADS) $(6) $(EQ_ARGS)

.PHONY: equiv equiv-synth ldpc-equiv ldpc-equiv-synth polar-equiv polar-equiv-synth

equiv: pnr-timing
ldpc-equiv: ldpc-pnr-timing
polar-equiv: polar-pnr-timing
equiv-synth: synth-nw8
ldpc-equiv-synth: ldpc-synth-z96
polar-equiv-synth: polar-synth-l4

# the routed netlist that make pnr-timing writes
equiv:
	$(call EQ_RUN,$(PNR_ROUTED),$(EQ_BUILD)/routed,$(RTL_NW8_F),$(SYN_UNITS),dzg_tdec)

equiv-synth:
	$(call EQ_RUN,$(abspath $(SYN_BUILD)/nw8/dzg_tdec.v),$(EQ_BUILD)/synth,$(RTL_NW8_F),$(SYN_UNITS),dzg_tdec)

# LDPC decoder at Z_MAX = 96, routed by make ldpc-pnr-timing
ldpc-equiv:
	$(call EQ_RUN,$(LDPC_PNR_ROUTED),$(EQ_BUILD)/ldpc-routed,$(LDPC_RTL_Z96_F),$(LDPC_SYN_UNITS),dzg_ldpc)

ldpc-equiv-synth:
	$(call EQ_RUN,$(abspath $(SYN_BUILD)/ldpc-z96/dzg_ldpc.v),$(EQ_BUILD)/ldpc-synth,$(LDPC_RTL_Z96_F),$(LDPC_SYN_UNITS),dzg_ldpc)

# Polar decoder at L_MAX = 4, routed by make polar-pnr-timing. The penalty
# sums of pe stay open in a job of their own, so pe is proved within a job
# of the whole block that the synthesis stages guide.
POLAR_EQ_WHOLE = --whole-stages $(SYN_BUILD)/polar-l4/stages --whole-only dzg_polar_pe

polar-equiv:
	$(call EQ_RUN,$(POLAR_PNR_ROUTED),$(EQ_BUILD)/polar-routed,$(POLAR_RTL_L4_F),$(POLAR_SYN_UNITS),dzg_polar,$(POLAR_EQ_WHOLE))

polar-equiv-synth:
	$(call EQ_RUN,$(abspath $(SYN_BUILD)/polar-l4/dzg_polar.v),$(EQ_BUILD)/polar-synth,$(POLAR_RTL_L4_F),$(POLAR_SYN_UNITS),dzg_polar,$(POLAR_EQ_WHOLE))
