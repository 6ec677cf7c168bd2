.DEFAULT_GOAL := all
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
SEED ?= 1

RTL_F := $(ROOT)/rtl/els_psramc.f
CHK_F := $(ROOT)/rtl/els_psramc_chk.f
TOP := els_psramc

# Each test fragment adds a name to TESTS and sets NAME_TOP, NAME_MODULE, NAME_FLIST and NAME_PYPATH.
# A name in SWEEP_TESTS instead has a test-NAME target but stays out of make test, CI and coverage.
TESTS :=
SWEEP_TESTS :=
include $(sort $(wildcard dv/unit/*/tests.mk))
include $(sort $(wildcard dv/tests/*/tests.mk))

# Every test result is stamped with this fingerprint of the tree, so that the mutants can take
# make test's verdicts as their baselines
ifneq ($(filter all test test-% ci ci-runs,$(or $(MAKECMDGOALS),all)),)
ifeq ($(origin ELS_TREE_ID),undefined)
ELS_TREE_ID := $(shell python3 $(ROOT)/dv/mutants/tree_id.py)
endif
export ELS_TREE_ID
endif

# COVERAGE REPEATS
# These repeats run in make test only: the seed and flat-edge repeats of drift_fixed and
# drift_variable, the seed repeats of drift_rate_change, drift_tap28, three of the eight mixed_random
# seeds and the third probe seed. Each runs the testbench of a test that stays in the coverage step
# with another seed, eye edge model or tap size, and every line, branch and cover point its coverage
# run reached was also reached by runs that stay. pwr_probe_s2 stays, as the only run seen to
# withdraw a maintenance offer.
COV_REPEATS := pwr_probe_s3 drift_tap28 $(addprefix drift_rate_change_s,$(DRIFT_RATE_SEEDS)) \
  mixed_random_s6 mixed_random_s9 mixed_random_s33 \
  $(addprefix drift_,$(DRIFT_FLAT) \
  $(foreach s,$(DRIFT_SEEDS),fixed_s$(s) variable_s$(s) fixed_flat_s$(s) variable_flat_s$(s)))

include tools/flow.mk
include tools/impl.mk

.PHONY: all ci ci-runs ci-mutants lint test elab model formal formal-tasks mutants coverage synth pnr help
all: lint test elab

# CI
# Every step shares one pool of jobs. make starts the targets of ci-runs in the order listed as job
# slots come free, so the longest test, coverage and proof runs start first and the short ones fill
# the end. The first top-level coverage run builds the model that the others share, so it starts
# at once. make starts a target whose prerequisites are still running only after it has started
# every other target, so the mutant runner is listed after the tests, by when the tests its rows
# name have run. -k lets every step finish and report before a failure fails the whole.
JOBS ?= $(shell nproc)
CI_LONG := test-pwr_relock_long cov-pwr_relock_long test-pwr_probe_s2 test-pwr_probe_s3 test-train_unit \
  cov-train_unit cov-pwr_probe_s2 test-pwr_probe cov-pwr_probe formal-sched-bmc test-pwr_entry \
  formal-split-split_sched-bmc test-pwr_reset cov-pwr_entry test-trk_unit cov-trk_unit test-stress_ci \
  test-drift_train_centre test-traffic_random test-drift_residuals formal-mnt_arb-allow \
  formal-pwr-progress formal-xip-bmc
ci:
	$(MAKE) -k -j$(JOBS) ci-runs

ci-runs: lint elab $(filter $(addprefix test-,$(TESTS)) $(addprefix cov-,$(COV_TESTS)) formal-%,$(CI_LONG)) \
  formal-tasks test ci-mutants coverage

# MUTANTS
# A row names a test (NAME) or one case of it (NAME.CASE). The + hands make's job slots to run.py.
MUTANT_TESTS := $(shell awk -F'\t' 'NR > 1 && $$10 != "equivalent" && $$10 != "waived" \
  { sub(/\..*/, "", $$9); print $$9 }' dv/mutants/mutants.tsv | sort -u)
MUTANTS_RUN = python3 -u dv/mutants/run.py --all --build $(BUILD)/mutants --tests $(TEST_DIR) \
  --seed $(SEED) --jobs $(JOBS)

mutants:
	+$(MUTANTS_RUN)

ci-mutants: $(addprefix test-,$(MUTANT_TESTS))
	+$(MUTANTS_RUN)

# FORMAL
# One target per task of every formal/BLOCK/*.sby, named formal-BLOCK-TASK. A file not named after
# its folder adds its own name to the block, and a file without tasks runs as formal-BLOCK.
FORMAL_SBY := $(sort $(wildcard formal/*/*.sby))
FORMAL_DIR = $(abspath $(BUILD))/formal
formal_folder = $(lastword $(subst /, ,$(dir $(1))))
formal_block = $(call formal_folder,$(1))$(if $(filter-out $(call formal_folder,$(1)),$(basename $(notdir $(1)))),-$(basename $(notdir $(1))))

ifneq ($(filter formal-% ci-runs,$(MAKECMDGOALS)),)
FORMAL_JOBS := $(foreach f,$(FORMAL_SBY),\
  $(foreach t,$(or $(shell cd $(dir $(f)) && sby --dumptasks $(notdir $(f))),-),$(f):$(t)))
endif

# $(1) target, $(2) .sby file, $(3) run folder under $(FORMAL_DIR), $(4) task
define formal_rule
.PHONY: $(1)
$(1):
	@mkdir -p $(FORMAL_DIR)
	@cd $(dir $(2)) && if TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$(3) $(notdir $(2)) $(4) \
	  > $(FORMAL_DIR)/$(3).log 2>&1 && grep -q '^PASS' $(FORMAL_DIR)/$(3)/status; \
	  then echo "== $(1): pass"; \
	  else echo "== $(1): $$$$(cat $(FORMAL_DIR)/$(3)/status 2>/dev/null || echo error)"; \
	  tail -n 20 $(FORMAL_DIR)/$(3).log; exit 1; fi
endef

formal_task = $(lastword $(subst :, ,$(1)))
formal_file = $(firstword $(subst :, ,$(1)))
formal_name = $(call formal_block,$(call formal_file,$(1)))$(if $(filter-out -,$(call formal_task,$(1))),-$(call formal_task,$(1)))
FORMAL_TARGETS := $(foreach j,$(FORMAL_JOBS),formal-$(call formal_name,$(j)))
$(foreach j,$(FORMAL_JOBS),$(eval $(call formal_rule,formal-$(call formal_name,$(j)),$(call formal_file,$(j)),$(subst -,_,$(call formal_name,$(j))),$(filter-out -,$(call formal_task,$(j))))))

# Fails when no task is found, and when any task fails or ends undecided
formal:
	$(MAKE) -j$(JOBS) formal-tasks

formal-tasks: $(FORMAL_TARGETS)
	@test -n "$(FORMAL_TARGETS)" || { echo "no formal task found under formal/"; exit 1; }

help:
	@echo "targets: lint test elab model formal mutants coverage synth synth-units pnr pnr-units gls gls-reset gls-smoke ci test-NAME cov-NAME formal-BLOCK-TASK"
	@echo "tests: $(TESTS)"
	@echo "sweeps: $(SWEEP_TESTS)"
