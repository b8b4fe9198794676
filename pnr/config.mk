# ============================================================================
# config.mk : layout of the load-store unit
# ============================================================================
# Read by the stock flow through DESIGN_CONFIG. SYNTH_NETLIST_FILES and
# WORK_HOME are given by the make pnr target.

PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM                  = asap7
export DESIGN_NAME               = nb_lsu
export DESIGN_NICKNAME           = nb_lsu

export VERILOG_FILES             = $(SYNTH_NETLIST_FILES)
export SDC_FILE                  = $(PNR_CONFIG_DIR)nb_lsu.sdc

# ----------------------------------------------------------------------------
# Corners: slow for setup, fast for hold
# ----------------------------------------------------------------------------
export CORNER                    = WC
export CORNERS                   = WC BC
export WC_LIB_FILES              = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES              = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# RAM macro
# ----------------------------------------------------------------------------
# The RAM wrapper maps arrays above 4,096 bits to this macro. At the reduced
# sizes every array stays in flops, and the views are read all the same so
# that the config holds for any sizes.
export ADDITIONAL_LEFS           = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS           = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO          = 2 2
export GDS_ALLOW_EMPTY           = fake.*

# The macro's signal pins lie on M4 along one edge, in line with its own M4
# power stripes. Placed by the macro placer, one macro left M4 violations
# against the power straps at that edge after routing. The script places
# both at the west edge of the core with their pins facing east, the pins on
# the M4 tracks and the pin edge 1.8 um short of the next M5 strap pair. The
# wider row halo keeps the power vias of the rows clear of the pin escape.
export MACRO_PLACEMENT_TCL       = $(PNR_CONFIG_DIR)place_macros.tcl
export MACRO_ROWS_HALO_X         = 4.32

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION          = 45
export CORE_ASPECT_RATIO         = 1
export CORE_MARGIN               = 2
export PLACE_DENSITY             = 0.60

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
export TNS_END_PERCENT           = 100
export SETUP_SLACK_MARGIN        = 0

# Detailed routing took up to 33 ps of hold slack off the hold buffer chains
# of the outputs at the reduced size, and up to 79 ps at full size, when the
# port delays counted from a virtual clock at the WC tree latency.
export HOLD_SLACK_MARGIN         = 50

# ----------------------------------------------------------------------------
# Clock tree
# ----------------------------------------------------------------------------
# The port delays count from the clock's arrival at one register, which
# stands for every register only if all see nearly the same latency. Without
# a limit the full-size tree came to 272 ps of skew and hold could not be
# met. The limit is handed to the router by tools/pnr.mk.
export PNR_CLOCK_SKEW_LIMIT      = 60

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset is timed again once placement has buffered it
export PRE_RESIZE_TCL                   = $(PNR_CONFIG_DIR)time_reset.tcl
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(PNR_CONFIG_DIR)time_reset.tcl
export PRE_CTS_TCL                      = $(PNR_CONFIG_DIR)time_reset.tcl
