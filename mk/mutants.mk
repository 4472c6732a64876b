# ============================================================================
# mutants.mk : one-line RTL mutants against the unit tests
# ============================================================================

MUTANT_DIR     := $(BUILD)/mutants
MUTANT_TABLE   := dv/mutants/table.rst
MUTANT_PY      := $(PYTHON) scripts/mutants.py
MUTANT_SCRIPTS := scripts/mutants.py scripts/mutant_tests.sh
MUTANT_COMMIT   = $$(cat $(MUTANT_DIR)/head)
MUTANT_IDS     ?=
MUTANT_JOBS    ?= 4
export MUTANT_TIMEOUT       ?= 900
export MUTANT_BUILD_TIMEOUT ?= 1800

.PHONY: mutants mutants-ci mutants-record mutants-draw mutants-head

# ----------------------------------------------------------------------------
# Rows of the committed table
# ----------------------------------------------------------------------------

# The commit under test, rewritten only when it changes
$(MUTANT_DIR)/head: mutants-head
	@mkdir -p $(@D)
	@git rev-parse HEAD | cmp -s - $@ || git rev-parse HEAD > $@

$(MUTANT_DIR)/rows.mk: $(MUTANT_DIR)/head scripts/mutants.py
	git show $(MUTANT_COMMIT):$(MUTANT_TABLE) | $(MUTANT_PY) rows > $@

# Read only for mutant goals, as it asks git for the commit
ifneq ($(filter mutants mutants-record $(MUTANT_DIR)/%,$(MAKECMDGOALS)),)
include $(MUTANT_DIR)/rows.mk
endif

mutant_tests = $(filter-out $(addprefix test-,$(XFAIL)),$(MUTANT_TESTS_$(1)))
mutant_unit  = $(or $(word 2,$(subst -, ,$(firstword $(MUTANT_TESTS_$(1))))),none)
mutant_base  = $(sort $(foreach row,$(MUTANT_ROWS),$(if $(filter $(1),$(call mutant_unit,$(row))), \
                 $(call mutant_tests,$(row)))))

# ----------------------------------------------------------------------------
# Copies and row stages
# ----------------------------------------------------------------------------

$(MUTANT_DIR)/base/.tree: $(MUTANT_DIR)/head
	rm -rf $(@D) && mkdir -p $(@D)
	set -o pipefail; git archive $(MUTANT_COMMIT) | tar -x -C $(@D)
	touch $@

# Unmutated tests of one unit, which every kill in the unit needs
$(MUTANT_DIR)/base-%.result: $(MUTANT_DIR)/base/.tree $(MUTANT_SCRIPTS)
	scripts/mutant_tests.sh $(MUTANT_DIR)/base $(call mutant_base,$*) > $@.part
	mv $@.part $@

# A copy at the commit with the row's line changed, or gone
$(MUTANT_DIR)/%.line: $(MUTANT_DIR)/base/.tree $(MUTANT_SCRIPTS)
	rm -rf $(MUTANT_DIR)/$* && mkdir -p $(MUTANT_DIR)/$*
	set -o pipefail; git archive $(MUTANT_COMMIT) | tar -x -C $(MUTANT_DIR)/$*
	$(MUTANT_PY) apply $(MUTANT_COMMIT) $* $(MUTANT_DIR)/$* > $@.part
	mv $@.part $@

# Proof script of the row, with the unmutated copy as gold
$(MUTANT_DIR)/%.proof: $(MUTANT_DIR)/%.line
	rm -rf $(MUTANT_DIR)/$*.eq && mkdir -p $(MUTANT_DIR)/$*.eq
	cd $(MUTANT_DIR)/$*.eq && ln -s ../base gold && ln -s ../$* gate && script=gold/dv/mutants/$*.ys && \
	if grep -qx gone ../$*.line || [ ! -f $$script ]; then echo none; \
	elif ! timeout -k 30 600 yosys -q -l yosys.log -s $$script > /dev/null 2>&1; then echo failed; \
	elif grep -q '^equiv_status -assert' $$script; then echo proved; \
	elif timeout -k 30 600 yosys-abc -c "read miter.aig; fold; strash; dprove" > abc.log 2>&1 && \
	  grep -q "Networks are equivalent" abc.log; then echo proved; \
	else echo failed; fi > ../$*.proof.part
	mv $@.part $@

# The row's result; a proved row is not simulated, and one that failed its proof is
$(MUTANT_DIR)/%.result: $(MUTANT_DIR)/%.proof
	base=$(MUTANT_DIR)/base-$(call mutant_unit,$*).result; \
	if grep -qx gone $(MUTANT_DIR)/$*.line; then echo gone; \
	elif grep -qx proved $<; then echo proved; \
	elif ! grep -qx passed $$base; then echo "not-run $$base $$(cat $$base)"; \
	else scripts/mutant_tests.sh $(MUTANT_DIR)/$* $(call mutant_tests,$*) | sed 's/^passed$$/survived/'; \
	fi > $@.part
	if grep -q '^killed' $@.part; then rm -rf $(MUTANT_DIR)/$*; fi
	mv $@.part $@

$(foreach row,$(MUTANT_ROWS),$(eval $(MUTANT_DIR)/$(row).result: $(MUTANT_DIR)/$(row).line $(MUTANT_DIR)/$(row).proof \
  $(MUTANT_DIR)/base-$(call mutant_unit,$(row)).result))

# ----------------------------------------------------------------------------
# Entry points
# ----------------------------------------------------------------------------

# Every row, or the rows named in MUTANT_IDS, in parallel under make -j
mutants: $(addprefix $(MUTANT_DIR)/,$(addsuffix .result,$(or $(MUTANT_IDS),$(MUTANT_ROWS))))
	$(MUTANT_PY) summary $(MUTANT_DIR) $(MUTANT_COMMIT) $(or $(MUTANT_IDS),$(MUTANT_ROWS))

mutants-ci:
	+$(MAKE) --no-print-directory -j $(MUTANT_JOBS) mutants MUTANT_IDS=

# Results and lines of the last run written into the table
mutants-record:
	$(MUTANT_PY) record $(MUTANT_DIR) $(MUTANT_ROWS)

# N new rows dealt over UNITS by weight ("tcp=2 rsm lib"), appended to the table
mutants-draw:
	$(if $(and $(N),$(UNITS)),,$(error mutants-draw needs N and UNITS))
	$(MUTANT_PY) draw $(N) "$(UNITS)" "$(filter-out $(XFAIL),$(TESTS))"
