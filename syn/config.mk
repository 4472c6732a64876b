# ============================================================================
# config.mk : stock flow configuration for el_top and its units
# ============================================================================

SYN_DIR                := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
EL_ROOT                := $(abspath $(SYN_DIR)/..)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM         = asap7
export DESIGN_NAME     ?= el_top
export DESIGN_NICKNAME  = $(DESIGN_NAME)
export WORK_HOME        = $(EL_ROOT)/build/syn
export SDC_FILE         = $(SYN_DIR)/constraint.sdc

# el_top reads its own list, a unit reads the lib list and its own
# (el_act -> rtl/act.f); both add the macro selection wrappers
el_flist = $(foreach entry,$(if $(1),$(shell sed -e 's/^[[:space:]]*-f[[:space:]]*/-f:/' $(EL_ROOT)/$(1))), \
             $(if $(filter -f:%,$(entry)), \
               $(call el_flist,$(patsubst -f:%,%,$(entry))), \
               $(filter-out +%,$(entry))))

ifeq ($(DESIGN_NAME),el_top)
EL_FILE_LISTS          := rtl/el_top.f rtl/lib/asap7/macros.f
else
EL_FILE_LISTS          := rtl/lib.f rtl/$(patsubst el_%,%,$(DESIGN_NAME)).f rtl/lib/asap7/macros.f
endif

EL_FILES               := $(addprefix $(EL_ROOT)/,$(foreach list,$(EL_FILE_LISTS),$(call el_flist,$(list))))
export VERILOG_FILES        = $(EL_FILES)
export VERILOG_INCLUDE_DIRS = $(EL_ROOT)/rtl/include
export VERILOG_DEFINES      = -D EL_ASAP7

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
# The dFA patch loop runs 256 entries by 16 pairs, past slang's default of 4,000
export SYNTH_SLANG_ARGS     = --unroll-limit=16384
export ADDER_MAP_FILE      :=

# el_top keeps its larger modules, so that ABC maps one module at a time and
# the report gives cells per unit
ifeq ($(DESIGN_NAME),el_top)
export SYNTH_HIERARCHICAL      ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 20000
endif

# Every el_dfa engine registers the root write on its own. Yosys merges
# equal registers inside one module, so each engine is kept as a module of
# its own in every mode, flat runs included, and the check in syn.mk fails
# if the copies are merged anyway. The frontend names a module per instance.
EL_DFA_ENGINES          = $(or $(patsubst ENGINES=%,%,$(filter ENGINES=%,$(SYNTH_SLANG_ARGS))),16)
EL_DFA_SCOPE            = $(if $(filter el_top,$(DESIGN_NAME)),el_top.u_dfa,el_dfa)
ifneq ($(filter el_top el_dfa,$(DESIGN_NAME)),)
export EL_DFA_ENGINES
export SYNTH_KEEP_MODULES = $(foreach engine,$(shell seq 0 $$(($(EL_DFA_ENGINES) - 1))), \
                              el_dfa_engine$$$(EL_DFA_SCOPE).g_engine[$(engine)].u_engine)
endif

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
EL_MACROS              := fakeram7_64x256 \
                          fakeram7_256x256 \
                          fakeram7_128x64 \
                          fakeram7_256x32 \
                          fakeram7_2048x39 \
                          fakeregfile_64x64 \
                          fakeregfile_128x64

export ADDITIONAL_LEFS  = $(foreach macro,$(EL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(EL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macro views have one corner only, so both corners use them
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
# el_evq has about 1,800 port bits on 3,500 cells. At 40% its pins took
# 58% of the edge tracks and the router still had 1,156 violations after
# its first pass, so its die is sized for the pins instead
ifeq ($(DESIGN_NAME),el_evq)
export CORE_UTILIZATION ?= 10
else
export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# Hold repair aims 20 ps past zero, because repair to zero left el_fkey at
# -1.7 ps on a macro's write data at the fast corner after routing
export HOLD_SLACK_MARGIN ?= 20

# Pins sit two tracks apart. At one track the router of el_evq kept two
# spacing violations between the clock pin and its neighbours on M5
export PLACE_PINS_ARGS  ?= -min_distance 2 -min_distance_in_tracks
