# ============================================================================
# mutants.mk : one-line RTL faults against the unit tests
# ============================================================================

MUTANT_TABLE   := dv/mutants/table.tsv
MUTANT_SCRIPT  := python3 dv/mutants/mutate.py
MUTANT_DIR     := $(BUILD)/mutants
MUTANT_SEEDS   := 1 2 3
MUTANT_TIMEOUT := 120
MUTANT_EQUIV   := dv/mutants/equiv

# Rows whose tests run longest start first, the rest in table order
MUTANT_FIRST   := store_queue load_queue store_buffer replay
MUTANT_IDS     := $(shell awk -F'\t' -v first='$(MUTANT_FIRST)' \
                    'BEGIN { n = split(first, unit, " "); for (i = 1; i <= n; i++) rank["unit." unit[i]] = i } \
                     NR > 1 { print (($$8 in rank) ? rank[$$8] : n + 1), NR, $$1 }' $(MUTANT_TABLE) \
                    | sort -n -k1,1 -k2,2 | cut -d' ' -f3)
MUTANT_UNITS   := $(sort $(shell awk -F'\t' 'NR > 1 {sub(/^unit\./, "", $$8); print $$8}' $(MUTANT_TABLE)))
MUTANT_RESULTS := $(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(MUTANT_IDS)))
MUTANT_BASE    := $(addprefix $(MUTANT_DIR)/base/,$(addsuffix .result,$(MUTANT_UNITS)))

.PHONY: mutants

mutants:
	@rm -rf $(MUTANT_DIR)
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) $(MUTANT_BASE) || true
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(JOBS) $(MUTANT_RESULTS) || true
	@$(MUTANT_SCRIPT) report $(MUTANT_TABLE) $(MUTANT_DIR)

# ----------------------------------------------------------------------------
# Unmodified design
# ----------------------------------------------------------------------------
# The unmodified unit runs every seed that a mutant runs, so that no kill rests
# on a seed that the design itself fails
$(MUTANT_DIR)/base/%.result:
	@mkdir -p $(MUTANT_DIR)/base
	@st=PASS; detail=""; \
	 for seed in $(MUTANT_SEEDS); do \
	   rc=0; timeout $(MUTANT_TIMEOUT) $(call SIM_RUN,dv/unit/$*/$*.f,tb_$*,$$seed,$(call SIM_CACHE,$(MUTANT_DIR)/base/$*.model)) \
	     > $(MUTANT_DIR)/base/$*.seed$$seed.log 2>&1 || rc=$$?; \
	   if [ $$rc -ne 0 ] || ! grep -q '^PASS' $(MUTANT_DIR)/base/$*.seed$$seed.log; then st=FAIL; detail="$$detail seed $$seed"; fi; \
	 done; \
	 echo "$$st$$detail" > $@

# ----------------------------------------------------------------------------
# One mutant: apply, build check, then seeds until the test fails
# ----------------------------------------------------------------------------
# The build is checked by the open parser first, because the simulator
# exits 1 for a build error and for a failed test alike.
$(MUTANT_DIR)/%.result:
	@mkdir -p $(MUTANT_DIR)/$*
	@dir=$(MUTANT_DIR)/$*; \
	 if ! $(MUTANT_SCRIPT) apply $(MUTANT_TABLE) $* $$dir > $$dir/apply.log 2>&1; then \
	   echo "STALE line" > $@; exit 0; fi; \
	 unit=$$(cat $$dir/unit); \
	 if ! slang -q -f $$dir/$$unit.f --top tb_$$unit > $$dir/build.log 2>&1; then \
	   echo "NOBUILD" > $@; exit 0; fi; \
	 st=SURVIVED; detail="seeds $(MUTANT_SEEDS)"; \
	 for seed in $(MUTANT_SEEDS); do \
	   rc=0; timeout $(MUTANT_TIMEOUT) $(call SIM_RUN,$$dir/$$unit.f,tb_$$unit,$$seed,$(call SIM_CACHE,$$dir/model)) \
	     > $$dir/seed$$seed.log 2>&1 || rc=$$?; \
	   if [ $$rc -eq 124 ]; then st=TIMEOUT; detail="seed $$seed"; break; fi; \
	   if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$dir/seed$$seed.log; then st=KILLED; detail="seed $$seed"; break; fi; \
	 done; \
	 if [ $$st = SURVIVED ] && [ -f $(MUTANT_EQUIV)/$*.eqy ]; then \
	   sed -e "s|@GOLD@|$(abspath rtl)|g" -e "s|@GATE@|$(abspath $(MUTANT_DIR))/$*/rtl|g" \
	     $(MUTANT_EQUIV)/$*.eqy > $$dir/equiv.eqy; \
	   if (cd $$dir && eqy -f equiv.eqy > equiv.log 2>&1) && grep -q 'DONE (PASS, rc=0)' $$dir/equiv.log; then \
	     st=EQUIVALENT; detail="proved by eqy"; fi; \
	 fi; \
	 echo "$$st $$detail" > $@
