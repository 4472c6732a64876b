# ============================================================================
# Makefile : build, lint, test and sign-off entry points
# ============================================================================

SHELL      := /bin/bash
BUILD      := build
VENV       := build/venv
PYTHON     ?= $(if $(wildcard $(VENV)/bin/python),$(VENV)/bin/python,python3)
export TMPDIR ?= /tmp

# Simulator C++ is compiled at -O1, a fifth faster than Verilator's -Os, and
# the top-level tests run faster with it too. ccache, where installed,
# compiles the Verilator run-time library once for every simulator.
CCACHE          := $(shell command -v ccache)
VERILATOR       ?= verilator -MAKEFLAGS OPT_FAST=-O1
export OBJCACHE ?= $(if $(CCACHE),ccache)

TESTS      :=
XFAIL      :=

.PHONY: all lint test elab model venv
all: lint test elab

# scapy for the trace generator, kept out of the system Python
venv:
	python3 -m venv $(VENV)
	$(VENV)/bin/python -m pip install -q scapy

include $(sort $(wildcard mk/*.mk))
