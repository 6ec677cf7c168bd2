# STRESS SET RUN BY CI
# stress_ci runs every knob set of the sweep once on fixed run seeds, the others are directed
CI_STRESS := stress_ci stress_xip_line stress_narrow stress_prefetch
TESTS += $(CI_STRESS)

stress_ci_MODULE := test_stress_ci
stress_xip_line_MODULE := test_stress_xip_line
stress_narrow_MODULE := test_stress_narrow
stress_prefetch_MODULE := test_stress_prefetch

# SEED SWEEPS
# Too long for CI, so they are registered only with STRESS=1, for example
# make test-stress_random STRESS=1 SEED=17
SWEEPS := stress_random stress_traffic stress_corners stress_xip stress_firmware
ifdef STRESS
TESTS += $(SWEEPS)
endif

stress_random_MODULE := test_stress_random
stress_traffic_MODULE := test_stress_traffic
stress_corners_MODULE := test_stress_corners
stress_xip_MODULE := test_stress_xip
stress_firmware_MODULE := test_stress_firmware

$(foreach t,$(CI_STRESS) $(SWEEPS),$(eval $(t)_TOP := els_psramc))
$(foreach t,$(CI_STRESS) $(SWEEPS),$(eval $(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(CI_STRESS) $(SWEEPS),$(eval $(t)_PYPATH := dv/tests/stress))
