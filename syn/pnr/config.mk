# ============================================================================
# config.mk : layout settings shared by every unit
# ============================================================================
# Every unit is laid out from this file and the block's one SDC, named by
# the make target in PNR_TOP, PNR_NETLIST and PNR_SDC.

export PLATFORM            = asap7
export DESIGN_NAME         = $(PNR_TOP)
export DESIGN_NICKNAME     = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION    = 50
export PLACE_DENSITY       = 0.60

# ----------------------------------------------------------------------------
# Corners: slow for setup, fast for hold
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES)

export GDS_ALLOW_EMPTY     = fake.*
