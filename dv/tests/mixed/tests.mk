# MIXED TOP-LEVEL RANDOM TEST
# mixed_ci runs fixed seeds in CI, mixed_random takes the run seed and is registered only with
# STRESS=1, for example make test-mixed_random STRESS=1 SEED=17. Each mixed_random_sN runs
# mixed_random on seed N in every CI run, whatever SEED is.
MIXED_SEEDS := 6 9 13 27 33 39 41 42
MIXED_RANDOM_SEEDS := $(addprefix mixed_random_s,$(MIXED_SEEDS))
TESTS += mixed_ci mixed_found $(MIXED_RANDOM_SEEDS)
ifdef STRESS
TESTS += mixed_random
endif

mixed_ci_MODULE := test_mixed_ci
mixed_random_MODULE := test_mixed_random
mixed_found_MODULE := test_mixed_found
$(foreach s,$(MIXED_SEEDS),$(eval mixed_random_s$(s)_MODULE := test_mixed_random))
$(foreach s,$(MIXED_SEEDS),$(eval mixed_random_s$(s)_ARGS := +MIXED_SEED=$(s)))

$(foreach t,mixed_ci mixed_found mixed_random $(MIXED_RANDOM_SEEDS),$(eval $(t)_TOP := els_psramc))
$(foreach t,mixed_ci mixed_found mixed_random $(MIXED_RANDOM_SEEDS),$(eval $(t)_FLIST := dv/tests/top/files.f))
$(foreach t,mixed_ci mixed_found mixed_random $(MIXED_RANDOM_SEEDS),$(eval $(t)_PYPATH := dv/tests/mixed))
