# ============================================================================
# sizes.mk : parameters of the top at the layout's sizes
# ============================================================================

PNR_LQ_DEPTH     := 4
PNR_SQ_DEPTH     := 4
PNR_SB_ENTRIES   := 2
PNR_SSIT_ENTRIES := 64
PNR_LFST_ENTRIES := 8
PNR_EPOCH_W      := 4

PNR_PARAMETERS   := LQ_DEPTH=$(PNR_LQ_DEPTH) SQ_DEPTH=$(PNR_SQ_DEPTH)              \
                    SB_ENTRIES=$(PNR_SB_ENTRIES) SSIT_ENTRIES=$(PNR_SSIT_ENTRIES) \
                    LFST_ENTRIES=$(PNR_LFST_ENTRIES) EPOCH_W=$(PNR_EPOCH_W)
