# ============================================================================
# dfa.mk : dFA engine unit tests
# ============================================================================

DFA_BUILD     := $(BUILD)/dfa
DFA_VERILATOR := $(VERILATOR) --binary --timing --assert -Wall -j 3 --no-skip-identical \
                 --timescale 1ns/1ps --x-assign unique --x-initial unique -Irtl/include
DFA_RUN_ARGS  := +verilator+rand+reset+2 +verilator+seed+11
DFA_SOURCES   := $(wildcard rtl/dfa/*.v rtl/lib/*.v rtl/include/*.vh dv/unit/dfa/*.sv) \
                 dv/checkers/el_dfa_chk.sv dv/checkers/el_hs_chk.sv rtl/dfa.f rtl/lib.f
DFA_SIM       := $(DFA_BUILD)/sim/Vtb_el_dfa
DFA_RULEC     := dv/rulec/rulec.py
DFA_IMG_BASIC := $(DFA_BUILD)/img_basic/image.hex
DFA_IMG_DENSE := $(DFA_BUILD)/img_dense/image.hex
DFA_IMG_WIDE  := $(DFA_BUILD)/img_wide/image.hex
DFA_IMAGES    := $(DFA_IMG_BASIC) $(DFA_IMG_DENSE)

# ----------------------------------------------------------------------------
# Compiler images: basic rules in gen 0 from word 0, dense rules in gen 1
# ----------------------------------------------------------------------------
# Tests of this fragment may run in parallel and share these outputs, so
# each is made under a lock, and a waiter that finds it current skips it
dfa_locked = mkdir -p $(DFA_BUILD) && flock $(DFA_BUILD)/build.lock sh -c \
    'test -e $@ && test -z "$$(find $^ -newer $@)" || { $(1); }'

$(DFA_IMG_BASIC): dv/tests/cases/rules/basic.rules $(wildcard dv/rulec/*.py)
	$(call dfa_locked,$(PYTHON) $(DFA_RULEC) $< --out $(dir $@) --dfas 4 --base 0)

$(DFA_IMG_DENSE): dv/unit/dfa/dense.rules $(wildcard dv/rulec/*.py)
	$(call dfa_locked,$(PYTHON) $(DFA_RULEC) $< --out $(dir $@) --dfas 2 --base 4096 --gen 1)

$(DFA_IMG_WIDE): dv/tests/cases/rules/throughput.rules $(wildcard dv/rulec/*.py)
	$(call dfa_locked,$(PYTHON) $(DFA_RULEC) $< --out $(dir $@) --dfas 1 --base 0)

$(DFA_SIM): $(DFA_SOURCES) mk/dfa.mk
	$(call dfa_locked,$(DFA_VERILATOR) --Mdir $(DFA_BUILD)/sim --top-module tb_el_dfa \
	    -f rtl/lib.f -f rtl/dfa.f dv/checkers/el_hs_chk.sv dv/checkers/el_dfa_chk.sv \
	    dv/unit/dfa/el_dfa_tb_pkg.sv dv/unit/dfa/tb_el_dfa.sv)

# dfa_test(name, arguments)
define dfa_test
.PHONY: test-dfa-$(1)
test-dfa-$(1): $(DFA_SIM) $(DFA_IMAGES)
	$(DFA_SIM) $(DFA_RUN_ARGS) +img0=$(DFA_BUILD)/img_basic +img1=$(DFA_BUILD)/img_dense $(2)

TESTS += dfa-$(1)
endef

# Mixed payloads, two generations, saved starts, epoch changes, backpressure
$(eval $(call dfa_test,basic,+mode=basic +payload=mixed +seed=1 +packets=5))
# Text payloads rich in matches, more streams per engine than table entries
$(eval $(call dfa_test,text,+mode=basic +payload=text +seed=2 +flows=6 +packets=4 +gen1=0))
# One engine with more streams than table entries, short jobs of the flows
# in turn, so that the window, the port and the contexts pin every entry
DFA_PINNED := +mode=basic +payload=text +engines=1 +gen1=0 +length=64
$(eval $(call dfa_test,pinned,$(DFA_PINNED) +seed=21 +flows=3 +dfas=3 +packets=60))
$(eval $(call dfa_test,pinned1,$(DFA_PINNED) +seed=31 +flows=9 +dfas=1 +packets=40))
# Four DFAs of one flow on one engine, back-to-back packets
$(eval $(call dfa_test,o1,+mode=basic +payload=text +seed=3 +engines=1 +flows=1 +packets=60 +resume=0 +epoch=0 +gen1=0 +ready=90))
# Sixteen engines with four ready streams each, random payload
$(eval $(call dfa_test,perf,+mode=perf +payload=random +seed=4 +flows=4 +dfas=1 +packets=12 +resume=0 +epoch=0 +gen1=0 +measure=20000))
# Root-state-heavy payload on every engine
$(eval $(call dfa_test,zeros,+mode=perf +payload=zeros +seed=5 +flows=4 +dfas=1 +packets=12 +resume=0 +epoch=0 +gen1=0 +measure=20000))

# Basic rules with text payload on every engine
$(eval $(call dfa_test,perf-text,+mode=perf +payload=text +seed=7 +flows=4 +dfas=1 +packets=12 +resume=0 +epoch=0 +gen1=0 +measure=20000))

# ----------------------------------------------------------------------------
# 256-signature set: one DFA, and four DFAs of 64 rules
# ----------------------------------------------------------------------------
DFA_IMG_WIDE4 := $(DFA_BUILD)/img_wide4/image.hex
DFA_IMG_WIDE1 := $(DFA_BUILD)/img_wide1/image.hex

$(DFA_IMG_WIDE4): dv/tests/cases/rules/throughput.rules $(wildcard dv/rulec/*.py)
	$(call dfa_locked,$(PYTHON) $(DFA_RULEC) $< --out $(dir $@) --dfas 4 --base 0)

$(DFA_IMG_WIDE1): dv/tests/cases/rules/throughput.rules $(wildcard dv/rulec/*.py)
	$(call dfa_locked,$(PYTHON) $(DFA_RULEC) $< --out $(dir $@) --dfas 1 --base 8192 --gen 1)

# dfa_wide_test(name, image folder, arguments)
define dfa_wide_test
.PHONY: test-dfa-$(1)
test-dfa-$(1): $(DFA_SIM) $(DFA_IMG_WIDE) $(DFA_IMG_WIDE4) $(DFA_IMG_WIDE1)
	$(DFA_SIM) $(DFA_RUN_ARGS) +img0=$(DFA_BUILD)/$(2) $(3)

TESTS += dfa-$(1)
endef

DFA_WIDE_PERF := +mode=perf +flows=4 +dfas=1 +packets=12 +resume=0 +epoch=0 +gen1=0 +measure=20000

$(eval $(call dfa_wide_test,wide,img_wide,$(DFA_WIDE_PERF) +payload=random +seed=6))
$(eval $(call dfa_wide_test,wide-text,img_wide,$(DFA_WIDE_PERF) +payload=text +samples +seed=8))
$(eval $(call dfa_wide_test,wide4,img_wide4,$(DFA_WIDE_PERF) +payload=random +seed=9))
$(eval $(call dfa_wide_test,wide4-text,img_wide4,$(DFA_WIDE_PERF) +payload=text +samples +seed=10))
# Four DFAs in generation 0 and one DFA in generation 1, saved starts, epochs
$(eval $(call dfa_wide_test,wide-mixed,img_wide4,+img1=$(DFA_BUILD)/img_wide1 +mode=basic +payload=mixed +samples +seed=12 +packets=5))
