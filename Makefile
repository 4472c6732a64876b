# ============================================================================
# Makefile : build, lint, test and sign-off entry points
# ============================================================================

SHELL      := /bin/bash
BUILD      := build
VERILATOR  ?= verilator
PYTHON     ?= python3
export TMPDIR ?= /tmp

TESTS      :=
XFAIL      :=

.PHONY: all lint test elab model
all: lint test elab

include $(sort $(wildcard mk/*.mk))
