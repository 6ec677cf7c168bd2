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
include tools/impl.mk

.PHONY: all ci lint test elab model formal mutants coverage synth pnr help
all: lint test elab

# What CI runs: lint, elaboration check, every test, the scheduler proofs and every mutant
JOBS ?= $(shell nproc)
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j$(JOBS) test
	$(MAKE) formal
	$(MAKE) mutants

# Every drawn mutant against the test named in its row; fails on a survivor
mutants:
	python3 -u dv/mutants/run.py --all --build $(BUILD)/mutants --jobs $(JOBS)

# Formal proofs of the scheduler at small size
FORMAL_TASKS := prove bmc cover
formal:
	@mkdir -p $(BUILD)/formal
	cd formal/sched && for task in $(FORMAL_TASKS); do \
	  TMPDIR=/tmp sby -f -d $(BUILD)/formal/sched_$$task sched.sby $$task || exit 1; done

help:
	@echo "targets: lint test elab model formal mutants coverage synth synth-units pnr pnr-units test-NAME cov-NAME"
	@echo "tests: $(TESTS)"
