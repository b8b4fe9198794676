# ============================================================================
# synth.mk : synthesis command, slow-corner libraries and barred cells
# ============================================================================

# ----------------------------------------------------------------------------
# ASAP7 slow corner (SS, 0.63 V, 100 C), RVT cells and the macros in use
# ----------------------------------------------------------------------------
SYNTH_PLATFORM   ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR    := $(SYNTH_PLATFORM)/lib/NLDM

SYNTH_CELL_LIBS  := $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz     \
                    $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz     \
                    $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib       \
                    $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

SYNTH_MACRO_LIBS := $(SYNTH_LIB_DIR)/fakeregfile_128x64.lib

# Same barred cells as the layout flow
SYNTH_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS    ?= $(shell nproc)
SYNTH_OPTIONS    ?=

# ----------------------------------------------------------------------------
# $(call SYNTH_RUN,file list,top,constraints,output folder)
# ----------------------------------------------------------------------------
SYNTH_RUN = gatesyn tools/synth.tcl $(2) $(1) $(3) $(4) $(SYNTH_THREADS) \
            '$(strip $(SYNTH_CELL_LIBS))' '$(strip $(SYNTH_MACRO_LIBS))'  \
            '$(SYNTH_DONT_USE)' '$(SYNTH_OPTIONS)'
