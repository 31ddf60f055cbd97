# ============================================================================
# config.mk : layout settings for the release build
# ============================================================================
# The release build (NCH = 1, MAX_FFT_LOG2 = 13) is laid out unit by unit,
# because the whole block is well past 40,000 cells. UNIT picks the unit,
# and every unit shares this file and the one SDC.

export PLATFORM           = asap7
export UNIT              ?= ctl
export DESIGN_NAME        = bol_$(UNIT)
export DESIGN_NICKNAME    = bol_$(UNIT)

export SDC_FILE           = $(DESIGN_DIR)/bol_demod.sdc

# ============================================================================
# Corners
# ============================================================================
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# RAM macros
# ============================================================================
export ADDITIONAL_LEFS    = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                            $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS    = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                            $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# ============================================================================
# Floorplan and placement
# ============================================================================
# The 2048 x 39 macro is 167 um tall, so a small unit that holds one gets a
# lower utilization, which makes its core tall enough
CORE_UTILIZATION_cell     = 12
export CORE_UTILIZATION  ?= $(or $(CORE_UTILIZATION_$(UNIT)),45)
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# Units carry wide control vectors, so pins take every track
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks

# ============================================================================
# Hooks
# ============================================================================
# Reset nets are timed once placement has buffered them
export PRE_CTS_TCL        = $(DESIGN_DIR)/time_resets.tcl
