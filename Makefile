# ============================================================================
# Makefile : lint, elaboration, tests and protocol models
# ============================================================================
include tools/tools.mk
include tools/synth.mk

BUILD      ?= build
RTL_F      := rtl/nb_lsu.f
TB_F       := dv/tb/tb.f
SVA_FILES  := $(sort $(wildcard dv/sva/*.sv))
KNOWN      := doc/known_issues.rst
JOBS       ?= $(shell nproc)

# ----------------------------------------------------------------------------
# Single-run controls
# ----------------------------------------------------------------------------
TEST       ?=
MODE       ?=
SEED       ?=
LITMUS     ?=
PROG       ?=
CYCLES     ?=
ITER       ?= 10000
PLACE      ?=
PLACE_SEED ?=

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------
UNIT_TESTS := queue_ctrl store_sets regs store_queue load_pipe load_queue replay store_buffer

TOP_TESTS  := random.rvwmo.1 random.tso.2 random.rvwmo.3 random.tso.4 \
              reset.rvwmo.5 reset.tso.6 faults.rvwmo.7 flush.rvwmo.8 flush.tso.9 \
              alloc_after_flush.rvwmo.10 random_state.rvwmo.11 \
              dr01_sb_refusal.tso.21 dr01_sb_refusal.rvwmo.22 dr02_wake_race.tso.23 \
              dr02_wake_race.rvwmo.24 dr04_squash_commit.tso.25 dr04_squash_commit.rvwmo.26 \
              dr07_store_tlb.tso.27 dr07_store_tlb.rvwmo.28 dr09_same_cycle_resolve.rvwmo.29 \
              dr09_same_cycle_resolve.tso.30 dr13_pair_complete.rvwmo.31 \
              dr14_alloc_after_flush.tso.32 dr14_alloc_after_flush.rvwmo.33 \
              reset_first_cycle.tso.34 reset_first_cycle.rvwmo.35 sr3_full_window.tso.36 \
              sr3_full_window.rvwmo.37 sr5_mode_change.rvwmo.38 sr5_mode_change.tso.39 \
              load_to_use.rvwmo.91 load_to_use.tso.92 throughput.rvwmo.93 \
              replay_b2b.rvwmo.95 replay_b2b.tso.96 replay_miss.rvwmo.99 replay_miss.tso.100 \
              replay_flush.rvwmo.101 replay_flush.tso.102 \
              io_atomic.rvwmo.51 io_atomic.tso.52 \
              l1d_locked_inv.rvwmo.61 l1d_locked_inv.tso.62 l1d_permission_fill.rvwmo.63 \
              l1d_permission_fill.tso.64 sr4_slow_device.rvwmo.65 sr4_slow_device.tso.66 \
              random_nrm.rvwmo.67 random_nrm.tso.68 random_no_reorder.rvwmo.69 \
              random_replay_all.tso.69 \
              head_ops.rvwmo.121 head_ops.tso.122 head_faults.rvwmo.125 head_faults.tso.126 \
              head_flush.rvwmo.129 head_flush.tso.130 head_regs.rvwmo.131 head_regs.tso.132 \
              head_io_atomic.rvwmo.127 head_io_atomic.tso.128 replay_port.rvwmo.94 \
              replay_younger.rvwmo.97 replay_younger.tso.98 head_reservation.rvwmo.123 \
              head_reservation.tso.124

# Top-level tests listed as known issues, kept out of the coverage runs until they pass
TOP_OPEN_TESTS :=

# One store and load pair with a true dependence repeated, against the store-set predictor
TOP_TESTS  += pred_repeat.rvwmo.181 pred_repeat.tso.182

# Load order behind an IO load under no-recent-miss, and the hold after a squash past a younger
# branch flush
TOP_TESTS  += io_fill_epoch.rvwmo.231 io_fill_epoch.tso.232 squash_hold.rvwmo.233 \
              squash_hold.tso.234

# Program traces through the LSU, then the replay-rate target on each program
PROG_TESTS := memmove.rvwmo.103 memmove.tso.104 list_walk.rvwmo.105 list_walk.tso.106 \
              store_loop.rvwmo.107 store_loop.tso.108 atomic_counter.rvwmo.109 \
              atomic_counter.tso.110 producer_consumer.rvwmo.111 producer_consumer.tso.112
PROG_RATE_TESTS := memmove.rvwmo.113 list_walk.rvwmo.114 store_loop.rvwmo.115 \
              atomic_counter.rvwmo.116 producer_consumer.rvwmo.117

# Block copies whose offsets, distance and length each seed draws
PROG_TESTS += copy_align.rvwmo.201 copy_align.tso.202 copy_align.rvwmo.203 copy_align.tso.204 \
              copy_align.rvwmo.205 copy_align.tso.206
PROG_RATE_TESTS += copy_align.rvwmo.211 copy_align.rvwmo.212 copy_align.rvwmo.213 \
              copy_align.rvwmo.214 copy_align.rvwmo.215 copy_align.rvwmo.216

# A forward copy of 0x80B bytes within one page, and doubleword streams through three pages
PROG_RATE_TESTS += copy_align.rvwmo.230 page_streams.rvwmo.252
PROG_TESTS += page_streams.rvwmo.253 page_streams.tso.254

# Rate runs with the data pages placed by a rule of set-index folds, named
# prog_rate_<rule>.<program>.<mode>.<seed>
PLACE_RATE_TESTS := fold_eq.copy_align.rvwmo.214 fold_eq.copy_align.tso.326 \
              fold_eq.memmove.rvwmo.113 fold_bit1.copy_align.rvwmo.246 fold_bit1.memmove.rvwmo.113 \
              fold_eq.page_streams.rvwmo.250 fold_bit1.page_streams.rvwmo.251

# Two harts: random traffic under each filter, the replay-rate target, and every litmus shape
# at the simulation's own count of runs
TOP_TESTS  += mp_snoop.tso.41 mp_miss.rvwmo.42 mp_noreorder.tso.43 mp_replay_all.rvwmo.44 \
              mp_random.rvwmo.45 mp_random.tso.46 mp_target.rvwmo.47 \
              litmus_mp.rvwmo.50 litmus_mp.tso.51 litmus_sb.rvwmo.52 litmus_sb.tso.53 \
              litmus_lb.rvwmo.54 litmus_lb.tso.55 litmus_corr.rvwmo.56 litmus_corr.tso.57 \
              litmus_2+2w.rvwmo.58 litmus_2+2w.tso.59 litmus_iriw.rvwmo.60 litmus_iriw.tso.61

# Two harts: directed review cases and the specification's corner cases
TOP_TESTS  += dr03_fence_tso.rvwmo.71 dr03_fence_tso.tso.72 dr05_tso_mp.tso.73 \
              dr05_tso_mp.rvwmo.74 dr06_sc_timeout.rvwmo.75 dr06_sc_timeout.tso.76 \
              sr2_spin.rvwmo.77 sr2_spin.tso.78 cross_inv.rvwmo.79 cross_inv.tso.80 \
              compare_inv_flush.rvwmo.81 compare_inv_flush.tso.82 write_restore.rvwmo.83 \
              write_restore.tso.84 pred_flushed.rvwmo.85 pred_flushed.tso.86

# Address check of the unresolved flag, each case with the check off and then on
TOP_TESTS  += achk_dr15.rvwmo.141 achk_dr15.tso.142 achk_dr16.rvwmo.143 achk_dr16.tso.144 \
              achk_dr19.rvwmo.145 achk_dr19.tso.146 achk_granule.rvwmo.147 achk_granule.tso.148 \
              achk_same_granule.rvwmo.149 achk_same_granule.tso.150 achk_overlap.rvwmo.151 \
              achk_overlap.tso.152 achk_forward.rvwmo.153 achk_forward.tso.154 \
              achk_wrap.rvwmo.155 achk_wrap.tso.156 achk_toggle.rvwmo.157 achk_toggle.tso.158 \
              achk_flush.rvwmo.159 achk_flush.tso.160

# Commit-ready counts when a head op commits in its first cycle at the head, and after a flush
TOP_TESTS  += head_commit_alloc.rvwmo.221 head_commit_alloc.tso.222 flush_cready.rvwmo.223 \
              flush_cready.tso.224

# Flagged load sent back at compare for a new address-check lookup
TOP_TESTS  += achk_relook.tso.241 achk_relook.rvwmo.242

# Two harts: resets of both and of one in mid-traffic, DTLB faults, IRIW with agent readers
TOP_TESTS  += mp_reset.rvwmo.171 mp_reset.tso.172 mp_reset_one.rvwmo.173 mp_reset_one.tso.174 \
              mp_faults.tso.175 mp_faults.rvwmo.176 litmus_iriw_readers.rvwmo.177 \
              litmus_iriw_readers.tso.178

# Top-level tests also run in Verilator, which later measures coverage
VL_TESTS   := random.rvwmo.21 random.tso.22 mp_random.tso.48

UNIT_IDS   := $(addprefix unit.,$(UNIT_TESTS))
TOP_IDS    := $(addprefix top.,$(TOP_TESTS) $(TOP_OPEN_TESTS))
VL_IDS     := $(addprefix vl.,$(VL_TESTS))
PROG_IDS   := $(addprefix prog.,$(PROG_TESTS)) $(addprefix prog_rate.,$(PROG_RATE_TESTS)) \
              $(addprefix prog_rate_,$(PLACE_RATE_TESTS))
ALL_IDS    := $(UNIT_IDS) $(TOP_IDS) $(VL_IDS) $(PROG_IDS) selftest.graph

# Start order, longest runs first. The Verilator runs lead because they wait
# for their build, and the program runs follow because they lengthen with
# their programs. The top-level runs that took 40 s of CPU time or more come
# next, longest first, and the rest start in list order.
TOP_FIRST  := litmus_mp.rvwmo.50 litmus_mp.tso.51 litmus_iriw_readers.rvwmo.177 mp_random.tso.46 \
              litmus_corr.rvwmo.56 litmus_sb.rvwmo.52 dr05_tso_mp.rvwmo.74 litmus_sb.tso.53 \
              mp_noreorder.tso.43 mp_replay_all.rvwmo.44 dr05_tso_mp.tso.73 \
              litmus_iriw_readers.tso.178 litmus_lb.tso.55 litmus_corr.tso.57 mp_reset_one.tso.174 \
              litmus_2+2w.rvwmo.58 mp_random.rvwmo.45 litmus_lb.rvwmo.54 litmus_2+2w.tso.59 \
              pred_repeat.rvwmo.181 mp_snoop.tso.41 litmus_iriw.rvwmo.60 mp_reset.tso.172 \
              mp_reset.rvwmo.171 mp_faults.tso.175 mp_miss.rvwmo.42 throughput.rvwmo.93 \
              pred_repeat.tso.182 sr5_mode_change.tso.39 dr14_alloc_after_flush.tso.32 \
              litmus_iriw.tso.61 mp_faults.rvwmo.176 mp_target.rvwmo.47 mp_reset_one.rvwmo.173 \
              reset_first_cycle.tso.34 dr03_fence_tso.tso.72 sr5_mode_change.rvwmo.38 \
              dr14_alloc_after_flush.rvwmo.33 flush.tso.9 random.tso.2 reset.rvwmo.5 \
              random_state.rvwmo.11 reset_first_cycle.rvwmo.35 reset.tso.6 random_nrm.tso.68 \
              random.rvwmo.1 sr4_slow_device.rvwmo.65 alloc_after_flush.rvwmo.10 \
              sr4_slow_device.tso.66 dr03_fence_tso.rvwmo.71 random_no_reorder.rvwmo.69 \
              replay_port.rvwmo.94 dr06_sc_timeout.tso.76 write_restore.tso.84 faults.rvwmo.7
FIRST_IDS  := $(VL_IDS) $(PROG_IDS) $(addprefix top.,$(TOP_FIRST))
ORDER_IDS  := $(foreach id,$(FIRST_IDS),$(filter $(id),$(ALL_IDS))) $(filter-out $(FIRST_IDS),$(ALL_IDS))
RESULTS    := $(addprefix $(BUILD)/test/,$(addsuffix .result,$(ORDER_IDS)))

.PHONY: all lint test regress single progs elab model formal synth pnr clean tool-versions coverage \
        rate-sweep

all: lint elab test

include dv/coverage/coverage.mk

# ----------------------------------------------------------------------------
# Lint: Verilator and slang on each shipped build
# ----------------------------------------------------------------------------
VERILATOR_LINT := verilator --lint-only -Wall -Irtl/include lint/waivers.vlt -f $(RTL_F) --top-module nb_lsu

lint:
	$(VERILATOR_LINT)
	$(VERILATOR_LINT) -GLQ_DEPTH=4 -GSQ_DEPTH=4
	slang -q -Irtl/include -f $(RTL_F) --top nb_lsu
	@echo "lint: clean"

# ----------------------------------------------------------------------------
# Elaboration check
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(RTL_F),nb_lsu) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@echo "elab: clean"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
ifneq ($(TEST)$(MODE)$(SEED)$(LITMUS)$(PROG),)
test: single
else
test: regress
endif

# A program named by another folder is looked up by name among the test cases
PROG_DIR   := $(BUILD)/prog
PROG_SRC    = $(or $(wildcard $(PROG)),$(wildcard dv/tests/cases/$(notdir $(PROG))))
PROG_TRACE  = $(PROG_DIR)/$(basename $(notdir $(PROG))).trace

single:
	@mkdir -p $(BUILD)/single
	$(if $(PROG),$(if $(PROG_SRC),,$(error no program $(PROG))))
	$(if $(PROG),python3 dv/tests/trace.py --check --seed $(or $(SEED),1) --out $(PROG_DIR) $(PROG_SRC))
	$(call SIM_RUN,$(TB_F),tb,$(or $(SEED),1),$(SVA_FILES) \
	  +TEST=$(or $(TEST),$(if $(PROG),prog,$(if $(LITMUS),litmus,mp_random))) \
	  +MODE=$(or $(MODE),rvwmo) $(if $(LITMUS),+LITMUS=$(LITMUS) +ITER=$(ITER)) $(if $(PROG),+PROG=$(PROG_TRACE)) \
	  $(if $(CYCLES),+CYCLES=$(CYCLES)) $(if $(PLACE),+PLACE=$(PLACE)) $(if $(PLACE_SEED),+PLACE_SEED=$(PLACE_SEED)))

# Build every test program and check its trace against itself
progs:
	python3 dv/tests/trace.py --check --out $(PROG_DIR) $(sort $(wildcard dv/tests/cases/*.S))

# The shared models are filled, beside the short unit runs, before the rest
# start, because make does not keep its start order for runs that wait on a
# prerequisite
EARLY_RESULTS = $(filter $(BUILD)/test/unit.% $(BUILD)/test/selftest.%,$(RESULTS))

regress:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(MODEL_DIR)/base.ready $(MODEL_DIR)/wrap.ready \
	   $(EARLY_RESULTS) || true
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(filter-out $(EARLY_RESULTS),$(RESULTS)) || true
	@cat $(RESULTS) 2>/dev/null | sort
	@pass=$$(cat $(RESULTS) | grep -c '^PASS'); \
	 fail=$$(cat $(RESULTS) | grep -c '^FAIL'); \
	 known=$$(cat $(RESULTS) | grep -c '^KNOWN'); \
	 missing=$$(( $(words $(RESULTS)) - pass - fail - known )); \
	 fail=$$(( fail + missing )); \
	 echo "Known issues that failed as listed: $$known"; \
	 echo "Summary: $$pass passed, $$fail failed"; \
	 test $$fail -eq 0

# Judge a finished run: exit status, a PASS line, and the failing-test table.
# A run is known only where a KT row of that table opens its second cell with
# the run's id, so a mention in the text or among the weaknesses never counts.
KNOWN_RUNS = awk 'row && $$1 == "-" { print $$2 } { row = ($$1 == "*" && $$2 == "-" && $$3 ~ /^KT-[0-9]+$$/) }' $(KNOWN)

define judge
	st=FAIL; \
	if [ $$rc -eq 0 ] && grep -q '^PASS' $(1).log; then st=PASS; fi; \
	if [ $$st = FAIL ] && $(KNOWN_RUNS) | grep -qxF '``$(2)``'; then st=KNOWN; fi; \
	echo "$$st $(2)" > $(1).result
endef

$(BUILD)/test/unit.%.result:
	@mkdir -p $(BUILD)/test
	@rc=0; $(call SIM_RUN,dv/unit/$*/$*.f,tb_$*,1,) > $(BUILD)/test/unit.$*.log 2>&1 || rc=$$?; \
	 $(call judge,$(BUILD)/test/unit.$*,unit.$*)

# Consistency checker self-test on hand-built histories
$(BUILD)/test/selftest.graph.result:
	@mkdir -p $(BUILD)/test
	@rc=0; $(call SIM_RUN,dv/tb/graph/graph.f,tb_graph,1,) > $(BUILD)/test/selftest.graph.log 2>&1 || rc=$$?; \
	 $(call judge,$(BUILD)/test/selftest.graph,selftest.graph)

top_name = $(word 1,$(subst ., ,$(1)))
top_mode = $(word 2,$(subst ., ,$(1)))
top_seed = $(word 3,$(subst ., ,$(1)))
top_args = $(if $(filter random_state,$(call top_name,$(1))),+TEST=random $(call SIM_RANDOM_STATE,$(call top_seed,$(1)),nb_lsu),+TEST=$(call top_name,$(1))) \
           +MODE=$(call top_mode,$(1))

# The wrap case runs the sequence counter at the narrowest width that covers the SQ
ACHK_SEQ_W := 7
top_args  += $(if $(filter achk_wrap,$(call top_name,$(1))),$(call SIM_DEFINE,NB_TB_SEQ_W=$(ACHK_SEQ_W)))

# ----------------------------------------------------------------------------
# Shared simulation models
# ----------------------------------------------------------------------------
# Runs with the same sources and build options share one model folder, which
# the simulator fills as it compiles. A short run fills it before the others
# start, so that they do not all compile at once. Its verdict is not judged,
# because a model that does not build fails every run that uses it.
MODEL_DIR  := $(BUILD)/test/models
WRAP_IDS   := $(filter top.achk_wrap.%,$(TOP_IDS))
STATE_IDS  := $(filter top.random_state.%,$(TOP_IDS))
BASE_IDS   := $(filter-out $(WRAP_IDS) $(STATE_IDS),$(TOP_IDS)) $(PROG_IDS)

$(MODEL_DIR)/%.ready:
	@mkdir -p $(MODEL_DIR)/$*
	@$(call SIM_RUN,$(TB_F),tb,1,$(call SIM_CACHE,$(MODEL_DIR)/$*) $(SVA_FILES) $(MODEL_OPTS_$*) \
	   +TEST=random +MODE=rvwmo +OPS=20) > $(MODEL_DIR)/$*.log 2>&1 || true
	@touch $@

MODEL_OPTS_base :=
MODEL_OPTS_wrap  = $(call SIM_DEFINE,NB_TB_SEQ_W=$(ACHK_SEQ_W))

$(addprefix $(BUILD)/test/,$(addsuffix .result,$(BASE_IDS))): | $(MODEL_DIR)/base.ready
$(addprefix $(BUILD)/test/,$(addsuffix .result,$(WRAP_IDS))): | $(MODEL_DIR)/wrap.ready

# The random start state is a build option, so that run keeps a build of its own
top_model = $(if $(filter achk_wrap,$(call top_name,$(1))),$(call SIM_CACHE,$(MODEL_DIR)/wrap),\
              $(if $(filter random_state,$(call top_name,$(1))),,$(call SIM_CACHE,$(MODEL_DIR)/base)))

$(BUILD)/test/top.%.result:
	@mkdir -p $(BUILD)/test
	@rc=0; $(call SIM_RUN,$(TB_F),tb,$(call top_seed,$*),$(call top_model,$*) $(SVA_FILES) $(call top_args,$*)) \
	   > $(BUILD)/test/top.$*.log 2>&1 || rc=$$?; \
	 $(call judge,$(BUILD)/test/top.$*,top.$*)

# Test $(1) of <program>.<mode>.<seed> $(2) on the trace in folder $(3), further plusargs in $(4)
prog_sim = $(call SIM_RUN,$(TB_F),tb,$(call top_seed,$(2)),$(call SIM_CACHE,$(MODEL_DIR)/base) $(SVA_FILES) \
             +TEST=$(1) +MODE=$(call top_mode,$(2)) +PROG=$(3)/$(call top_name,$(2)).trace $(4))

# Each run builds its own trace in the folder of its id $(3), so that runs of one program never
# share files
prog_run = python3 dv/tests/trace.py --check --seed $(call top_seed,$(2)) --out $(BUILD)/test/$(3) \
             dv/tests/cases/$(call top_name,$(2)).S && $(call prog_sim,$(1),$(2),$(BUILD)/test/$(3),$(4))

$(BUILD)/test/prog.%.result:
	@mkdir -p $(BUILD)/test
	@rc=0; { $(call prog_run,prog,$*,prog.$*); } > $(BUILD)/test/prog.$*.log 2>&1 || rc=$$?; \
	 $(call judge,$(BUILD)/test/prog.$*,prog.$*)

$(BUILD)/test/prog_rate.%.result:
	@mkdir -p $(BUILD)/test
	@rc=0; { $(call prog_run,prog_rate,$*,prog_rate.$*); } > $(BUILD)/test/prog_rate.$*.log 2>&1 || rc=$$?; \
	 $(call judge,$(BUILD)/test/prog_rate.$*,prog_rate.$*)

# The rule of a placement run is the first field of its stem
place_rule = $(word 1,$(subst ., ,$(1)))
place_run  = $(patsubst $(call place_rule,$(1)).%,%,$(1))

$(BUILD)/test/prog_rate_%.result:
	@mkdir -p $(BUILD)/test
	@rc=0; { $(call prog_run,prog_rate,$(call place_run,$*),prog_rate_$*,+PLACE=$(call place_rule,$*)); } \
	   > $(BUILD)/test/prog_rate_$*.log 2>&1 || rc=$$?; \
	 $(call judge,$(BUILD)/test/prog_rate_$*,prog_rate_$*)

# ----------------------------------------------------------------------------
# Top-level testbench in Verilator
# ----------------------------------------------------------------------------
# The regression runs the instrumented coverage build, and each passing run
# leaves its coverage data for the merge of make coverage.
$(BUILD)/test/vl.%.result: $(COV_BIN)
	@mkdir -p $(BUILD)/test
	@rc=0; $(call cov_run,$(COV_BIN),$*,$(BUILD)/test/vl.$*.dat.part) > $(BUILD)/test/vl.$*.log 2>&1 || rc=$$?; \
	 $(call judge,$(BUILD)/test/vl.$*,vl.$*); \
	 if grep -q '^PASS' $(BUILD)/test/vl.$*.result; then mv $(BUILD)/test/vl.$*.dat.part $(BUILD)/test/vl.$*.dat; \
	 else rm -f $(BUILD)/test/vl.$*.dat.part; fi

# ----------------------------------------------------------------------------
# Replay rate over drawn page placements (outside CI)
# ----------------------------------------------------------------------------
# Every rate run of the regression, once for each page seed 1 to PLACEMENTS under each
# placement rule in RULES, as <rule>.<page seed>.<program>.<mode>.<seed>. A page seed moves
# the physical pages alone, and each program and seed builds one trace for all of its runs.
PLACEMENTS ?= 4
RULES      ?= drawn
SWEEP_DIR  := $(BUILD)/sweep
SWEEP_IDS  := $(foreach rule,$(RULES),$(foreach page,$(shell seq $(PLACEMENTS)), \
                $(addprefix $(rule).$(page).,$(PROG_RATE_TESTS))))
SWEEP_LOGS := $(addprefix $(SWEEP_DIR)/,$(addsuffix .log,$(SWEEP_IDS)))

sweep_word  = $(word $(2),$(subst ., ,$(1)))
sweep_run   = $(call sweep_word,$(1),3).$(call sweep_word,$(1),4).$(call sweep_word,$(1),5)
sweep_trace = $(SWEEP_DIR)/trace/$(call sweep_word,$(1),3).$(call sweep_word,$(1),5)

rate-sweep:
	@rm -rf $(SWEEP_DIR)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(SWEEP_LOGS) || true
	@python3 dv/tests/rate_sweep.py $(SWEEP_LOGS)

$(SWEEP_DIR)/trace/%.ready:
	@mkdir -p $(SWEEP_DIR)/trace
	@python3 dv/tests/trace.py --check --seed $(call sweep_word,$*,2) --out $(SWEEP_DIR)/trace/$* \
	   dv/tests/cases/$(call sweep_word,$*,1).S > $(SWEEP_DIR)/trace/$*.log 2>&1
	@touch $@

$(foreach id,$(SWEEP_IDS),$(eval $(SWEEP_DIR)/$(id).log: $(call sweep_trace,$(id)).ready))

# The summary judges the rate of each run against the target, and its exit status for the rest
$(SWEEP_LOGS): $(SWEEP_DIR)/%.log: | $(MODEL_DIR)/base.ready
	@rc=0; $(call prog_sim,prog_rate,$(call sweep_run,$*),$(call sweep_trace,$*), \
	   +PLACE=$(call sweep_word,$*,1) +PLACE_SEED=$(call sweep_word,$*,2) +RATE_REPORT) \
	   > $@.part 2>&1 || rc=$$?; \
	 echo $$rc > $(SWEEP_DIR)/$*.exit; mv $@.part $@

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
MODELS := $(wildcard model/*.m)

model:
	@mkdir -p $(BUILD)/model
	@for m in $(MODELS); do \
	  n=$$(basename $$m .m); \
	  echo "model $$n"; \
	  rumur --pack-state off --output $(BUILD)/model/$$n.c $$m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$n || exit 1; \
	done

# ----------------------------------------------------------------------------
# Formal proofs at four-entry queues
# ----------------------------------------------------------------------------
# Proofs that take longest start first, the rest in name order
FORMAL_FIRST := replay_check search forward replay search_groups
FORMAL_JOBS  := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_DONE  := $(addprefix $(BUILD)/formal/,$(addsuffix .done,$(filter $(FORMAL_JOBS),$(FORMAL_FIRST)) \
                  $(filter-out $(FORMAL_FIRST),$(FORMAL_JOBS))))

formal:
	@rm -f $(FORMAL_DONE)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(FORMAL_DONE) || true
	@missing=0; for f in $(FORMAL_DONE); do [ -f $$f ] || missing=$$((missing + 1)); done; \
	 test $$missing -eq 0 || { echo "formal: $$missing of $(words $(FORMAL_JOBS)) proofs failed"; exit 1; }
	@echo "formal: $(words $(FORMAL_JOBS)) proofs pass"

$(BUILD)/formal/%.done: formal/%.sby
	@mkdir -p $(BUILD)/formal
	sby -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1 || { tail -20 $(BUILD)/formal/$*.log; exit 1; }
	@grep -q 'DONE (PASS, rc=0)' $(BUILD)/formal/$*.log || { tail -20 $(BUILD)/formal/$*.log; exit 1; }
	@touch $@

# ----------------------------------------------------------------------------
# Synthesis of the full-size design at the slow corner (outside CI)
# ----------------------------------------------------------------------------
synth:
	@mkdir -p $(BUILD)/synth
	$(call SYNTH_RUN,$(RTL_F),nb_lsu,syn/nb_lsu.sdc,$(BUILD)/synth) > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -40 $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/results.txt

# ----------------------------------------------------------------------------
# Layout at reduced sizes, equivalence and gate-level run (outside CI)
# ----------------------------------------------------------------------------
include tools/pnr.mk

pnr:
	@rc=0; $(MAKE) --no-print-directory -k $(PNR_PASSES) || rc=1; $(PNR_SUMMARY); exit $$rc

tool-versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)
include dv/mutants/mutants.mk
