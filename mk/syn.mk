# ============================================================================
# syn.mk : synthesis, timing and layout through the stock flow
# ============================================================================

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
FLOW_HOME  ?= /opt/orfs/flow
SYN_CORES  ?= 2
UNIT       ?=

SYN_FLOW    = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=$(SYN_CORES)

# syn_timing(design, stage)
define syn_timing
	$(SYN_FLOW) DESIGN_NAME=$(1) EL_STAGE=$(2) RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	    RUN_LOG_NAME_STEM=el_timing_$(2) run
endef

# dfa_root_check(design): each el_dfa engine keeps its root write flops
define dfa_root_check
	$(SYN_FLOW) DESIGN_NAME=$(1) RUN_SCRIPT=$(CURDIR)/syn/dfa_root_check.tcl \
	    RUN_LOG_NAME_STEM=el_dfa_root_check run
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
	$(call dfa_root_check,el_top)
	$(call syn_timing,el_top,synth)
	$(SYN_FLOW) DESIGN_NAME=el_top RUN_SCRIPT=$(CURDIR)/syn/unit_slack.tcl \
	    RUN_LOG_NAME_STEM=el_unit_slack run

synth-unit: syn-unit-check
	$(SYN_FLOW) DESIGN_NAME=$(UNIT) synth
	$(if $(filter el_dfa,$(UNIT)),$(call dfa_root_check,el_dfa))
	$(call syn_timing,$(UNIT),synth)

# The whole block needs far more memory than the machine has
# (Synthesis and timing, section 6.1), so el_top is refused unless forced
PNR_DESIGN  = $(or $(UNIT),el_top)

pnr:
	@if [ "$(PNR_DESIGN)" = el_top ] && [ "$(PNR_TOP)" != 1 ]; then \
	  echo "pnr: el_top needs 730 to 970 GB to place and route, set PNR_TOP=1 to start it anyway"; \
	  exit 1; \
	fi
	$(SYN_FLOW) DESIGN_NAME=$(PNR_DESIGN) finish
	$(call syn_timing,$(PNR_DESIGN),final)
	$(SYN_FLOW) DESIGN_NAME=$(PNR_DESIGN) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	    RUN_LOG_NAME_STEM=el_pnr_report run

# ----------------------------------------------------------------------------
# Gate-level simulation of the routed el_evq
# ----------------------------------------------------------------------------
# The unit test runs on the routed netlist in Verilator with the platform's
# cell models; its ring checker is bound to RTL parameters and is left out.
# Icarus starts the same netlist from unknown flops and checks the control
# outputs in and after reset. Both need make pnr UNIT=el_evq first.
ASAP7_CELLS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
EVQ_NETLIST   = $(BUILD)/syn/results/asap7/el_evq/base/6_final.v
GL_BUILD      = $(BUILD)/gl

.PHONY: test-gl-evq test-gl-evq-reset

$(EVQ_NETLIST):
	@echo "gl: $@ is missing, run make pnr UNIT=el_evq first"; exit 1

$(GL_BUILD)/evq/Vtb_el_evq: $(EVQ_NETLIST) dv/unit/evq/tb_el_evq.sv mk/syn.mk
	mkdir -p $(GL_BUILD)/evq
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 \
	  -Irtl/include --Mdir $(GL_BUILD)/evq --timescale 1ns/1ps --top-module tb_el_evq \
	  --x-initial unique --x-assign unique \
	  $(ASAP7_CELLS) $(EVQ_NETLIST) dv/unit/evq/tb_el_evq.sv > $(GL_BUILD)/evq/build.log 2>&1 \
	  || { tail -20 $(GL_BUILD)/evq/build.log; exit 1; }

test-gl-evq: $(GL_BUILD)/evq/Vtb_el_evq
	$(GL_BUILD)/evq/Vtb_el_evq +verilator+rand+reset+2 +verilator+seed+11
	$(GL_BUILD)/evq/Vtb_el_evq +verilator+rand+reset+2 +verilator+seed+12 +errors

test-gl-evq-reset: $(EVQ_NETLIST) syn/tb_el_evq_reset.v
	mkdir -p $(GL_BUILD)
	iverilog -g2012 -o $(GL_BUILD)/evq_reset.vvp -s tb_el_evq_reset \
	  $(ASAP7_CELLS) $(EVQ_NETLIST) syn/tb_el_evq_reset.v
	vvp -n $(GL_BUILD)/evq_reset.vvp
