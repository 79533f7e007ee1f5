# Elmshorn-TSN

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD := $(ROOT)/build
SEED ?= 1
PYTHON ?= /usr/bin/python3

include tools/tools.mk

UNIT_TESTS :=
VUNIT_TESTS :=

-include dv/unit/*/unit.mk

.PHONY: test unit-tests vunit-tests

unit-tests: $(UNIT_TESTS)

vunit-tests: $(VUNIT_TESTS)

test: unit-tests vunit-tests
