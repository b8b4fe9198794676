# ============================================================================
# sizes.mk : parameters of the top at the layout's sizes
# ============================================================================
# PNR_SIZE picks the reduced block (default) or the full-size block.

PNR_SIZE          ?= reduced

# ----------------------------------------------------------------------------
# Reduced size
# ----------------------------------------------------------------------------
ifeq ($(PNR_SIZE),reduced)
PNR_LQ_DEPTH      := 4
PNR_SQ_DEPTH      := 4
PNR_SB_ENTRIES    := 2
PNR_SSIT_ENTRIES  := 64
PNR_LFST_ENTRIES  := 8
PNR_EPOCH_W       := 4

PNR_PARAMETERS    := LQ_DEPTH=$(PNR_LQ_DEPTH) SQ_DEPTH=$(PNR_SQ_DEPTH)              \
                     SB_ENTRIES=$(PNR_SB_ENTRIES) SSIT_ENTRIES=$(PNR_SSIT_ENTRIES) \
                     LFST_ENTRIES=$(PNR_LFST_ENTRIES) EPOCH_W=$(PNR_EPOCH_W)

# Tree of make pnr: 322 ps to 326 ps at the clock tree step
PNR_CLOCK_LATENCY := 324
PNR_OUT_NAME      := pnr

# ----------------------------------------------------------------------------
# Full size: every parameter at its default
# ----------------------------------------------------------------------------
else ifeq ($(PNR_SIZE),full)
PNR_LQ_DEPTH      := 96
PNR_SQ_DEPTH      := 64
PNR_SB_ENTRIES    := 8
PNR_SSIT_ENTRIES  := 2048
PNR_LFST_ENTRIES  := 64
PNR_EPOCH_W       := 8

PNR_PARAMETERS    :=

# Tree of make pnr PNR_SIZE=full: 548 ps to 558 ps at the clock tree step
PNR_CLOCK_LATENCY := 552
PNR_OUT_NAME      := pnr_full

else
$(error PNR_SIZE must be reduced or full, not '$(PNR_SIZE)')
endif

# Expected insertion delay of the tree at WC, in ps, the ideal latency of clk
# in the SDC until the tree is built
export PNR_CLOCK_LATENCY
