# ============================================================================
# coverage.mk : line and branch coverage of the RTL
# ============================================================================

COV_MK     := $(lastword $(MAKEFILE_LIST))
BUILD      ?= build
JOBS       ?= $(shell nproc)

COV_DIR    := $(BUILD)/coverage
COV_BIN    := $(COV_DIR)/obj/Vtb
COV_VLT    := dv/coverage/coverage.vlt
COV_EXCL   := dv/coverage/exclusions.txt
COV_KNOWN  := doc/known_issues.rst

# A miss is known only when the second cell of a KT row of the failing-test
# table names it
COV_KNOWN_ROWS = awk 'row && $$1 == "-" { print } { row = ($$1 == "*" && $$2 == "-" && $$3 ~ /^KT-[0-9]+$$/) }' $(COV_KNOWN)
COV_TARGET := 90

# Regression's top-level tests as name.mode.seed. The random start state is
# left out because only the simulator's own two-state option provides it. The
# Verilator runs of the regression leave their data beside their verdicts.
COV_TESTS   = $(filter-out random_state.%,$(TOP_TESTS))
COV_DATA    = $(addprefix $(COV_DIR)/run/,$(addsuffix .dat,$(COV_ORDER))) \
              $(addprefix $(BUILD)/test/vl.,$(addsuffix .dat,$(VL_TESTS)))

# Start order, longest first by the CPU time of the same tests in make test
COV_FIRST   = $(TOP_FIRST)
COV_ORDER   = $(filter $(COV_TESTS),$(COV_FIRST)) $(filter-out $(COV_FIRST),$(COV_TESTS))

COV_SOURCES := $(wildcard rtl/*.v rtl/*.f rtl/include/* syn/models/*.v dv/tb/*.f dv/tb/*.sv \
                 dv/tb/*.svh dv/tb/*/*.sv dv/tb/*/*.svh dv/sva/*.sv) $(COV_VLT) $(COV_MK)

cov_field   = $(word $(2),$(subst ., ,$(1)))

# Run-time code is optimized and code that runs once is not. With -O1 on all
# code the build took 1,887 CPU seconds, most of them in one compile of the
# once-run code, against 657 with this setting and the same coverage data.
COV_OPT    := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

.PHONY: coverage

# ----------------------------------------------------------------------------
# Instrumented top-level testbench
# ----------------------------------------------------------------------------
$(COV_BIN): $(COV_SOURCES)
	@mkdir -p $(COV_DIR)/obj
	verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
	  -j $(JOBS) $(COV_OPT) --top-module tb -Mdir $(COV_DIR)/obj \
	  -f dv/tb/tb.f $(COV_VLT) $(sort $(wildcard dv/sva/*.sv)) -o Vtb \
	  > $(COV_DIR)/build.log 2>&1 || { tail -40 $(COV_DIR)/build.log; exit 1; }

# The sequence-wrap test needs the narrow store counter, so it has a build of
# its own, and its data is merged with the others
COV_BIN_WRAP := $(COV_DIR)/obj_wrap/Vtb

$(COV_BIN_WRAP): $(COV_SOURCES)
	@mkdir -p $(COV_DIR)/obj_wrap
	verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
	  -j $(JOBS) $(COV_OPT) --top-module tb -Mdir $(COV_DIR)/obj_wrap -DNB_TB_SEQ_W=$(ACHK_SEQ_W) \
	  -f dv/tb/tb.f $(COV_VLT) $(sort $(wildcard dv/sva/*.sv)) -o Vtb \
	  > $(COV_DIR)/build_wrap.log 2>&1 || { tail -40 $(COV_DIR)/build_wrap.log; exit 1; }

cov_bin = $(if $(filter achk_wrap,$(call cov_field,$(1),1)),$(COV_BIN_WRAP),$(COV_BIN))

# ----------------------------------------------------------------------------
# One run per test
# ----------------------------------------------------------------------------
# $(call cov_run,binary,name.mode.seed,data file)
cov_run = $(1) +TEST=$(call cov_field,$(2),1) +MODE=$(call cov_field,$(2),2) \
            +verilator+seed+$(call cov_field,$(2),3) +verilator+coverage+file+$(3)

# A run that fails leaves no data file behind, so the merge step sees it.
define cov_judge
	if [ $$rc -eq 0 ] && grep -q '^PASS' $(2).log; then \
	  mv $(1).part $(1); echo "PASS $(3)"; \
	else \
	  rm -f $(1).part; echo "FAIL $(3) (see $(2).log)"; exit 1; \
	fi
endef

$(COV_DIR)/run/%.dat: $(COV_BIN) $(COV_BIN_WRAP)
	@mkdir -p $(COV_DIR)/run
	@rm -f $@
	@rc=0; $(call cov_run,$(call cov_bin,$*),$*,$@.part) > $(COV_DIR)/run/$*.log 2>&1 || rc=$$?; \
	 $(call cov_judge,$@,$(COV_DIR)/run/$*,$*)

# Data of a Verilator run that make test has not left behind
$(BUILD)/test/vl.%.dat: $(COV_BIN)
	@mkdir -p $(BUILD)/test
	@rm -f $@
	@rc=0; $(call cov_run,$(COV_BIN),$*,$@.part) > $(BUILD)/test/vl.$*.log 2>&1 || rc=$$?; \
	 $(call cov_judge,$@,$(BUILD)/test/vl.$*,vl.$*)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------
coverage: $(COV_BIN) $(COV_BIN_WRAP)
	@test -n "$(strip $(COV_TESTS))" || { echo "coverage: no tests listed"; exit 1; }
	@rm -rf $(COV_DIR)/run
	@$(MAKE) --no-print-directory -f $(COV_MK) -k -j$(JOBS) BUILD=$(BUILD) ACHK_SEQ_W=$(ACHK_SEQ_W) $(COV_DATA) || true
	@missing=0; for f in $(COV_DATA); do [ -f $$f ] || missing=$$((missing + 1)); done; \
	 test $$missing -eq 0 || { echo "coverage: $$missing of $(words $(COV_DATA)) runs failed"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DATA)
	@rc=0; python3 dv/coverage/cov_summary.py $(COV_DIR)/merged.dat --files 'rtl/*.v' \
	   --exclude $(COV_EXCL) --target $(COV_TARGET) --missed $(COV_DIR)/missed.txt || rc=$$?; \
	 if [ $$rc -eq 2 ] && $(COV_KNOWN_ROWS) | grep -q 'coverage below $(COV_TARGET)%'; then \
	   echo "coverage: below $(COV_TARGET)%, listed in $(COV_KNOWN)"; \
	 elif [ $$rc -ne 0 ]; then \
	   echo "coverage: FAIL"; exit 1; \
	 fi
	@echo "Unhit points: $(COV_DIR)/missed.txt"
