# =============================================================================
# dzg_polar_config.mk : polar L_MAX = 4 layout settings, ASAP7 two corners
# =============================================================================

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = dzg_polar
export DESIGN_NICKNAME = dzg_polar_l4

# ---------------------------------------------------------------------------
# Netlist and constraints
# ---------------------------------------------------------------------------

# The synthesized netlist is handed in by the caller
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)../build/syn/polar-l4/dzg_polar.v
export VERILOG_FILES       ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(SYN_DIR)dzg_polar.sdc

# The units stay modules through the layout, so the routed netlist can be
# proved unit by unit
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1

# ---------------------------------------------------------------------------
# Macros
# ---------------------------------------------------------------------------

# Traceback buffers
MACRO_NAMES = fakeram7_256x32

export ADDITIONAL_LEFS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# ---------------------------------------------------------------------------
# Corners
# ---------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---------------------------------------------------------------------------
# Floorplan and placement
# ---------------------------------------------------------------------------

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ---------------------------------------------------------------------------
# Run
# ---------------------------------------------------------------------------

export NUM_CORES ?= 4
