# ============================================================================
# tools.mk : commands of the simulator and synthesis tools
# ============================================================================
# Every command, option and message of the four team tools stays in this
# folder. The Makefile calls only the variables and functions below.

SIMULATOR    := poppy
SYNTHESIZER  := gatesyn

# ----------------------------------------------------------------------------
# Simulation: $(call SIM_RUN,file list,top,seed,extra arguments)
# ----------------------------------------------------------------------------
SIM_RUN = poppy sim -f $(1) --top $(2) --seed $(3) $(4)

# Random start state of every register and memory in the module named
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module $(2)

# Define a macro for the simulation
SIM_DEFINE = -D$(1)

# Folder of compiled work kept between runs of one model. poppy keys it by the
# build options and checks the sources, so runs of other seeds and plusargs
# reuse it and an edited source is compiled again.
# poppy batch also shares one compile, but a batch of three random runs took as
# much CPU time as three separate runs and far longer, so it is not used.
SIM_CACHE = --cache $(1)

# ----------------------------------------------------------------------------
# Elaboration check: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
ELAB_RUN = gatesyn lint --top $(2) --rules chip --no-latches -f $(1)

# ----------------------------------------------------------------------------
# Versions, for the record
# ----------------------------------------------------------------------------
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
