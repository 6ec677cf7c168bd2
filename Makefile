# Elsinore-PSRAMC build entry points. Tool invocations live in tools/flow.mk.
.DEFAULT_GOAL := all
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
SEED ?= 1

RTL_F := $(ROOT)/rtl/els_psramc.f
CHK_F := $(ROOT)/rtl/els_psramc_chk.f
TOP := els_psramc

# Each test fragment adds a name to TESTS and sets NAME_TOP, NAME_MODULE, NAME_FLIST and NAME_PYPATH
TESTS :=
include $(sort $(wildcard dv/unit/*/tests.mk))
include $(sort $(wildcard dv/tests/*/tests.mk))

include tools/flow.mk

.PHONY: all ci lint test elab model synth pnr help
all: lint test elab

# What CI runs: lint, elaboration check, every test, and the mutants of units whose tests pass
JOBS ?= $(shell nproc)
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j$(JOBS) test
	$(MAKE) mutants

help:
	@echo "targets: lint test elab model synth pnr test-NAME"
	@echo "tests: $(TESTS)"
