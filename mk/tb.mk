# ============================================================================
# tb.mk : testbench self-tests and top-level tests
# ============================================================================

TB_BUILD     := $(BUILD)/tb
TB_SEED      ?= 1
TB_FLAGS     := --binary --timing --assert -Wall -j 4 --x-assign unique --x-initial unique \
                --timescale 1ns/1ps \
                -Idv/tb -Idv/model -Idv/top
TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)
TB_IF        := dv/tb/el_clock_if.sv dv/tb/el_axis_if.sv dv/tb/el_axi_if.sv dv/tb/el_apb_if.sv
TB_PKG       := dv/tb/el_tb_pkg.sv
TB_SOURCES   := $(wildcard dv/tb/*.sv dv/tb/*.svh)

# ----------------------------------------------------------------------------
# Component self-tests
# ----------------------------------------------------------------------------

TB_SELFTESTS := axis dram apb
TB_ARGS_axis := +frame_file=dv/tests/cases/traces/inorder.hex

define tb_selftest
$(TB_BUILD)/selftest_$(1)/sim: $(TB_SOURCES) dv/top/el_selftest_$(1).sv
	$(VERILATOR) $(TB_FLAGS) --top-module el_selftest_$(1) --Mdir $(TB_BUILD)/selftest_$(1) \
	  -o sim $(TB_IF) $(TB_PKG) dv/top/el_selftest_$(1).sv

.PHONY: test-tb-$(1)
test-tb-$(1): $(TB_BUILD)/selftest_$(1)/sim
	$(TB_BUILD)/selftest_$(1)/sim $(TB_RUN_FLAGS) $(TB_ARGS_$(1))
endef

$(foreach name,$(TB_SELFTESTS),$(eval $(call tb_selftest,$(name))))

TESTS += $(addprefix tb-,$(TB_SELFTESTS))

# ----------------------------------------------------------------------------
# Reference model against Python re
# ----------------------------------------------------------------------------

TB_CASES    := dv/tests/cases/traces
TB_RULES    := $(TB_BUILD)/rules_basic/actions.hex
TB_MODEL    := $(wildcard dv/model/*.sv dv/model/*.svh)
TB_MODEL_TESTS := inorder span3

$(TB_RULES): $(TB_CASES)/basic.rules $(wildcard dv/rulec/*.py)
	$(PYTHON) dv/rulec/rulec.py --out $(TB_BUILD)/rules_basic --dfas 2 $<

$(TB_BUILD)/%.matches: $(TB_CASES)/%.pcap $(TB_CASES)/basic.rules dv/traces/expect_matches.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/expect_matches.py $< $(TB_CASES)/basic.rules --out $@

$(TB_BUILD)/selftest_model/sim: $(TB_SOURCES) $(TB_MODEL) dv/top/el_selftest_model.sv
	$(VERILATOR) $(TB_FLAGS) --top-module el_selftest_model --Mdir $(TB_BUILD)/selftest_model \
	  -o sim $(TB_IF) $(TB_PKG) dv/model/el_model_pkg.sv dv/top/el_selftest_model.sv

define tb_model_test
.PHONY: test-tb-model-$(1)
test-tb-model-$(1): $(TB_BUILD)/selftest_model/sim $(TB_RULES) $(TB_BUILD)/$(1).matches
	$(TB_BUILD)/selftest_model/sim $(TB_RUN_FLAGS) +rules=$(TB_BUILD)/rules_basic +dfas=2 \
	  +frames=$(TB_CASES)/$(1).hex +matches=$(TB_BUILD)/$(1).matches
endef

$(foreach name,$(TB_MODEL_TESTS),$(eval $(call tb_model_test,$(name))))

TESTS += $(addprefix tb-model-,$(TB_MODEL_TESTS))

# ----------------------------------------------------------------------------
# Top-level tests
# ----------------------------------------------------------------------------

# Bound checkers that run at the top level as well
TB_TOP_CHECKERS := dv/checkers/el_top_bind.vlt dv/checkers/el_hs_chk.sv dv/checkers/el_pbuf_chk.sv \
                   dv/checkers/el_disp_chk.sv dv/checkers/el_disp_free_chk.sv \
                   dv/checkers/el_fcache_epoch_chk.sv dv/checkers/el_dfa_chk.sv \
                   dv/checkers/el_pbuf_free_chk.sv dv/checkers/el_pbuf_rel_chk.sv \
                   dv/checkers/el_pbuf_bind.sv
TB_TOP_SOURCES := $(TB_IF) $(TB_PKG) dv/model/el_model_pkg.sv dv/tb/el_top_chk.sv \
                  dv/top/el_tb_top.sv $(TB_TOP_CHECKERS)
TB_GEN         := $(PYTHON) dv/traces/gen_traces.py --no-pcap

TB_TOP_RTL     := rtl/el_top.f $(wildcard rtl/*.f rtl/*/*.v rtl/include/*.vh)

$(TB_BUILD)/top/sim: $(TB_SOURCES) $(TB_MODEL) dv/top/el_tb_top.sv $(wildcard dv/top/*.svh) $(TB_TOP_RTL) \
    $(TB_TOP_CHECKERS)
	mkdir -p $(TB_BUILD)/top
	$(VERILATOR) $(TB_FLAGS) --top-module el_tb_top --Mdir $(TB_BUILD)/top -o sim \
	  -f rtl/el_top.f $(TB_TOP_SOURCES)

$(TB_BUILD)/rules_one/actions.hex: $(TB_CASES)/basic.rules
	$(PYTHON) dv/rulec/rulec.py --out $(TB_BUILD)/rules_one --dfas 1 $<

$(TB_BUILD)/cache.hex $(TB_BUILD)/cache.pcap &: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_traces.py --out $(TB_BUILD)/cache --seed 11 --flows 2600 --udp 0.2 \
	  --bytes 300 --segment-low 100 --segment-high 300 --patterns attack ab12cd --matches 1 --span 2

$(TB_BUILD)/target.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/target --seed 12 --mix --flows 4096 --frames 12000 --ipv6 0.3 \
	  --vlans 0

TB_TOP   := $(TB_BUILD)/top/sim $(TB_RUN_FLAGS)
TB_BASIC := $(TB_TOP) +rules=$(TB_BUILD)/rules_basic

.PHONY: test-top-inorder test-top-span3 test-top-blocked test-top-cache test-top-reset \
        test-top-target1 test-top-target2

test-top-inorder: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_BASIC) +test=trace +frames=$(TB_CASES)/inorder.hex +dump=$(TB_BUILD)/inorder.egress
	$(PYTHON) dv/traces/tshark_check.py $(TB_CASES)/inorder.pcap $(TB_BUILD)/inorder.egress \
	  $(TB_CASES)/basic.rules

test-top-span3: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_BASIC) +test=trace +frames=$(TB_CASES)/span3.hex +dump=$(TB_BUILD)/span3.egress
	$(PYTHON) dv/traces/tshark_check.py $(TB_CASES)/span3.pcap $(TB_BUILD)/span3.egress \
	  $(TB_CASES)/basic.rules

test-top-blocked: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_BASIC) +test=trace +frames=$(TB_CASES)/blocked.hex +dump=$(TB_BUILD)/blocked.egress
	$(PYTHON) dv/traces/tshark_check.py $(TB_CASES)/blocked.pcap $(TB_BUILD)/blocked.egress \
	  $(TB_CASES)/basic.rules

test-top-cache: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cache.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cache.hex +limit=8000000 \
	  +dump=$(TB_BUILD)/cache.egress
	$(PYTHON) dv/traces/tshark_check.py $(TB_BUILD)/cache.pcap $(TB_BUILD)/cache.egress \
	  $(TB_CASES)/basic.rules

test-top-reset: $(TB_BUILD)/top/sim $(TB_RULES)
	$(TB_BASIC) +test=reset +frames=$(TB_CASES)/inorder.hex

test-top-target1: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_one/actions.hex $(TB_BUILD)/target.hex
	$(TB_TOP) +test=target1 +rules=$(TB_BUILD)/rules_one +dfas=1 +frames=$(TB_BUILD)/target.hex \
	  +window=200000 +limit=2000000

# Target 2 on the 256-rule set in four DFAs, measured after the flow setup
TB_TARGET2_ARGS := +test=target2 +rules=$(TB_BUILD)/rules_wide4 +dfas=4 \
                   +frames=$(TB_BUILD)/target.hex +window=20000 +limit=2000000

test-top-target2: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_wide4/actions.hex $(TB_BUILD)/target.hex
	$(TB_TOP) $(TB_TARGET2_ARGS)

# Target 2 at a second timing seed, run in CI beside the first
.PHONY: test-top-target2-seed5
test-top-target2-seed5: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_wide4/actions.hex $(TB_BUILD)/target.hex
	$(TB_BUILD)/top/sim +verilator+rand+reset+2 +verilator+seed+5 $(TB_TARGET2_ARGS)

# Target 2 at timing seeds 1 to 8, one figure a seed
TB_TARGET2_SEEDS := 1 2 3 4 5 6 7 8

.PHONY: test-top-target2-seeds
test-top-target2-seeds: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_wide4/actions.hex $(TB_BUILD)/target.hex
	@status=0; for seed in $(TB_TARGET2_SEEDS); do \
	  $(TB_BUILD)/top/sim +verilator+rand+reset+2 +verilator+seed+$$seed $(TB_TARGET2_ARGS) \
	    > $(TB_BUILD)/target2_seed$$seed.log 2>&1 || status=1; \
	  echo "target 2, seed $$seed: $$(grep -o '[0-9.]* bytes per cycle per engine' \
	    $(TB_BUILD)/target2_seed$$seed.log || echo 'no figure'), \
	    $$(grep -o '^PASS.*\|^FAIL.*' $(TB_BUILD)/target2_seed$$seed.log | head -1)"; \
	done; exit $$status

# ----------------------------------------------------------------------------
# Reassembly, teardown, aging and table tests
# ----------------------------------------------------------------------------

TB_CASE_GEN := $(PYTHON) dv/traces/gen_cases.py
TB_TSHARK   := $(PYTHON) dv/traces/tshark_check.py
TB_PATTERNS := --patterns attack ab12cd ab77cd

# counter indexes compared beside the default set
TB_FLOW_INSERT     := 12
TB_FLOW_KICKOUT    := 13
TB_TABLE_FULL      := 14
TB_FLOW_AGED       := 16
TB_HOLD_TIMEOUT    := 22
TB_DROP_TABLE_FULL := 31

$(TB_BUILD)/cases/%.hex: dv/traces/gen_cases.py dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)/cases
	$(TB_CASE_GEN) $* --out $(TB_BUILD)/cases/$*

$(TB_BUILD)/target3.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/target3 --seed 13 --mix --flows 4096 --frames 16000 --ipv6 0.3 \
	  --vlans 0 --reorder 0.05 --displace 4 --duplicate 0.01

$(TB_BUILD)/reorder.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_traces.py --out $(TB_BUILD)/reorder --seed 21 --flows 48 --udp 0.15 \
	  --bytes 1500 $(TB_PATTERNS) --matches 3 --span 2 --reorder 0.1 --displace 4 --duplicate 0.03 \
	  --overlap 0.06 --conflict 0 --reply 0.2

$(TB_BUILD)/wrap.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_traces.py --out $(TB_BUILD)/wrap --seed 22 --flows 24 --udp 0 \
	  --bytes 2400 $(TB_PATTERNS) --matches 4 --span 3 --segment-low 2 --segment-high 300 --wrap \
	  --reorder 0.1 --displace 4 --duplicate 0.03 --overlap 0.05 --conflict 0

$(TB_BUILD)/overlap.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/overlap --seed 23 --flows 40 --udp 0.1 --bytes 1500 $(TB_PATTERNS) \
	  --matches 3 --span 3 --segment-low 20 --segment-high 200 --reorder 0.15 --displace 4 \
	  --duplicate 0.03 --overlap 0.15 --conflict 0.5

# seed 41 sends a conflicting segment to a flow that holds eight segments
$(TB_BUILD)/overlap-full.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/overlap-full --seed 41 --flows 40 --udp 0.1 --bytes 1500 \
	  $(TB_PATTERNS) --matches 3 --span 3 --segment-low 20 --segment-high 200 --reorder 0.15 \
	  --displace 4 --duplicate 0.03 --overlap 0.15 --conflict 0.5

$(TB_BUILD)/loss.hex $(TB_BUILD)/loss.pcap &: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_traces.py --out $(TB_BUILD)/loss --seed 24 --flows 32 --udp 0 \
	  --bytes 1500 $(TB_PATTERNS) --matches 3 --span 2 --loss 0.04 --reorder 0.05 --displace 4 \
	  --duplicate 0.01 --phase-fin

TB_TIMERS := +tick_div=16 +sweep_rate=1

.PHONY: test-top-target3 test-top-reserve test-top-reorder test-top-wrap test-top-overlap \
        test-top-loss test-top-span3-retx test-top-evict test-top-synreuse test-top-race \
        test-top-race-drop test-top-teardown test-top-aging test-top-tablefull \
        test-top-tablefull-drop test-top-kickout test-top-rstsyn test-top-forged test-top-axierr \
        test-top-inorder-conflict test-top-rstwindow test-top-race-many test-top-race-edge \
        test-top-race-edge-drop test-top-duplicate test-top-finhold test-top-finhold-drop \
        test-top-overlap-full test-top-loss-drop test-top-overlap-fwd

test-top-target3: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_one/actions.hex $(TB_BUILD)/target3.hex
	$(TB_TOP) +test=target3 +rules=$(TB_BUILD)/rules_one +dfas=1 +frames=$(TB_BUILD)/target3.hex \
	  +blocks=32768 +window=200000 +limit=2000000

test-top-reserve: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/reserve.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/reserve.hex +line_rate \
	  +dump=$(TB_BUILD)/reserve.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/reserve.pcap $(TB_BUILD)/reserve.egress $(TB_CASES)/basic.rules

test-top-reorder: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/reorder.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/reorder.hex +dump=$(TB_BUILD)/reorder.egress
	$(TB_TSHARK) $(TB_BUILD)/reorder.pcap $(TB_BUILD)/reorder.egress $(TB_CASES)/basic.rules

test-top-wrap: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/wrap.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/wrap.hex +dump=$(TB_BUILD)/wrap.egress
	$(TB_TSHARK) $(TB_BUILD)/wrap.pcap $(TB_BUILD)/wrap.egress $(TB_CASES)/basic.rules

test-top-overlap: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/overlap.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/overlap.hex

test-top-overlap-fwd: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/overlap.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/overlap.hex +policy=20

test-top-overlap-full: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/overlap-full.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/overlap-full.hex

test-top-loss: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/loss.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/loss.hex +tick_div=100 +hold_timeout=1500 \
	  +sweep_rate=1 +after0=hold +compare=$(TB_HOLD_TIMEOUT) +dump=$(TB_BUILD)/loss.egress
	$(TB_TSHARK) $(TB_BUILD)/loss.pcap $(TB_BUILD)/loss.egress $(TB_CASES)/basic.rules --gaps skip \
	  --hold-limit 8

test-top-loss-drop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/loss.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/loss.hex +tick_div=100 +hold_timeout=1500 \
	  +sweep_rate=1 +after0=hold +policy=10 +compare=$(TB_HOLD_TIMEOUT)

test-top-finhold: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/finhold.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/finhold.hex $(TB_TIMERS) +hold_timeout=1000 \
	  +after0=hold +compare=$(TB_HOLD_TIMEOUT) +dump=$(TB_BUILD)/finhold.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/finhold.pcap $(TB_BUILD)/finhold.egress $(TB_CASES)/basic.rules \
	  --gaps skip

test-top-finhold-drop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/finhold.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/finhold.hex $(TB_TIMERS) +hold_timeout=1000 \
	  +after0=hold +policy=10 +compare=$(TB_HOLD_TIMEOUT)

test-top-span3-retx: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/span3.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/span3.hex

test-top-inorder-conflict: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/inorder-conflict.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/inorder-conflict.hex

test-top-rstwindow: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/rstwindow.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/rstwindow.hex +dump=$(TB_BUILD)/rstwindow.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/rstwindow.pcap $(TB_BUILD)/rstwindow.egress $(TB_CASES)/basic.rules

test-top-duplicate: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/duplicate.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/duplicate.hex +line_rate \
	  +dump=$(TB_BUILD)/duplicate.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/duplicate.pcap $(TB_BUILD)/duplicate.egress $(TB_CASES)/basic.rules

test-top-evict: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/evict.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/evict.hex +latency=150 +jitter=80 \
	  +limit=8000000 +dump=$(TB_BUILD)/evict.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/evict.pcap $(TB_BUILD)/evict.egress $(TB_CASES)/basic.rules

test-top-synreuse: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/synreuse.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/synreuse.hex +dump=$(TB_BUILD)/synreuse.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/synreuse.pcap $(TB_BUILD)/synreuse.egress $(TB_CASES)/basic.rules \
	  --gaps end

test-top-rstsyn: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/rstsyn.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/rstsyn.hex +dump=$(TB_BUILD)/rstsyn.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/rstsyn.pcap $(TB_BUILD)/rstsyn.egress $(TB_CASES)/basic.rules \
	  --gaps end

test-top-race: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/race.hex
	$(TB_BASIC) +test=race +frames=$(TB_BUILD)/cases/race.hex $(TB_TIMERS) +hold_timeout=500 \
	  +compare=$(TB_HOLD_TIMEOUT)

test-top-race-drop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/race.hex
	$(TB_BASIC) +test=race +frames=$(TB_BUILD)/cases/race.hex $(TB_TIMERS) +hold_timeout=500 \
	  +policy=10 +compare=$(TB_HOLD_TIMEOUT)

# The 96 holds are stored one after another, about 15,000 cycles, so the timeout is
# longer than that and the first flows' timeouts fall after the setup
test-top-race-many: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/race-edge.hex
	$(TB_BASIC) +test=race +frames=$(TB_BUILD)/cases/race-edge.hex $(TB_TIMERS) +hold_timeout=2000 \
	  +compare=$(TB_HOLD_TIMEOUT)

# one flow calibrates the timeout delay; the other fillers bracket it over 8,192 cycles
test-top-race-edge: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/race-edge.hex
	$(TB_BASIC) +test=race +frames=$(TB_BUILD)/cases/race-edge.hex $(TB_TIMERS) +hold_timeout=1000 \
	  +race_edge=8192 +compare=$(TB_HOLD_TIMEOUT)

test-top-race-edge-drop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/race-edge.hex
	$(TB_BASIC) +test=race +frames=$(TB_BUILD)/cases/race-edge.hex $(TB_TIMERS) +hold_timeout=1000 \
	  +race_edge=8192 +policy=10 +compare=$(TB_HOLD_TIMEOUT)

test-top-teardown: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/teardown.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/teardown.hex +dump=$(TB_BUILD)/teardown.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/teardown.pcap $(TB_BUILD)/teardown.egress $(TB_CASES)/basic.rules

test-top-aging: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/aging.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/aging.hex $(TB_TIMERS) +idle_timeout=1000 \
	  +after0=age +dump=$(TB_BUILD)/aging.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/aging.pcap $(TB_BUILD)/aging.egress $(TB_CASES)/basic.rules \
	  --phases $(TB_BUILD)/cases/aging.json --restart-phase 1

test-top-tablefull: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/tablefull.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/tablefull.hex +before1=fill \
	  +compare=$(TB_TABLE_FULL),$(TB_DROP_TABLE_FULL) +dump=$(TB_BUILD)/tablefull.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/tablefull.pcap $(TB_BUILD)/tablefull.egress \
	  $(TB_CASES)/basic.rules --phases $(TB_BUILD)/cases/tablefull.json --refused-phase 1

test-top-tablefull-drop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/tablefull.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/tablefull.hex +before1=fill +policy=2 \
	  +after1=refused +compare=$(TB_TABLE_FULL),$(TB_DROP_TABLE_FULL) \
	  +dump=$(TB_BUILD)/tablefull-drop.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/tablefull.pcap $(TB_BUILD)/tablefull-drop.egress \
	  $(TB_CASES)/basic.rules --phases $(TB_BUILD)/cases/tablefull.json --refused-phase 1 \
	  --refused-drop

test-top-kickout: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/kickout.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/kickout.hex +before0=kick \
	  +compare=$(TB_FLOW_INSERT),$(TB_FLOW_KICKOUT) +dump=$(TB_BUILD)/kickout.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/kickout.pcap $(TB_BUILD)/kickout.egress $(TB_CASES)/basic.rules

test-top-forged: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/forged.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/forged.hex $(TB_TIMERS) +hold_timeout=300 \
	  +hold_window=8192 +after0=hold +compare=$(TB_HOLD_TIMEOUT)

test-top-axierr: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/axierr.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/axierr.hex +before1=sigerr +after1=error0 \
	  +before3=blockerr +after3=error1

# ----------------------------------------------------------------------------
# Default table size
# ----------------------------------------------------------------------------

# FLOWS_LOG2 = 20 needs its own simulator; the sparse DRAM model holds only
# the words written, so the 16 MiB signature clear stays small.
$(TB_BUILD)/top20/sim: $(TB_SOURCES) $(TB_MODEL) dv/top/el_tb_top.sv $(wildcard dv/top/*.svh) $(TB_TOP_RTL) \
    $(TB_TOP_CHECKERS)
	mkdir -p $(TB_BUILD)/top20
	$(VERILATOR) $(TB_FLAGS) --top-module el_tb_top -GFLOWS_LOG2=20 --Mdir $(TB_BUILD)/top20 -o sim \
	  -f rtl/el_top.f $(TB_TOP_SOURCES)

.PHONY: test-top-flows20 test-top-flows20-inorder
test-top-flows20: $(TB_BUILD)/top20/sim $(TB_RULES) $(TB_BUILD)/reorder.hex
	$(TB_BUILD)/top20/sim $(TB_RUN_FLAGS) +rules=$(TB_BUILD)/rules_basic +test=trace \
	  +frames=$(TB_BUILD)/reorder.hex +limit=8000000

test-top-flows20-inorder: $(TB_BUILD)/top20/sim $(TB_RULES)
	$(TB_BUILD)/top20/sim $(TB_RUN_FLAGS) +rules=$(TB_BUILD)/rules_basic +test=trace \
	  +frames=$(TB_CASES)/inorder.hex +limit=8000000

TB_TOP_TESTS := top-inorder top-span3 top-blocked top-cache top-reset top-target1 top-target2 \
                top-target2-seed5 \
                top-target3 top-reserve top-reorder top-wrap top-overlap top-loss \
                top-span3-retx top-evict top-synreuse top-rstsyn top-race top-race-drop \
                top-teardown top-aging top-tablefull top-tablefull-drop top-kickout top-forged \
                top-axierr top-inorder-conflict top-rstwindow top-flows20 top-flows20-inorder \
                top-race-many top-race-edge top-race-edge-drop top-duplicate top-finhold \
                top-finhold-drop top-overlap-full top-loss-drop top-overlap-fwd
TESTS += $(TB_TOP_TESTS)

# Top-level tests still failing stay known failures.
TB_TOP_PASSING := top-inorder top-span3 top-blocked top-cache top-reset top-synreuse top-rstsyn \
                  top-race top-race-drop top-teardown top-tablefull top-kickout top-forged \
                  top-evict top-flows20-inorder top-tablefull-drop top-target1 top-aging top-rstwindow \
                  top-race-edge-drop top-span3-retx top-duplicate top-target3 top-race-many \
                  top-race-edge top-inorder-conflict top-reorder top-wrap \
                  top-flows20 top-target2 top-target2-seed5 top-overlap top-loss top-finhold \
                  top-finhold-drop top-reserve top-loss-drop top-axierr top-overlap-fwd top-overlap-full
XFAIL += $(filter-out $(TB_TOP_PASSING),$(TB_TOP_TESTS))

# ----------------------------------------------------------------------------
# Evasion and block ordering tests
# ----------------------------------------------------------------------------

.PHONY: test-top-dropmark test-top-dropmark-hold test-top-findata test-top-findata-fwd \
        test-top-keepfwd test-top-synblock test-top-blockburst test-top-synpending \
        test-top-synackisn test-top-retxdrop test-top-retxdrop-partial test-top-retxdrop-old \
        test-top-retxfwd-partial test-top-retxdrop-partial-mix test-top-retxdrop-partial-many \
        test-top-retxdrop-partial-held \
        test-top-retxdrop-partial-chain test-top-retxdrop-partial-late \
        test-top-retxdrop-partial-end test-top-retxblock-partial test-top-retxdrop-partial-synless

test-top-dropmark: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/dropmark.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/dropmark.hex +line_rate +after0=drain

test-top-dropmark-hold: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/dropmark-hold.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/dropmark-hold.hex $(TB_TIMERS) \
	  +hold_timeout=1000 +policy=10 +after0=hold +after1=drain +compare=$(TB_HOLD_TIMEOUT)

test-top-findata: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/findata.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/findata.hex

test-top-findata-fwd: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/findata.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/findata.hex +policy=20

test-top-keepfwd: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/keepfwd.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/keepfwd.hex +policy=20

test-top-synblock: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/synblock.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/synblock.hex +after0=wait20000 \
	  +after1=wait5000 +dump=$(TB_BUILD)/synblock.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/synblock.pcap $(TB_BUILD)/synblock.egress $(TB_CASES)/basic.rules

# The SYN is classified before the block verdict ahead of it. Nothing of
# the first phase leaves, so the second waits for the verdicts instead of a drain.
test-top-synpending: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/synpending.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/synpending.hex +after0=wait20000

test-top-synackisn: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/synackisn.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/synackisn.hex +after0=drain

# the blocked frames leave nothing at egress, so the last phase waits for their drops
test-top-blockburst: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockburst.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/blockburst.hex +line_rate +after1=wait20000 \
	  +dump=$(TB_BUILD)/blockburst.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/blockburst.pcap $(TB_BUILD)/blockburst.egress \
	  $(TB_CASES)/basic.rules

# A retransmission follows each rule-dropped frame at once and is
# classified before the drop mark reaches the context.
test-top-retxdrop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/retxdrop.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop.hex +after0=wait20000

test-top-retxdrop-partial: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/retxdrop-partial.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial.hex +after0=wait20000

# The copies of forwarded bytes behind the pending verdict are dropped, and the
# same copies sent after the wait are forwarded.
test-top-retxdrop-old: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/retxdrop-old.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-old.hex +after0=wait20000

# Partial copies right behind forwarded frames, with the next segment and the FINs
# right behind each copy. tshark supplies the expected egress bytes as well.
test-top-retxfwd-partial: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/retxfwd-partial.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxfwd-partial.hex \
	  +dump=$(TB_BUILD)/retxfwd-partial.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/retxfwd-partial.pcap $(TB_BUILD)/retxfwd-partial.egress \
	  $(TB_CASES)/basic.rules

# 48 flows: copies behind pending drops and forwarded frames among plain traffic
test-top-retxdrop-partial-mix: $(TB_BUILD)/top/sim $(TB_RULES) \
    $(TB_BUILD)/cases/retxdrop-partial-mix.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial-mix.hex +line_rate \
	  +after0=wait20000

test-top-retxdrop-partial-many: $(TB_BUILD)/top/sim $(TB_RULES) \
    $(TB_BUILD)/cases/retxdrop-partial-many.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial-many.hex +line_rate \
	  +after0=wait20000

test-top-retxdrop-partial-held: $(TB_BUILD)/top/sim $(TB_RULES) \
    $(TB_BUILD)/cases/retxdrop-partial-held.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial-held.hex +after0=wait20000

test-top-retxdrop-partial-chain: $(TB_BUILD)/top/sim $(TB_RULES) \
    $(TB_BUILD)/cases/retxdrop-partial-chain.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial-chain.hex +after0=wait20000

test-top-retxdrop-partial-late: $(TB_BUILD)/top/sim $(TB_RULES) \
    $(TB_BUILD)/cases/retxdrop-partial-late.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial-late.hex +after0=wait20000

test-top-retxdrop-partial-end: $(TB_BUILD)/top/sim $(TB_RULES) \
    $(TB_BUILD)/cases/retxdrop-partial-end.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial-end.hex +after0=wait20000

test-top-retxblock-partial: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/retxblock-partial.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxblock-partial.hex +after0=wait20000

test-top-retxdrop-partial-synless: $(TB_BUILD)/top/sim $(TB_RULES) \
    $(TB_BUILD)/cases/retxdrop-partial-synless.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/retxdrop-partial-synless.hex \
	  +after0=wait20000

TB_EVASION_TESTS := top-dropmark top-dropmark-hold top-findata top-findata-fwd top-keepfwd \
                    top-synblock top-blockburst top-synpending top-synackisn top-retxdrop \
                    top-retxdrop-partial top-retxdrop-old top-retxfwd-partial \
                    top-retxdrop-partial-mix top-retxdrop-partial-many top-retxdrop-partial-held \
                    top-retxdrop-partial-chain top-retxdrop-partial-late \
                    top-retxdrop-partial-end top-retxblock-partial top-retxdrop-partial-synless
TESTS += $(TB_EVASION_TESTS)

# ----------------------------------------------------------------------------
# Load tests
# ----------------------------------------------------------------------------

$(TB_BUILD)/top/sim $(TB_BUILD)/top20/sim: dv/top/el_tb_load.svh

# the reserve trace must finish within 1.25 times its scan bound
test-top-reserve-rate: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/reserve.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/reserve.hex +line_rate +scan_bound=125

# new flows into a full table at the minimum-frame rate, under either table-full policy
test-top-flood: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/flood.hex
	$(TB_BASIC) +test=flood +frames=$(TB_BUILD)/cases/flood.hex +limit=12000000 \
	  +compare=$(TB_TABLE_FULL),$(TB_DROP_TABLE_FULL) +dump=$(TB_BUILD)/flood.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/flood.pcap $(TB_BUILD)/flood.egress $(TB_CASES)/basic.rules \
	  --phases $(TB_BUILD)/cases/flood.json --refused-phase 1

test-top-flood-drop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/flood.hex
	$(TB_BASIC) +test=flood +frames=$(TB_BUILD)/cases/flood.hex +limit=12000000 +policy=2 \
	  +compare=$(TB_TABLE_FULL),$(TB_DROP_TABLE_FULL) +dump=$(TB_BUILD)/flood-drop.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/flood.pcap $(TB_BUILD)/flood-drop.egress \
	  $(TB_CASES)/basic.rules --phases $(TB_BUILD)/cases/flood.json --refused-phase 1 \
	  --refused-drop

.PHONY: test-top-reserve-rate test-top-flood test-top-flood-drop
TESTS += top-reserve-rate top-flood top-flood-drop
XFAIL += top-reserve-rate

# Coverage closure tests
# ----------------------------------------------------------------------------

$(TB_BUILD)/rules_three/actions.hex: $(TB_CASES)/basic.rules $(wildcard dv/rulec/*.py)
	$(PYTHON) dv/rulec/rulec.py --out $(TB_BUILD)/rules_three --dfas 3 $<

.PHONY: test-top-encap test-top-errors test-top-errors-fwd test-top-overflow test-top-dfa3 \
        test-top-overlap-full-fwd test-top-overlap-kinds test-top-overlap-kinds-fwd

test-top-encap: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/encap.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/encap.hex

test-top-errors: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/errors.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/errors.hex

test-top-errors-fwd: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/errors.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/errors.hex +policy=1

test-top-overflow: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/overflow.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/overflow.hex

test-top-dfa3: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_three/actions.hex
	$(TB_TOP) +test=trace +rules=$(TB_BUILD)/rules_three +dfas=3 +frames=$(TB_CASES)/span3.hex

test-top-overlap-full-fwd: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/overlap-full.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/overlap-full.hex +policy=20

test-top-overlap-kinds: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/overlapkinds.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/overlapkinds.hex

test-top-overlap-kinds-fwd: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/overlapkinds.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/overlapkinds.hex +policy=20

TB_CLOSURE_TESTS := top-encap top-errors top-errors-fwd top-overflow top-dfa3 top-overlap-full-fwd \
                    top-overlap-kinds top-overlap-kinds-fwd
TESTS += $(TB_CLOSURE_TESTS)
TB_CLOSURE_PASSING := top-encap top-errors top-errors-fwd top-overflow top-dfa3 top-overlap-full-fwd \
                      top-overlap-kinds top-overlap-kinds-fwd top-ringerr top-ruleerr top-kickout-one \
                      top-writeerr top-writeerr-block top-writeerr-list top-irq \
                      top-irq-enable
XFAIL += $(filter-out $(TB_CLOSURE_PASSING),$(TB_CLOSURE_TESTS))

$(TB_BUILD)/rules_high/actions.hex: $(TB_CASES)/basic.rules $(wildcard dv/rulec/*.py)
	$(PYTHON) dv/rulec/rulec.py --out $(TB_BUILD)/rules_high --dfas 2 --base 4096 --gen 1 $<

.PHONY: test-top-irq test-top-ringerr test-top-ruleerr test-top-kickout-one

# IRQ_HOLDOFF of 1,000 ticks is 16,000 cycles at TICK_DIV 16; test-top-irq-enable
# also expects the interrupt for the record of the load before CTRL.ENABLE
TB_IRQ := +tick_div=16 +irq_threshold=8 +irq_holdoff=1000 +after1=irq-low +after2=irq-high \
          +after3=irq-holdoff

.PHONY: test-top-irq-enable
test-top-irq: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/irq.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/irq.hex $(TB_IRQ) +before0=irq-service

test-top-irq-enable: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/irq.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/irq.hex $(TB_IRQ) +before0=irq-wait

# as test-top-irq, and EVENT cleared with the last records left unread comes back every holdoff
TB_IRQ_REARM := +test=trace +frames=$(TB_BUILD)/cases/irq.hex +tick_div=16 +irq_threshold=8 \
                +irq_holdoff=1000 +before0=irq-service +after1=irq-low +after2=irq-high \
                +after3=irq-rearm

.PHONY: test-top-irq-rearm
test-top-irq-rearm: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/irq.hex
	$(TB_BASIC) $(TB_IRQ_REARM)

# test-top-irq-rearm on the planted el_evq faults of evq.mk
define tb_evq_fault
$(TB_BUILD)/top_fault_$(1)/sim: $(EVQ_BUILD)/fault_$(1)/el_evq.v $(TB_SOURCES) $(TB_MODEL) \
    dv/top/el_tb_top.sv $(wildcard dv/top/*.svh) $(TB_TOP_RTL) $(TB_TOP_CHECKERS)
	mkdir -p $$(@D)
	sed -e "s#-f rtl/evq.f#$$<#" rtl/el_top.f > $$(@D)/el_top.f
	$(VERILATOR) $(TB_FLAGS) --top-module el_tb_top --Mdir $$(@D) -o sim -f $$(@D)/el_top.f \
	  $(TB_TOP_SOURCES)

.PHONY: evq-fault-top-$(1)
evq-fault-top-$(1): $(TB_BUILD)/top_fault_$(1)/sim $(TB_RULES) $(TB_BUILD)/cases/irq.hex
	! $$< $(TB_RUN_FLAGS) +rules=$(TB_BUILD)/rules_basic $(TB_IRQ_REARM) > $$(<D)/irq-rearm.txt
	grep -m 3 "^ERROR\\|^FAIL" $$(<D)/irq-rearm.txt
endef

$(foreach fault,$(EVQ_FAULTS),$(eval $(call tb_evq_fault,$(fault))))

.PHONY: evq-faults
evq-faults: $(addprefix evq-fault-,$(EVQ_FAULTS)) $(addprefix evq-fault-top-,$(EVQ_FAULTS))

test-top-ringerr: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/ringerr.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/ringerr.hex +before1=ringerr +after1=ringlost

test-top-ruleerr: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/rules_high/actions.hex \
    $(TB_BUILD)/cases/ruleerr.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/ruleerr.hex +rules_b=$(TB_BUILD)/rules_high \
	  +after0=ruleerr

test-top-kickout-one: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/kickout.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/kickout.hex +before0=kick +kick_once \
	  +compare=$(TB_FLOW_INSERT),$(TB_FLOW_KICKOUT)

TB_CLOSURE_TESTS += top-irq top-irq-enable top-irq-rearm top-ringerr top-ruleerr top-kickout-one
TESTS += top-irq top-irq-enable top-irq-rearm top-ringerr top-ruleerr top-kickout-one
XFAIL += $(filter-out $(TB_CLOSURE_PASSING),top-irq top-irq-enable top-ringerr top-ruleerr \
                                              top-kickout-one)

# flow-table write error on a new flow's insert, then a reassembly write error on a held segment
.PHONY: test-top-writeerr test-top-writeerr-block
test-top-writeerr: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/axierr.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/axierr.hex +before1=sigwerr +after1=werror0

# the failed hold leaves a gap, which a retransmission fills before the flow closes
test-top-writeerr-block: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/writeerr.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/writeerr.hex +before1=blockwerr +after1=werror1

# list record writes fail on every attempt for a hold and for a release, and once for another
# release, while eight flows hold segments; sixteen flows then hold and release through the pool
.PHONY: test-top-writeerr-list
test-top-writeerr-list: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/listerr.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/listerr.hex +before1=listwerr4 \
	  +after1=werror1 +before2=listwerr +after2=werror1 +before3=listwerr4 +after3=werror1

TESTS += top-writeerr top-writeerr-block top-writeerr-list
XFAIL += $(filter-out $(TB_CLOSURE_PASSING),top-writeerr top-writeerr-block top-writeerr-list)

# ----------------------------------------------------------------------------
# Replace loads past an idle flow
# ----------------------------------------------------------------------------

$(TB_BUILD)/top/sim: dv/top/el_tb_reload.svh

$(TB_BUILD)/reload_p0.hex: dv/traces/gen_reload.py dv/traces/gen_swap.py
	@mkdir -p $(TB_BUILD)
	$(PYTHON) dv/traces/gen_reload.py --seed 23 --out $(TB_BUILD)/reload

# Set C over set A nine times, each after a replace of set B's slot; one flow
# stays idle through the last eight
.PHONY: test-top-reload
test-top-reload: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_gen_a/actions.hex \
                 $(TB_BUILD)/rules_gen_b/actions.hex $(TB_BUILD)/rules_gen_c/actions.hex \
                 $(TB_BUILD)/reload_p0.hex
	$(TB_GEN_TOP) +test=reload +rules_c=$(TB_BUILD)/rules_gen_c +frames=$(TB_BUILD)/reload \
	  +limit=4000000

TESTS += top-reload

# a reassembly write error on a held segment whose flow is reset before its gap fills
.PHONY: test-top-writeerr-rst
test-top-writeerr-rst: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/werrrst.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/werrrst.hex +before1=blockwerr +after2=werror1

TESTS += top-writeerr-rst

# ----------------------------------------------------------------------------
# Stream tables, side lane, timers, quiesce and parser
# ----------------------------------------------------------------------------

$(TB_BUILD)/rules_literal3/actions.hex: dv/tests/cases/rules/literal24.rules $(wildcard dv/rulec/*.py)
	$(PYTHON) dv/rulec/rulec.py --dfas 3 --out $(TB_BUILD)/rules_literal3 $<

TB_LITERAL3 := $(TB_TOP) +rules=$(TB_BUILD)/rules_literal3 +dfas=3

$(TB_BUILD)/dfa3mix.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/dfa3mix --seed 32 --flows 75 --udp 0.05 --bytes 10220 \
	  --segment-low 700 --segment-high 1460 --ipv6 0.3 --patterns alphanet charmlog foxhole \
	  hotelbell julepcup limacode novelend papalock romeofile tangobell uniformed --matches 3 \
	  --span 2 --reorder 0.02 --displace 2 --duplicate 0.01 --reply 0.1

.PHONY: test-top-dfa3-roundrobin test-top-dfa3-mix test-top-sidelane-a test-top-sidelane-b \
        test-top-sidelane-c test-top-covered test-top-rstdata test-top-active-block \
        test-top-ipv6-route test-top-hold-sweep0 test-top-hold-sweep256 test-top-quiesce-sweep1 \
        test-top-quiesce-sweep256 test-top-rulecount test-top-missrate test-top-blockwindow

# 48 connections in three DFAs, 1,460-byte segments round robin as fast as s_axis takes them
test-top-dfa3-roundrobin: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_literal3/actions.hex \
    $(TB_BUILD)/cases/roundrobin.hex
	$(TB_LITERAL3) +test=trace +frames=$(TB_BUILD)/cases/roundrobin.hex +back_to_back

test-top-dfa3-mix: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_literal3/actions.hex $(TB_BUILD)/dfa3mix.hex
	$(TB_LITERAL3) +test=trace +frames=$(TB_BUILD)/dfa3mix.hex +back_to_back +policy=20

# held segments released while deliveries of a parked flow are still on their way
test-top-sidelane-a: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/sidelane-a.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/sidelane-a.hex +latency=60 +jitter=16 \
	  +back_to_back

test-top-sidelane-b: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/sidelane-b.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/sidelane-b.hex +back_to_back

test-top-sidelane-c: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/sidelane-c.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/sidelane-c.hex +back_to_back

# in-order segments that cover one or more held segments
test-top-covered: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/covered.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/covered.hex +dump=$(TB_BUILD)/covered.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/covered.pcap $(TB_BUILD)/covered.egress $(TB_CASES)/basic.rules

test-top-rstdata: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/rstdata.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/rstdata.hex

# every flow sends a frame each 210 cycles against an IDLE_TIMEOUT of 2,000 cycles
test-top-active-block: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/activeblock.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/activeblock.hex +tick_div=10 \
	  +idle_timeout=200 +sweep_rate=1 +spacing=70 +compare=$(TB_FLOW_INSERT),$(TB_FLOW_AGED)

test-top-ipv6-route: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/ipv6route.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/ipv6route.hex +compare=$(TB_FLOW_INSERT)

test-top-hold-sweep0: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdone.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/holdone.hex +sweep_rate=0 +tick_div=4 \
	  +hold_timeout=100 +after0=hold-bound +compare=$(TB_HOLD_TIMEOUT)

test-top-hold-sweep256: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdone.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/holdone.hex +sweep_rate=256 +tick_div=4 \
	  +hold_timeout=100 +after0=hold-bound +compare=$(TB_HOLD_TIMEOUT)

test-top-quiesce-sweep1: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/quiesce.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/quiesce.hex +sweep_rate=1 +after0=quiesce

test-top-quiesce-sweep256: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/quiesce.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/quiesce.hex +sweep_rate=256 +after0=quiesce

test-top-rulecount: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/rules_high/actions.hex \
    $(TB_BUILD)/cases/ruleerr.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/ruleerr.hex +rules_b=$(TB_BUILD)/rules_high \
	  +after0=rulecount

# a flow miss with every minimum frame at 50 Gb/s, known flows and then new ones
test-top-missrate: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/missrate.hex
	$(TB_BASIC) +test=flood +frames=$(TB_BUILD)/cases/missrate.hex +no_fill +wire_rate \
	  +limit=8000000 +compare=$(TB_FLOW_INSERT)

test-top-blockwindow: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockwindow.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/blockwindow.hex +line_rate +after0=wait20000

TB_PORT_TESTS := top-dfa3-roundrobin top-dfa3-mix top-sidelane-a top-sidelane-b top-sidelane-c \
                 top-covered top-rstdata top-active-block top-ipv6-route top-hold-sweep0 top-hold-sweep256 \
                 top-quiesce-sweep1 top-quiesce-sweep256 top-rulecount top-missrate \
                 top-blockwindow
TESTS += $(TB_PORT_TESTS)

# ----------------------------------------------------------------------------
# Hold timeout off chip and frames behind a pending block
# ----------------------------------------------------------------------------

# The held flow's context is written back while 3,000 new UDP flows pass the
# flow cache, and the flow sends nothing more.
TB_HOLD_EVICT := +test=trace +frames=$(TB_BUILD)/cases/holdevict.hex +tick_div=64 \
                 +hold_timeout=1000 +idle_timeout=1000000 +policy=0 +host_ready=100 \
                 +back_to_back +after0=drain +before1=watch-context +after1=hold-evict \
                 +compare=$(TB_FLOW_INSERT),$(TB_HOLD_TIMEOUT)

# The frames behind the block frame are sent while its verdict is pending and
# again by other flows after it is known.
TB_UNTRACKED     := 19
TB_BLOCK_OVERLAP := +test=trace +hold_window=3000 +line_rate +after0=drain \
                    +after1=counters20000 +compare=$(TB_DROP_TABLE_FULL),$(TB_UNTRACKED)

.PHONY: test-top-holdevict test-top-holdevict-sweep test-top-blockevasion test-top-blockrefused

test-top-holdevict: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdevict.hex
	$(TB_BASIC) $(TB_HOLD_EVICT) +sweep_rate=0

test-top-holdevict-sweep: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdevict.hex
	$(TB_BASIC) $(TB_HOLD_EVICT) +sweep_rate=256

test-top-blockevasion: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockevasion.hex
	$(TB_BASIC) $(TB_BLOCK_OVERLAP) +frames=$(TB_BUILD)/cases/blockevasion.hex

test-top-blockrefused: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockrefused.hex
	$(TB_BASIC) $(TB_BLOCK_OVERLAP) +frames=$(TB_BUILD)/cases/blockrefused.hex

TESTS += top-holdevict top-holdevict-sweep top-blockevasion top-blockrefused

# ----------------------------------------------------------------------------
# Off-chip hold timeouts at the rate of holds
# ----------------------------------------------------------------------------

# Connections each hold one segment, back to back, and 3,000 new UDP flows
# evict them at DRAM latency 60; no gap is filled, so every segment waits for
# its hold timeout, timed from its last beat at s_axis.
TB_HOLD_RATE       := +test=holdrate +blocks=8192 +tick_div=64 +hold_timeout=1500 \
                      +idle_timeout=1000000 +policy=0 +latency=60 +host_ready=100 +back_to_back \
                      +limit=4000000 +compare=$(TB_FLOW_INSERT),$(TB_HOLD_TIMEOUT)
TB_HOLD_RATE_SEEDS := 2 3

.PHONY: test-top-holdrate test-top-holdrate-seeds test-top-holdrate-many

test-top-holdrate: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdrate.hex
	$(TB_BASIC) $(TB_HOLD_RATE) +frames=$(TB_BUILD)/cases/holdrate.hex +holders=300

# the same at further testbench seeds, one line a seed
test-top-holdrate-seeds: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdrate.hex
	@status=0; for seed in $(TB_HOLD_RATE_SEEDS); do \
	  log=$(TB_BUILD)/holdrate_seed$$seed.log; \
	  $(TB_BUILD)/top/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +rules=$(TB_BUILD)/rules_basic $(TB_HOLD_RATE) +frames=$(TB_BUILD)/cases/holdrate.hex \
	    +holders=300 > $$log 2>&1 || status=1; \
	  echo "holdrate, seed $$seed: $$(grep -o 'least.*by the egress' $$log || echo 'no figure'); \
	    $$(grep -m 1 '^PASS\|^FAIL' $$log || echo 'no result')"; \
	  grep -m 4 '^ERROR' $$log; \
	done; exit $$status

# 2,000 holding connections, so holds go on while the first timeouts fall due
test-top-holdrate-many: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdrate-many.hex
	$(TB_BASIC) $(TB_HOLD_RATE) +frames=$(TB_BUILD)/cases/holdrate-many.hex +holders=2000

TESTS += top-holdrate top-holdrate-seeds top-holdrate-many

# ----------------------------------------------------------------------------
# Drops counted around a pending block, and the miss rate at six seeds
# ----------------------------------------------------------------------------

# A repeat of a held segment, a conflicting copy of it or a ninth future
# segment sent right before the block frame of its flow counts its own drop.
# Phase 0 ends once its segments are held and counted.
TB_BLOCK_ORDER       := +test=trace +hold_window=3000 +line_rate +after0=counters5000 \
                        +after1=counters20000 +compare=$(TB_DROP_TABLE_FULL),$(TB_UNTRACKED)
TB_BLOCK_ORDER_SEEDS := 1 2 3 4 5 6
TB_MISSRATE_SEEDS    := 1 2 3 4 5 6

.PHONY: test-top-blockorder-repeat test-top-blockorder-conflict test-top-blockorder-ninth \
        test-top-blockorder-evfwd test-top-missrate-seeds

test-top-blockorder-repeat: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockorder-repeat.hex
	$(TB_BASIC) $(TB_BLOCK_ORDER) +frames=$(TB_BUILD)/cases/blockorder-repeat.hex

test-top-blockorder-conflict: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockorder-conflict.hex
	$(TB_BASIC) $(TB_BLOCK_ORDER) +frames=$(TB_BUILD)/cases/blockorder-conflict.hex

# the ninth segment's refusal races the block frame, so every seed is run
test-top-blockorder-ninth: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockorder-ninth.hex
	@status=0; for seed in $(TB_BLOCK_ORDER_SEEDS); do \
	  log=$(TB_BUILD)/blockorder-ninth_seed$$seed.log; \
	  $(TB_BUILD)/top/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +rules=$(TB_BUILD)/rules_basic $(TB_BLOCK_ORDER) \
	    +frames=$(TB_BUILD)/cases/blockorder-ninth.hex > $$log 2>&1 || status=1; \
	  echo "blockorder-ninth, seed $$seed: $$(grep -m 1 '^PASS\|^FAIL' $$log || echo 'no result')"; \
	  grep -m 4 '^ERROR' $$log; \
	done; exit $$status

# EVASION_FWD: frames behind a pending block verdict in phase 1, behind a known one in phase 2
test-top-blockorder-evfwd: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/blockorder-evfwd.hex
	$(TB_BASIC) +test=trace +hold_window=3000 +line_rate +policy=20 +after0=drain \
	  +after1=counters20000 +compare=$(TB_DROP_TABLE_FULL),$(TB_UNTRACKED) \
	  +frames=$(TB_BUILD)/cases/blockorder-evfwd.hex

# the test-top-missrate load at six seeds, with s_axis tready counted in the new-flow phase
test-top-missrate-seeds: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/missrate.hex
	@status=0; for seed in $(TB_MISSRATE_SEEDS); do \
	  log=$(TB_BUILD)/missrate_seed$$seed.log; \
	  $(TB_BUILD)/top/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +rules=$(TB_BUILD)/rules_basic +test=flood +frames=$(TB_BUILD)/cases/missrate.hex \
	    +no_fill +wire_rate +new_flow_phase +limit=8000000 +compare=$(TB_FLOW_INSERT) \
	    > $$log 2>&1 || status=1; \
	  figure=$$(grep -o 'known flows.*' $$log || echo 'no figure'); \
	  result=$$(grep -m 1 '^PASS\|^FAIL' $$log || echo 'no result'); \
	  echo "missrate, seed $$seed: $$figure; $$result"; \
	done; exit $$status

TESTS += top-blockorder-repeat top-blockorder-conflict top-blockorder-ninth top-blockorder-evfwd \
         top-missrate-seeds
# Held flows at scale and failed write-backs
# ----------------------------------------------------------------------------

# 4,400 connections hold one segment each, 1,000 new UDP flows follow, then
# every gap filler, back to back at DRAM latency 4 to 20
TB_HOLD_MANY := +test=holdmany +frames=$(TB_BUILD)/cases/holdmany.hex +blocks=8192 +tick_div=64 \
                +hold_timeout=100000 +idle_timeout=1000000 +latency=4 +jitter=16 +back_to_back \
                +host_ready=100 +limit=4000000 +compare=$(TB_FLOW_INSERT)

# write errors on the slot of a flow being written back, and on its signature
# block for the reuse case
TB_WB_FAIL := +back_to_back +host_ready=100 +limit=4000000

.PHONY: test-top-holdmany test-top-wbfail-reuse test-top-wbfail-blocks

test-top-holdmany: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/holdmany.hex
	$(TB_BASIC) $(TB_HOLD_MANY) +dump=$(TB_BUILD)/holdmany.egress
	$(TB_TSHARK) $(TB_BUILD)/cases/holdmany.pcap $(TB_BUILD)/holdmany.egress $(TB_CASES)/basic.rules

test-top-wbfail-reuse: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/wbreuse.hex
	$(TB_BASIC) $(TB_WB_FAIL) +test=wbreuse +frames=$(TB_BUILD)/cases/wbreuse.hex \
	  +compare=$(TB_FLOW_INSERT)

test-top-wbfail-blocks: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/wbblocks.hex
	$(TB_BASIC) $(TB_WB_FAIL) +test=wbblocks +frames=$(TB_BUILD)/cases/wbblocks.hex +blocks=16 \
	  +hold_timeout=100000

TESTS += top-holdmany top-wbfail-reuse top-wbfail-blocks

# ----------------------------------------------------------------------------
# Register reset values at the ports of el_top
# ----------------------------------------------------------------------------

# el_top with the ASAP7 RAM macro models in place of the inferred RAMs
TB_ASAP7 := +define+EL_ASAP7 -f rtl/lib/asap7/macros.f -f rtl/lib/asap7/models.f

$(TB_BUILD)/top_asap7/sim: $(TB_SOURCES) $(TB_MODEL) dv/top/el_tb_top.sv $(wildcard dv/top/*.svh) \
    $(TB_TOP_RTL) $(TB_TOP_CHECKERS) $(wildcard rtl/lib/asap7/*.v rtl/lib/asap7/*.f)
	mkdir -p $(TB_BUILD)/top_asap7
	$(VERILATOR) $(TB_FLAGS) --top-module el_tb_top --Mdir $(TB_BUILD)/top_asap7 -o sim $(TB_ASAP7) \
	  -f rtl/el_top.f $(TB_TOP_SOURCES)

# every word of the register table after the power-on reset, after a reset
# that follows writes of every RW field, and after a reset that follows traffic
TB_REGS := +rules=$(TB_BUILD)/rules_basic +test=regs +frames=$(TB_CASES)/inorder.hex \
           +reg_table=sw/el_regs.csv

.PHONY: test-top-regs test-top-regs-asap7

test-top-regs: $(TB_BUILD)/top/sim $(TB_RULES) sw/el_regs.csv
	$(TB_TOP) $(TB_REGS) +dump=$(TB_BUILD)/regs.egress
	$(TB_TSHARK) $(TB_CASES)/inorder.pcap $(TB_BUILD)/regs.egress $(TB_CASES)/basic.rules

test-top-regs-asap7: $(TB_BUILD)/top_asap7/sim $(TB_RULES) sw/el_regs.csv
	$(TB_BUILD)/top_asap7/sim $(TB_RUN_FLAGS) $(TB_REGS) +dump=$(TB_BUILD)/regs_asap7.egress
	$(TB_TSHARK) $(TB_CASES)/inorder.pcap $(TB_BUILD)/regs_asap7.egress $(TB_CASES)/basic.rules

TESTS += top-regs top-regs-asap7

# ----------------------------------------------------------------------------
# Kept conflicts and write-backs whose entry writes fail
# ----------------------------------------------------------------------------

$(TB_BUILD)/rules_blockme/actions.hex: dv/tests/cases/rules/blockme.rules $(wildcard dv/rulec/*.py)
	$(PYTHON) dv/rulec/rulec.py --dfas 1 --out $(TB_BUILD)/rules_blockme $<

# loss leaves gaps that only the hold timeout ends, and overlaps with other
# bytes over held segments are kept under EVASION_FWD until it drops them
$(TB_BUILD)/keptdrop.hex: dv/traces/gen_traces.py
	@mkdir -p $(TB_BUILD)
	$(TB_GEN) --out $(TB_BUILD)/keptdrop --seed 26 --flows 32 --udp 0 --bytes 1500 $(TB_PATTERNS) \
	  --matches 3 --span 2 --loss 0.04 --reorder 0.05 --displace 4 --duplicate 0.01 \
	  --overlap 0.15 --conflict 0.5 --phase-fin

.PHONY: test-top-keptrst test-top-keptblock test-top-heldblock test-top-keptdrop test-top-wbentry-reuse \
        test-top-wbentry-blocks

# a conflict kept under EVASION_FWD, the counters read while it is held, then a RST at N
test-top-keptrst: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/keptrst.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/cases/keptrst.hex +policy=20 +hold_window=3000 \
	  +host_ready=100 +after0=counters3000 +kept_freed=1

# EVASION_FWD: a conflict kept ahead of a block frame that releases it, and a
# second flow's conflict sent once its own block verdict is known. Frames
# dropped behind a block leave no egress, so every phase waits before its
# counters are read.
test-top-keptblock: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_blockme/actions.hex \
    $(TB_BUILD)/cases/keptblock.hex
	$(TB_TOP) +rules=$(TB_BUILD)/rules_blockme +dfas=1 +test=trace \
	  +frames=$(TB_BUILD)/cases/keptblock.hex +policy=20 +host_ready=100 +after0=counters5000 \
	  +after1=counters5000 +kept_blocked=1

# two held segments of each of two flows released behind the block frame that
# fills their gap, the second of one flow kept in part
test-top-heldblock: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_blockme/actions.hex \
    $(TB_BUILD)/cases/heldblock.hex
	$(TB_TOP) +rules=$(TB_BUILD)/rules_blockme +dfas=1 +test=trace \
	  +frames=$(TB_BUILD)/cases/heldblock.hex +host_ready=100 +after0=counters5000

# EVASION_FWD and HOLD_DROP: kept conflicts dropped by the hold timeout
test-top-keptdrop: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/keptdrop.hex
	$(TB_BASIC) +test=trace +frames=$(TB_BUILD)/keptdrop.hex +policy=30 +tick_div=100 \
	  +hold_timeout=1500 +sweep_rate=1 +after0=hold +compare=$(TB_HOLD_TIMEOUT) +kept_freed=2

# the first write of the new connection's entry that sets written passes, every
# other write of its entry and slot fails
test-top-wbentry-reuse: $(TB_BUILD)/top/sim $(TB_BUILD)/rules_blockme/actions.hex \
    $(TB_BUILD)/cases/wbentry-reuse.hex
	$(TB_TOP) +rules=$(TB_BUILD)/rules_blockme +dfas=1 $(TB_WB_FAIL) +test=wbentry-reuse \
	  +frames=$(TB_BUILD)/cases/wbentry-reuse.hex +sweep_rate=0 +idle_timeout=1000000 \
	  +compare=$(TB_FLOW_INSERT)

# every write of the held flow's slot and entry fails during its first write-back
test-top-wbentry-blocks: $(TB_BUILD)/top/sim $(TB_RULES) $(TB_BUILD)/cases/wbentry-blocks.hex
	$(TB_BASIC) $(TB_WB_FAIL) +test=wbentry-blocks +frames=$(TB_BUILD)/cases/wbentry-blocks.hex \
	  +blocks=16 +tick_div=64 +hold_timeout=100000 +idle_timeout=1000000 +sweep_rate=0

TESTS += top-keptrst top-keptblock top-heldblock top-keptdrop top-wbentry-reuse top-wbentry-blocks
