# ============================================================================
# pnr.mk : synthesis, layout, equivalence and gate-level runs of make pnr
# ============================================================================
# The router runs the stock OpenROAD-flow-scripts flow with the layout's own
# config, constraints and hooks in pnr/. Every step writes its figures under
# $(PNR_OUT), and a step that cannot run fails the target.

include pnr/sizes.mk

PNR_OUT          := $(BUILD)/$(PNR_OUT_NAME)
PNR_TOP          := nb_lsu
NUM_CORES        ?= 4

PNR_ROUTER       ?= $(shell command -v laypnr)

PNR_SYNTH_DIR    := $(PNR_OUT)/synth
PNR_SYNTH_NET    := $(PNR_SYNTH_DIR)/$(PNR_TOP).v
PNR_FLOW_DIR     := $(PNR_OUT)/flow
PNR_RESULTS      := $(PNR_FLOW_DIR)/results/asap7/$(PNR_TOP)/base
PNR_REPORTS      := $(PNR_FLOW_DIR)/reports/asap7/$(PNR_TOP)/base
PNR_ROUTED_NET   := $(PNR_RESULTS)/6_final.v
PNR_EQ_DIR       := $(PNR_OUT)/eq
PNR_GATE_DIR     := $(PNR_OUT)/gate

PNR_RTL          := $(filter-out +incdir+%,$(shell cat $(RTL_F))) $(wildcard rtl/include/*.vh)
PNR_LAYOUT_FILES := pnr/config.mk pnr/nb_lsu.sdc pnr/time_reset.tcl pnr/place_macros.tcl pnr/sizes.mk

# ----------------------------------------------------------------------------
# Synthesis at the layout's sizes, with stages kept for the equivalence check
# ----------------------------------------------------------------------------
# gatesyn warns with SDC-002 on every port delay line, because it reads
# -reference_pin as the clock at that pin, and with the clock's ideal latency
# it then counts the port delays from the registers' clock edge as before.
# Any other SDC message means that a line was dropped (a port delay whose
# reference register was not found leaves its ports untimed), so the netlist
# is removed and the step fails.
$(PNR_SYNTH_NET): $(PNR_RTL) $(PNR_LAYOUT_FILES) tools/synth.tcl tools/pnr_synth.tcl
	@mkdir -p $(PNR_SYNTH_DIR)
	gatesyn tools/pnr_synth.tcl '$(PNR_PARAMETERS)' $(PNR_TOP) $(RTL_F) pnr/nb_lsu.sdc \
	  $(PNR_SYNTH_DIR) $(NUM_CORES) '$(strip $(SYNTH_CELL_LIBS))' '$(strip $(SYNTH_MACRO_LIBS))' \
	  '$(SYNTH_DONT_USE)' '-stages $(abspath $(PNR_SYNTH_DIR))/stages' \
	  > $(PNR_SYNTH_DIR)/synth.log 2>&1 || { tail -40 $(PNR_SYNTH_DIR)/synth.log; exit 1; }
	@if grep 'SDC-[0-9]' $(PNR_SYNTH_DIR)/synth.log | grep -v 'reference_pin is read as the clock at that pin$$'; then \
	  rm -f $@; echo "pnr: synthesis left a line of pnr/nb_lsu.sdc unrun"; exit 1; fi

# ----------------------------------------------------------------------------
# Stock flow under the router, from the synthesized netlist to GDS
# ----------------------------------------------------------------------------
# The clock tree's skew limit is laypnr's clock_tree_synthesis -max_skew,
# given through the flow's CTS_ARGS with the flow's own two options. The
# value is the config's PNR_CLOCK_SKEW_LIMIT, expanded by the flow once it
# has read the config. The flow runs serially, because under make -j its
# stage rules lose the SDC files of the floorplan and global route steps.
$(PNR_ROUTED_NET): $(PNR_SYNTH_NET)
	@test -n "$(PNR_ROUTER)" || { echo "pnr: router not found"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the flow"; exit 1; }
	@rm -rf $(PNR_FLOW_DIR) && mkdir -p $(PNR_FLOW_DIR)
	$(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath pnr/config.mk) WORK_HOME=$(abspath $(PNR_FLOW_DIR)) \
	  FLOW_HOME=$(FLOW_HOME) OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(NUM_CORES) \
	  SYNTH_NETLIST_FILES=$(abspath $(PNR_SYNTH_NET)) \
	  'CTS_ARGS=-sink_clustering_enable -repair_clock_nets -max_skew $$(PNR_CLOCK_SKEW_LIMIT)' \
	  > $(PNR_FLOW_DIR)/flow.log 2>&1 || { tail -40 $(PNR_FLOW_DIR)/flow.log; exit 1; }

# ----------------------------------------------------------------------------
# Sign-off figures of the routed layout, read by the router
# ----------------------------------------------------------------------------
$(PNR_OUT)/signoff.pass: $(PNR_ROUTED_NET) pnr/signoff.tcl tools/pnr_wiring.tcl
	@rm -f $@ $(PNR_OUT)/signoff.txt $(PNR_OUT)/wiring.txt
	PNR_RESULTS=$(abspath $(PNR_RESULTS)) PNR_REPORTS=$(abspath $(PNR_REPORTS)) \
	PNR_REPORT=$(abspath $(PNR_OUT))/signoff.txt \
	PNR_CORNER_LIBS='WC {$(strip $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))} BC {$(strip $(PNR_FAST_LIBS) $(SYNTH_MACRO_LIBS))}' \
	  $(PNR_ROUTER) -exit -no_init pnr/signoff.tcl > $(PNR_OUT)/signoff.log 2>&1 \
	  || { tail -40 $(PNR_OUT)/signoff.log; exit 1; }
	PNR_LAYOUT=$(abspath $(PNR_RESULTS))/6_final.odb PNR_WIRING=$(abspath $(PNR_OUT))/wiring.txt \
	  $(PNR_ROUTER) -exit -no_init tools/pnr_wiring.tcl > $(PNR_OUT)/wiring.log 2>&1 || { tail -40 $(PNR_OUT)/wiring.log; exit 1; }
	@touch $@

# The platform has one Liberty view of the RAM macro (typical, 0.7 V, 25 C),
# so both corners read it, as the flow's own corners do.
PNR_FAST_LIBS    := $(subst _SS_,_FF_,$(SYNTH_CELL_LIBS))

# ----------------------------------------------------------------------------
# Equivalence: RTL to synthesized netlist, synthesized to routed netlist
# ----------------------------------------------------------------------------
# Two checks on the files of this run. The first proves the netlist of step 1
# against the RTL, guided by the synthesis stages. The second proves the
# routed netlist against that netlist, so the flow's buffers, resizing and
# clock tree never meet the RTL's word-level logic and unknown bits. Only
# exit 0 with an EQUIVALENT verdict passes; exit 2 is no answer and fails.
#
# The checker refuses inputs in its working folder, so they lie one below.
# The RAM macro comes from its Liberty view rather than from the box file of
# gatesyn ref, because the synthesis stages that guide the search name the
# macro too and are read without the box file; with it the checker left the
# stages out and searched unguided.
comma            := ,
empty            :=
space            := $(empty) $(empty)
PNR_EQ_LIBS      := $(subst $(space),$(comma)$(space),$(foreach lib,$(strip $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)),'$(lib)'))

PNR_EQ_THREADS   ?= 3
PNR_EQ_RTL_DIR   := $(PNR_EQ_DIR)/rtl_synth
PNR_EQ_ROUTE_DIR := $(PNR_EQ_DIR)/synth_route
PNR_EQ_RESULTS   := $(PNR_EQ_RTL_DIR)/result.txt $(PNR_EQ_ROUTE_DIR)/result.txt

# Wall-clock budget of each check in seconds
ifeq ($(PNR_SIZE),full)
PNR_EQ_BUDGET    := 7200
else
PNR_EQ_BUDGET    := 3600
endif

# $(call PNR_EQ_RUN,folder,name): run the job of the folder, write result.txt
PNR_EQ_RUN = cd $(1) || exit 1; start=$$(date +%s); eqcheck --config job.yaml > eq.log 2>&1; rc=$$?; \
             seconds=$$(( $$(date +%s) - start )); line=$$(grep -o 'Verdict: .*' eq.log | tail -1); \
             case $$rc in 0) verdict=equivalent ;; 1) verdict="not equivalent" ;; \
               2) verdict="undecided, no answer" ;; 3) verdict="candidate refused" ;; \
               4) verdict="job, library or golden refused" ;; 5) verdict="checker could not run" ;; \
               *) verdict="checker ended abnormally" ;; esac; \
             st=FAIL; if [ $$rc -eq 0 ] && echo "$$line" | grep -q '^Verdict: EQUIVALENT (exit 0)'; then st=PASS; fi; \
             { echo "equivalence $(2): $$st, $$verdict (exit $$rc, $$seconds s)"; \
               echo "$${line:-no verdict line in eq.log}"; } > result.txt; \
             cat result.txt; test $$st = PASS

PNR_EQ_JOB_HEAD  = echo "input_paths:"; \
                   echo "  - 'in/$(1)'"; \
                   echo "  - 'in/$(2)'"; \
                   echo "verilog_design1_top: '$(PNR_TOP)'"; \
                   echo "verilog_design2_top: '$(PNR_TOP)'"; \
                   echo "liberty_files: [$(PNR_EQ_LIBS)]"; \
                   echo "clock: ['clk']"; \
                   echo "report_json: report.json"; \
                   echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
                   echo "threads: $(PNR_EQ_THREADS)"

# RTL against the synthesized netlist, with registers matched by function
# and unknown bits of the RTL free, so the netlist must agree whatever value
# an x holds. No reset is named. An indexed read past the last entry of an
# array (warning SV-276) puts such an x in the reference, and an x that the
# inputs can reach leaves the check without an answer, so result.txt counts
# these warnings.
$(PNR_EQ_DIR)/rtl_synth.pass: $(PNR_SYNTH_NET)
	@rm -rf $(PNR_EQ_RTL_DIR) $@ && mkdir -p $(PNR_EQ_RTL_DIR)/in
	gatesyn ref --top $(PNR_TOP) $(addprefix -G ,$(PNR_PARAMETERS)) \
	  $(addprefix --lib ,$(SYNTH_CELL_LIBS)) --blackbox fakeregfile_128x64 \
	  -o $(PNR_EQ_RTL_DIR)/in/ref.v --findings $(PNR_EQ_RTL_DIR)/findings.txt -f $(RTL_F) \
	  > $(PNR_EQ_RTL_DIR)/ref.log 2>&1 || { tail -20 $(PNR_EQ_RTL_DIR)/ref.log; exit 1; }
	cp $(PNR_SYNTH_NET) $(PNR_EQ_RTL_DIR)/in/net.v
	cp -r $(PNR_SYNTH_DIR)/stages $(PNR_EQ_RTL_DIR)/in/stages
	{ $(call PNR_EQ_JOB_HEAD,ref.v,net.v); \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "hints: ['in/stages']"; } > $(PNR_EQ_RTL_DIR)/job.yaml
	$(call PNR_EQ_RUN,$(PNR_EQ_RTL_DIR),rtl-synth) \
	  || { echo "reads past an end in the RTL (SV-276): $$(grep -c 'SV-276' ref.log)" >> result.txt; exit 1; }
	@touch $@

# Synthesized against routed netlist, register by register. The flow's own
# copy of its input must equal the netlist of step 1, so that the chain never
# joins a netlist that the layout did not read.
$(PNR_EQ_DIR)/synth_route.pass: $(PNR_SYNTH_NET) $(PNR_ROUTED_NET)
	@rm -rf $(PNR_EQ_ROUTE_DIR) $@ && mkdir -p $(PNR_EQ_ROUTE_DIR)/in
	@cmp -s $(PNR_SYNTH_NET) $(PNR_RESULTS)/1_2_yosys.v || \
	  { echo "equivalence synth-route: FAIL, the flow's input differs from $(PNR_SYNTH_NET)" \
	    | tee $(PNR_EQ_ROUTE_DIR)/result.txt; exit 1; }
	cp $(PNR_SYNTH_NET) $(PNR_EQ_ROUTE_DIR)/in/synth.v
	cp $(PNR_ROUTED_NET) $(PNR_EQ_ROUTE_DIR)/in/routed.v
	{ $(call PNR_EQ_JOB_HEAD,synth.v,routed.v); \
	  echo "registers: paired"; } > $(PNR_EQ_ROUTE_DIR)/job.yaml
	$(call PNR_EQ_RUN,$(PNR_EQ_ROUTE_DIR),synth-route)
	@touch $@

$(PNR_EQ_DIR)/eq.pass: $(PNR_EQ_DIR)/rtl_synth.pass $(PNR_EQ_DIR)/synth_route.pass
	@touch $@

# ----------------------------------------------------------------------------
# Synthesized netlist in the simulator from X: random traffic in both modes
# ----------------------------------------------------------------------------
# The netlist has no parameters, so a copy takes dummy ones for the
# testbench's parameter list and the bound port checker. Each mode runs the
# test random on its own seed, and both must pass.
PNR_CELL_MODELS  := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_GATE_TEST    := random
PNR_GATE_MODES   := rvwmo tso
PNR_GATE_SEED_rvwmo := 1
PNR_GATE_SEED_tso   := 2

PNR_GATE_PASSES  := $(foreach mode,$(PNR_GATE_MODES),$(PNR_GATE_DIR)/$(mode)/gate.pass)
PNR_GATE_RESULTS := $(foreach mode,$(PNR_GATE_MODES),$(PNR_GATE_DIR)/$(mode)/result.txt)

PNR_GATE_DEFINES := -DNB_TB_LQ_DEPTH=$(PNR_LQ_DEPTH) -DNB_TB_SQ_DEPTH=$(PNR_SQ_DEPTH) \
                    -DNB_TB_SB_ENTRIES=$(PNR_SB_ENTRIES) -DNB_TB_EPOCH_W=$(PNR_EPOCH_W)

PNR_GATE_PARAMS  := parameter LQ_DEPTH = $(PNR_LQ_DEPTH), parameter SQ_DEPTH = $(PNR_SQ_DEPTH), \
                    parameter SB_ENTRIES = $(PNR_SB_ENTRIES), parameter EPOCH_W = $(PNR_EPOCH_W), \
                    parameter SEQ_W = 16, parameter GRAN_SET_W = 8, \
                    parameter LQ_IDX_W = $$clog2(LQ_DEPTH), parameter SQ_IDX_W = $$clog2(SQ_DEPTH)

$(PNR_GATE_DIR)/gate.f: $(PNR_SYNTH_NET) pnr/nb_lsu_known_chk.sv
	@rm -rf $(PNR_GATE_DIR) && mkdir -p $(PNR_GATE_DIR)
	sed 's/^module $(PNR_TOP)(/module $(PNR_TOP) #($(PNR_GATE_PARAMS)) (/' $(PNR_SYNTH_NET) > $(PNR_GATE_DIR)/$(PNR_TOP).v
	@grep -q '^module $(PNR_TOP) #(' $(PNR_GATE_DIR)/$(PNR_TOP).v || { echo "pnr: netlist header not found"; exit 1; }
	{ grep '^+incdir+' dv/tb/tb.f; echo syn/models/fakeregfile_128x64.v; \
	  for f in $(PNR_CELL_MODELS); do echo $$f; done; echo $(PNR_GATE_DIR)/$(PNR_TOP).v; \
	  grep '^dv/' dv/tb/tb.f; echo dv/sva/nb_lsu_port_chk.sv; echo pnr/nb_lsu_known_chk.sv; } > $@

$(PNR_GATE_DIR)/%/gate.pass: $(PNR_GATE_DIR)/gate.f
	@rm -rf $(@D) && mkdir -p $(@D)
	poppy sim -f $< --top tb --seed $(PNR_GATE_SEED_$*) -nospecify $(PNR_GATE_DEFINES) \
	  +TEST=$(PNR_GATE_TEST) +MODE=$* > $(@D)/gate.log 2>&1; rc=$$?; \
	  tail -5 $(@D)/gate.log; \
	  st=FAIL; \
	  if [ $$rc -eq 0 ] && grep -q '^PASS' $(@D)/gate.log && \
	     grep -q '^cfg: test $(PNR_GATE_TEST) mode $* ' $(@D)/gate.log && \
	     grep -q '^known outputs: [1-9][0-9]* cycles checked in tb\.dut\.' $(@D)/gate.log; then st=PASS; fi; \
	  { echo "gate-level $(PNR_GATE_TEST) $* seed $(PNR_GATE_SEED_$*): $$st"; \
	    grep '^stats: [0-9]* cycles' $(@D)/gate.log || echo "no cycle count in gate.log"; \
	    grep '^known outputs' $(@D)/gate.log || echo "no known-outputs line in gate.log"; } > $(@D)/result.txt; \
	  test $$st = PASS
	@touch $@

$(PNR_GATE_DIR)/gate.pass: $(PNR_GATE_PASSES)
	@touch $@

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
PNR_PASSES       := $(PNR_OUT)/signoff.pass $(PNR_EQ_DIR)/eq.pass $(PNR_GATE_DIR)/gate.pass

PNR_SUMMARY       = for f in $(PNR_SYNTH_DIR)/results.txt $(PNR_OUT)/signoff.txt $(PNR_OUT)/wiring.txt \
                      $(PNR_EQ_RESULTS) $(PNR_GATE_RESULTS); do \
                      if [ -f $$f ]; then cat $$f; else echo "missing: $$f"; fi; done; \
                    for p in $(PNR_PASSES); do \
                      if [ -f $$p ]; then echo "PASS $$p"; else echo "FAIL $$p"; fi; done
