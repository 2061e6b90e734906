# =============================================================================
# config.mk : layout flow settings for nas_lsu on ASAP7
# =============================================================================

SYN_DIR                  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export DESIGN_NAME        = nas_lsu
export DESIGN_NICKNAME    = nas_lsu
export PLATFORM           = asap7

# The netlist comes from synthesis; the Makefile names it
export SDC_FILE           = $(SYN_DIR)/nas_lsu.sdc

# -----------------------------------------------------------------------------
# Corners and macros
# -----------------------------------------------------------------------------
RAM_MACRO                 = fakeram7_2048x39

export CORNER             = WC
export CORNERS            = WC BC

export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/$(RAM_MACRO).lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/$(RAM_MACRO).lib
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The RAM macros have abstract views only, so the final GDS leaves them empty.
export GDS_ALLOW_EMPTY    = fake.*

# -----------------------------------------------------------------------------
# Floorplan and power grid
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = 50
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export MACRO_PLACE_HALO   = 2 2
export PDN_TCL            = $(SYN_DIR)/pdn.tcl

# -----------------------------------------------------------------------------
# Placement and timing repair
# -----------------------------------------------------------------------------
export PLACE_DENSITY      = 0.60

# Small margins absorb the change from estimated to extracted wires.
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN  = 5

# The synchronized reset has no buffer tree until the buffering after global
# placement, so its asynchronous pins are left out of timing before the clock
# tree. Both settings are carried from stage to stage in the written SDC.
export PRE_FLOORPLAN_TCL  = $(SYN_DIR)/data_pins_only.tcl
export PRE_CTS_TCL        = $(SYN_DIR)/reset_pins_timed.tcl

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff_report.tcl
