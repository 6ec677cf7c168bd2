# MIXED TOP-LEVEL RANDOM TEST
# mixed_ci runs fixed seeds in CI, mixed_random takes the run seed and is registered only with
# STRESS=1, for example make test-mixed_random STRESS=1 SEED=17
TESTS += mixed_ci mixed_found
ifdef STRESS
TESTS += mixed_random
endif

mixed_ci_MODULE := test_mixed_ci
mixed_random_MODULE := test_mixed_random
mixed_found_MODULE := test_mixed_found

$(foreach t,ci found random,$(eval mixed_$(t)_TOP := els_psramc))
$(foreach t,ci found random,$(eval mixed_$(t)_FLIST := dv/tests/top/files.f))
$(foreach t,ci found random,$(eval mixed_$(t)_PYPATH := dv/tests/mixed))
