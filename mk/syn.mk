# ============================================================================
# syn.mk : synthesis, timing and layout through the stock flow
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
FLOW_HOME  ?= /opt/orfs/flow
SYN_CORES  ?= 4
UNIT       ?=

SYN_FLOW    = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(SYN_CORES)

# syn_timing(design, stage)
define syn_timing
	$(SYN_FLOW) DESIGN_NAME=$(1) EL_STAGE=$(2) RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	    RUN_LOG_NAME_STEM=el_timing_$(2) run
endef

.PHONY: synth synth-unit pnr syn-unit-check

syn-unit-check:
	@test -n "$(UNIT)" || { echo "syn: set UNIT, for example UNIT=el_act"; exit 1; }

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
synth:
	@for list in $$(sed -n 's/^-f[[:space:]]*//p' rtl/el_top.f); do \
	  test -f $$list || { echo "synth: $$list is missing, el_top cannot be built"; exit 1; }; \
	done
	$(SYN_FLOW) DESIGN_NAME=el_top synth
	$(call syn_timing,el_top,synth)
	$(SYN_FLOW) DESIGN_NAME=el_top RUN_SCRIPT=$(CURDIR)/syn/unit_slack.tcl \
	    RUN_LOG_NAME_STEM=el_unit_slack run

synth-unit: syn-unit-check
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) synth
	$(call syn_timing,$(UNIT),synth)

pnr: syn-unit-check
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) finish
	$(call syn_timing,$(UNIT),final)
