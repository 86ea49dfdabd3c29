# =============================================================================
# dzg_ldpc_config.mk : LDPC Z_MAX = 96 layout settings, ASAP7 two corners
# =============================================================================

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = dzg_ldpc
export DESIGN_NICKNAME = dzg_ldpc_z96

# ---------------------------------------------------------------------------
# Netlist and constraints
# ---------------------------------------------------------------------------

# The synthesized netlist is handed in by the caller
export SYNTH_NETLIST_FILES ?= $(SYN_DIR)../build/syn/ldpc-z96/dzg_ldpc.v
export VERILOG_FILES       ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(SYN_DIR)dzg_ldpc.sdc

# The units stay modules through the layout, so the routed netlist can be
# proved unit by unit
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1

# ---------------------------------------------------------------------------
# Macros
# ---------------------------------------------------------------------------

# APP banks, V2C FIFO and hard bits in the register files, C2V records in
# the SRAMs
MACRO_NAMES = fakeram7_64x256 \
              fakeregfile_64x64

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

export CORE_UTILIZATION  = 55
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ---------------------------------------------------------------------------
# Run
# ---------------------------------------------------------------------------

export NUM_CORES ?= 4
