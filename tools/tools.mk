# =============================================================================
# tools.mk : simulator and synthesis command lines
# =============================================================================

# ---------------------------------------------------------------------------
# Simulation
# ---------------------------------------------------------------------------

SIM_BIN       := poppy
SIM_CACHE     ?= $(BUILD)/sim-cache

# one testbench run: file lists, top, then seed and plusargs
SIM_RUN        = $(SIM_BIN) sim --timescale 1ps/1ps --cache $(SIM_CACHE) --top $(1) --seed $(2) $(3)

# random initial state of the design under test: seed, then the top (dzg_tdec when empty)
SIM_RANDOM     = --two-state=random:$(1) --two-state-module $(or $(2),dzg_tdec)

# ---------------------------------------------------------------------------
# Elaboration checks
# ---------------------------------------------------------------------------

ELAB_BIN      := gatesyn
# file list options, then the top (dzg_tdec when empty)
ELAB_RUN       = $(ELAB_BIN) lint --top $(or $(2),dzg_tdec) --rules chip --no-latches --portable \
                 $(foreach m,$(MACRO_MODELS),--ours $(m)) $(1)

# ---------------------------------------------------------------------------
# Gate-level simulation
# ---------------------------------------------------------------------------

GLS_CELL_DIR  ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS      = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v)

# one netlist run: top, seed, then file lists, netlist and plusargs
# Timing is off, so every flop of the cell models starts at X. The cells come
# last because their `timescale 1ns/10ps would carry over to later files.
GLS_RUN        = $(call SIM_RUN,$(1),$(2),$(3) -nospecify $(addprefix -v ,$(GLS_CELLS)))
