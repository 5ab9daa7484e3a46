# ============================================================================
# config.mk
# OpenROAD flow settings for one offing-gbdt unit
# ============================================================================

OFG_TOP    ?= ofg_trg
OFG_ROOT   ?= $(realpath $(dir $(DESIGN_CONFIG))/../..)
OFG_PARAMS ?=

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = $(OFG_TOP)
export DESIGN_NICKNAME = $(OFG_TOP)

export VERILOG_FILES        = $(shell $(OFG_ROOT)/syn/file_list.sh $(OFG_TOP))
export VERILOG_INCLUDE_DIRS = $(OFG_ROOT)/rtl/include
export VERILOG_DEFINES      = -DOFG_SYN_MACROS
export VERILOG_TOP_PARAMS   = $(OFG_PARAMS)
export SDC_FILE             = $(OFG_ROOT)/syn/pnr/constraints.sdc
export OFG_PORT_BUDGETS     = $(OFG_ROOT)/syn/pnr/port_budgets.tcl

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# An empty adder map keeps adders out of full-adder cell chains, which ripple
# and are too slow for 2.56 ns.
export ADDER_MAP_FILE =

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------
OFG_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 \
             fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach m,$(OFG_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(OFG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# fakeram macros have no GDS
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO ?= 2 2

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired with a 20 ps margin so that the shifts of detailed routing
# leave the fast corner at or above zero. The routed clock wires to the macros
# can take more than 10 ps from paths that end at a macro input.
export HOLD_SLACK_MARGIN = 20
