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
SYN_MACROS     := fakeram7_64x25 fakeram7_256x32 \
                  fakeregfile_32x46 fakeregfile_64x64
SYN_MACRO_LIBS := $(foreach m,$(SYN_MACROS),$(ASAP7_LIB_DIR)/$(m).lib)
SYN_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ---------------------------------------------------------------------------
# Synthesis
# ---------------------------------------------------------------------------

# one run: build folder, file list
SYN_RUN = mkdir -p $(1) && \
          /usr/bin/time -f 'wall %e s, peak %M KiB' \
          $(SYNTH_BIN) $(SYN_SCRIPT) $(abspath $(1)) $(2) $(SYN_SDC) $(SYN_THREADS) \
            '$(SYN_DONT_USE)' $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) \
            > $(1)/synth.log 2>&1; \
          status=$$?; tail -n 3 $(1)/synth.log; test $$status -eq 0 && \
          $(PYTHON) $(SYN_CHECK) $(1)/synth.log $(1)/dzg_tdec.v

.PHONY: synth synth-nw8

synth:
	$(call SYN_RUN,$(SYN_BUILD)/nw32,$(RTL_F))

synth-nw8:
	$(call SYN_RUN,$(SYN_BUILD)/nw8,$(RTL_NW8_F))

# ---------------------------------------------------------------------------
# Layout: NW = 8 through the OpenROAD flow, routed at both corners
# ---------------------------------------------------------------------------

PNR_HOME       ?= $(abspath $(SYN_BUILD)/pnr)
PNR_NETLIST    ?= $(abspath $(SYN_BUILD)/nw8/dzg_tdec.v)
PNR_TARGET     ?= route
PNR_CORES      ?= 4
PNR_RESULTS     = $(PNR_HOME)/results/asap7/dzg_tdec_nw8/base
PNR_WC_LIBS     = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
PNR_BC_LIBS     = $(subst _SS_,_FF_,$(SYN_CELL_LIBS)) $(SYN_MACRO_LIBS)

# The netlist copy is kept, or each call would start again from the floorplan
PNR_KEEP        = $(if $(wildcard $(PNR_RESULTS)/1_2_yosys.v), \
                  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc)

.PHONY: pnr pnr-timing

pnr:
	mkdir -p $(PNR_HOME)
	cd $(PNR_HOME) && /usr/bin/time -f 'wall %e s, peak %M KiB' \
	  $(MAKE) -f $(FLOW_HOME)/Makefile $(PNR_KEEP) \
	  DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(PNR_HOME) \
	  OPENROAD_EXE=$(shell command -v $(LAYOUT_BIN)) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
	  NUM_CORES=$(PNR_CORES) \
	  $(PNR_TARGET) > $(PNR_HOME)/pnr.log 2>&1

# Timing of the routed design at both corners, from extracted wires
pnr-timing:
	cd $(PNR_HOME) && \
	  RESULTS_DIR=$(PNR_RESULTS) PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  WC_LIB_FILES="$(PNR_WC_LIBS)" BC_LIB_FILES="$(PNR_BC_LIBS)" \
	  /usr/bin/time -f 'wall %e s, peak %M KiB' \
	  $(LAYOUT_BIN) -exit $(abspath tools/pnr_timing.tcl) > $(PNR_HOME)/timing.log 2>&1

# ---------------------------------------------------------------------------
# Equivalence of a synthesized netlist against the RTL
# ---------------------------------------------------------------------------

# The checker refuses inputs in its own folder, so they sit one level below
empty        :=
space        := $(empty) $(empty)
comma        := ,

EQ_LIBS       = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
EQ_LIB_LIST   = $(subst $(space),$(comma) ,$(foreach l,$(EQ_LIBS),'$(l)'))
EQ_WALL      ?= 3000

# one check: build folder of the netlist, file list
EQ_RUN = rm -rf $(1)/eq && mkdir -p $(1)/eq/in && \
         $(SYNTH_BIN) ref --top dzg_tdec $(addprefix --lib ,$(EQ_LIBS)) \
           -o $(1)/eq/in/ref.v --findings $(1)/eq/in/findings.txt -f $(2) > $(1)/eq/ref.log 2>&1 && \
         cp $(1)/dzg_tdec.v $(1)/eq/in/net.v && cp -r $(1)/stages $(1)/eq/in/stages && \
         printf '%s\n' \
           "input_paths:" \
           "  - ['in/ref.v', 'in/ref.v.boxes']" \
           "  - ['in/net.v', 'in/ref.v.boxes']" \
           "verilog_design1_top: 'dzg_tdec'" \
           "verilog_design2_top: 'dzg_tdec'" \
           "liberty_files: [$(EQ_LIB_LIST)]" \
           "mode: replace" \
           "golden_x: dont_care" \
           "coarse_cells: true" \
           "clock: ['aclk']" \
           "hints: ['in/stages']" \
           "threads: $(SYN_THREADS)" \
           "budget_wall_s: $(EQ_WALL)" \
           "report_json: 'report.json'" \
           "log_file: 'eq.log'" > $(1)/eq/job.yaml && \
         cd $(1)/eq && $(EQUIV_BIN) --config job.yaml

.PHONY: equiv equiv-nw8

equiv:
	$(call EQ_RUN,$(abspath $(SYN_BUILD)/nw32),$(RTL_F))

equiv-nw8:
	$(call EQ_RUN,$(abspath $(SYN_BUILD)/nw8),$(RTL_NW8_F))
