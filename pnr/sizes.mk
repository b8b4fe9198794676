# ============================================================================
# sizes.mk : parameters of the laid-out top
# ============================================================================
# The layout takes the full-size top. These are the defaults of nb_lsu,
# stated so that the testbench and the checks build at the same sizes.

PNR_LQ_DEPTH     := 96
PNR_SQ_DEPTH     := 64
PNR_SB_ENTRIES   := 8
PNR_SSIT_ENTRIES := 2048
PNR_LFST_ENTRIES := 64
PNR_EPOCH_W      := 8

PNR_PARAMETERS   := LQ_DEPTH=$(PNR_LQ_DEPTH) SQ_DEPTH=$(PNR_SQ_DEPTH)              \
                    SB_ENTRIES=$(PNR_SB_ENTRIES) SSIT_ENTRIES=$(PNR_SSIT_ENTRIES) \
                    LFST_ENTRIES=$(PNR_LFST_ENTRIES) EPOCH_W=$(PNR_EPOCH_W)
