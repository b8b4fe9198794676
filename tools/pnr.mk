# ============================================================================
# pnr.mk : router and equivalence commands for the layout of one unit
# ============================================================================
# The stock OpenROAD-flow-scripts flow runs under laypnr from the netlist of
# gatesyn, and eqcheck compares the routed netlist with a gatesyn reference
# of the RTL. Layout settings stay in syn/pnr/config.mk.

PNR_ROUTER  ?= $(shell command -v laypnr)
PNR_CORES   ?= 2
PNR_EQ_WALL ?= 900

# Slow-corner cells for the equivalence check, read unpacked
PNR_EQ_LIBS := $(SYNTH_CELL_LIBS)

# ----------------------------------------------------------------------------
# $(call PNR_RUN,top,folder): place and route the netlist folder/syn/top.v
# ----------------------------------------------------------------------------
PNR_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile                    \
            DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(abspath $(2))/flow \
            OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) PNR_TOP=$(1)           \
            PNR_NETLIST=$(abspath $(2))/syn/$(1).v PNR_SDC=$(abspath syn/nb_lsu.sdc)

PNR_FINAL = $(2)/flow/results/asap7/$(1)/base/6_final.v

# ----------------------------------------------------------------------------
# $(call PNR_EQ_RUN,top,folder,RTL sources): routed netlist against the RTL
# ----------------------------------------------------------------------------
# Registers are compared free, not paired by name, because the flow renames
# and resizes them. The check then assumes four clocks after power-up.
PNR_EQ_RUN = rm -rf $(2)/eq && mkdir -p $(2)/eq/in &&                                \
  gatesyn ref --top $(1) -I rtl/include -o $(2)/eq/in/ref.v $(3) &&                  \
  cp $(call PNR_FINAL,$(1),$(2)) $(2)/eq/in/net.v &&                                 \
  for lib in $(PNR_EQ_LIBS); do                                                      \
    name=$$(basename $$lib .gz); gzip -dcf $$lib > $(2)/eq/in/$$name; done &&         \
  { echo "input_paths:";                                                             \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']";                                       \
    echo "  - ['in/net.v', 'in/ref.v.boxes']";                                       \
    echo "verilog_design1_top: '$(1)'";                                              \
    echo "verilog_design2_top: '$(1)'";                                              \
    echo "liberty_files: [$$(cd $(2)/eq && ls in/*.lib | sed "s/.*/'&'/" | paste -sd,)]"; \
    echo "golden_x: free";                                                           \
    echo "coarse_cells: true";                                                       \
    echo "clock: ['clk']";                                                           \
    echo "mode: settled";                                                            \
    echo "registers: free";                                                          \
    echo "budget_wall_s: $(PNR_EQ_WALL)"; } > $(2)/eq/job.yaml &&                    \
  cd $(2)/eq && eqcheck --config job.yaml
