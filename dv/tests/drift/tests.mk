# DRIFT TOP-LEVEL TESTS
# drift_fixed and drift_variable run at the make seed and drift_fixed_sN and drift_variable_sN at seed N,
# all with jittered eye edges. The _flat targets run the same with the flat half-pass edge zone.
# drift_tapN runs at a tap size of N ps, and drift_rate_change_sN at seed N
DRIFT_TESTS := fixed variable sensor clk4 two_devices quarter rungs temp_step probe_word train_centre \
  residuals wake dpd_step rules trk_error starve sleep reset onset rate_change set_noref acq_busy \
  starve_rules
DRIFT_SEEDS := 2 3 4 5 6 7 8
DRIFT_RATE_SEEDS := 2 3 4
DRIFT_TAPS := 28 52
DRIFT_FLAT := fixed_flat variable_flat
DRIFT_SEEDED := $(foreach s,$(DRIFT_SEEDS),fixed_s$(s) variable_s$(s) fixed_flat_s$(s) variable_flat_s$(s)) \
  $(foreach s,$(DRIFT_RATE_SEEDS),rate_change_s$(s))
DRIFT_ALL := $(DRIFT_TESTS) $(DRIFT_FLAT) $(DRIFT_SEEDED) $(addprefix tap,$(DRIFT_TAPS))
TESTS += $(addprefix drift_,$(DRIFT_ALL))

$(foreach t,$(DRIFT_TESTS),$(eval drift_$(t)_MODULE := test_drift_$(t)))
$(foreach t,fixed variable,$(eval drift_$(t)_flat_MODULE := test_drift_$(t))$(eval drift_$(t)_flat_ARGS := +DRIFT_EDGES=flat))
$(foreach s,$(DRIFT_SEEDS),$(foreach t,fixed variable,\
  $(eval drift_$(t)_s$(s)_MODULE := test_drift_$(t))$(eval drift_$(t)_s$(s)_ARGS := +DRIFT_SEED=$(s))\
  $(eval drift_$(t)_flat_s$(s)_MODULE := test_drift_$(t))\
  $(eval drift_$(t)_flat_s$(s)_ARGS := +DRIFT_SEED=$(s) +DRIFT_EDGES=flat)))
$(foreach s,$(DRIFT_RATE_SEEDS),\
  $(eval drift_rate_change_s$(s)_MODULE := test_drift_rate_change)$(eval drift_rate_change_s$(s)_ARGS := +DRIFT_SEED=$(s)))
$(foreach t,$(DRIFT_TAPS),$(eval drift_tap$(t)_MODULE := test_drift_tap)$(eval drift_tap$(t)_ARGS := +TAP_PS=$(t)))
$(foreach t,$(DRIFT_ALL),$(eval drift_$(t)_TOP := els_psramc))
$(foreach t,$(DRIFT_ALL),$(eval drift_$(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(DRIFT_ALL),$(eval drift_$(t)_PYPATH := dv/tests/drift))

# SWEEPS OUTSIDE MAKE TEST
# drift_two_devices_signs and drift_clk4_signs run the two-device tests with a drift direction drawn per
# device, one new transaction every 150 cycles on average and at most 8 in flight. They stay out of
# TESTS and run by name, from run_seeds.sh.
DRIFT_SIGN_TESTS := two_devices clk4
DRIFT_SIGN_ARGS := +DRIFT_SIGNS=random +DRIFT_GAP=150 +DRIFT_OUTSTANDING=8
SWEEP_TESTS += $(addprefix drift_,$(addsuffix _signs,$(DRIFT_SIGN_TESTS)))
$(foreach t,$(DRIFT_SIGN_TESTS),$(eval drift_$(t)_signs_MODULE := test_drift_$(t))\
  $(eval drift_$(t)_signs_ARGS := $(DRIFT_SIGN_ARGS))$(eval drift_$(t)_signs_TOP := els_psramc)\
  $(eval drift_$(t)_signs_FLIST := dv/tests/top/files.f)$(eval drift_$(t)_signs_PYPATH := dv/tests/drift))

# drift_clk4_offered offers a transaction with probability 1/150 in every cycle, holds an offer that finds
# 8 in flight until one completes and draws the cycle of each device's first drift step. The offers exceed
# what the channels carry at clk/4, so they stay saturated through the window and the offers still held at
# its end are withdrawn.
SWEEP_TESTS += drift_clk4_offered
drift_clk4_offered_MODULE := test_drift_clk4
drift_clk4_offered_ARGS := $(DRIFT_SIGN_ARGS) +DRIFT_OFFER=cycle +DRIFT_PHASE=random
drift_clk4_offered_TOP := els_psramc
drift_clk4_offered_FLIST := dv/tests/top/files.f
drift_clk4_offered_PYPATH := dv/tests/drift

# drift_clk4_offered_flat holds the sensor code at its start value, with the predictor loaded as before
SWEEP_TESTS += drift_clk4_offered_flat
drift_clk4_offered_flat_MODULE := test_drift_clk4
drift_clk4_offered_flat_ARGS := $(drift_clk4_offered_ARGS) +DRIFT_SENSOR=flat
drift_clk4_offered_flat_TOP := els_psramc
drift_clk4_offered_flat_FLIST := dv/tests/top/files.f
drift_clk4_offered_flat_PYPATH := dv/tests/drift
