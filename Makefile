# ============================================================================
# Makefile : build, lint, test and sign-off entry points
# ============================================================================

SHELL      := /bin/bash
BUILD      := build
VERILATOR  ?= verilator
VENV       := build/venv
PYTHON     ?= $(if $(wildcard $(VENV)/bin/python),$(VENV)/bin/python,python3)
export TMPDIR ?= /tmp

TESTS      :=
XFAIL      :=

.PHONY: all lint test elab model venv
all: lint test elab

# scapy for the trace generator, kept out of the system Python
venv:
	python3 -m venv $(VENV)
	$(VENV)/bin/python -m pip install -q scapy

include $(sort $(wildcard mk/*.mk))
