# TRAINING TIME, one target per tap-size corner
TRAIN_TIME := train_time_28 train_time_40 train_time_52
TESTS += $(TRAIN_TIME)
$(foreach t,28 40 52,$(eval train_time_$(t)_MODULE := test_train_time))
$(foreach t,28 40 52,$(eval train_time_$(t)_ARGS := +TAP_PS=$(t)))

# TRAINING TIME AT LATENCY 16, the slowest pattern read, fixed and variable
TRAIN_TIME_LAT := $(foreach m,fixed variable,$(foreach t,28 40 52,train_time_$(m)16_$(t)))
TRAIN_TIME += $(TRAIN_TIME_LAT)
TESTS += $(TRAIN_TIME_LAT)
$(foreach t,28 40 52,$(eval train_time_fixed16_$(t)_ARGS := +TAP_PS=$(t) +LAT=16 +VAR_LAT=0))
$(foreach t,28 40 52,$(eval train_time_variable16_$(t)_ARGS := +TAP_PS=$(t) +LAT=16 +VAR_LAT=1))
$(foreach t,$(TRAIN_TIME_LAT),$(eval $(t)_MODULE := test_train_time))

# TRAINING MODES, FAILURES, STORED SETS AND CORNER CASES
TRAIN_REST := train_modes train_fail train_tset train_corner
TESTS += $(TRAIN_REST)
train_modes_MODULE := test_train_modes
train_fail_MODULE := test_train_fail
train_tset_MODULE := test_train_tset
train_corner_MODULE := test_train_corner

$(foreach t,$(TRAIN_TIME) $(TRAIN_REST),$(eval $(t)_TOP := els_psramc))
$(foreach t,$(TRAIN_TIME) $(TRAIN_REST),$(eval $(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(TRAIN_TIME) $(TRAIN_REST),$(eval $(t)_PYPATH := dv/tests/train))

# CS# LIMIT FLOOR OF TRAINING AND SETS RESTORED AFTER A RESET
TRAIN_REVIEW := train_cs_floor train_restore
TESTS += $(TRAIN_REVIEW)
train_cs_floor_MODULE := test_train_cs_floor
train_restore_MODULE := test_train_restore
$(foreach t,$(TRAIN_REVIEW),$(eval $(t)_TOP := els_psramc))
$(foreach t,$(TRAIN_REVIEW),$(eval $(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(TRAIN_REVIEW),$(eval $(t)_PYPATH := dv/tests/train))

# TRAINED CENTRE AGAINST THE EYE CENTRE, FRESH EYES AT THREE TAP SIZES
TESTS += train_centre
train_centre_MODULE := test_train_centre
train_centre_TOP := els_psramc
train_centre_FLIST := dv/tests/top/files.f
train_centre_PYPATH := dv/tests/train

# WINDOW MEASUREMENT OF CODES WITHOUT REFERENCES, AND A TRAINING WITHOUT A COMMON WINDOW
TRAIN_MEASURE := train_fw_measure train_no_window
TESTS += $(TRAIN_MEASURE)
train_fw_measure_MODULE := test_train_fw_measure
train_no_window_MODULE := test_train_no_window
$(foreach t,$(TRAIN_MEASURE),$(eval $(t)_TOP := els_psramc))
$(foreach t,$(TRAIN_MEASURE),$(eval $(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(TRAIN_MEASURE),$(eval $(t)_PYPATH := dv/tests/train))

# FIRMWARE WRITES OF THE LIVE CODES AND THE WINDOW MEASUREMENT THEY QUEUE
TESTS += train_fw_rules
train_fw_rules_MODULE := test_train_fw_rules
train_fw_rules_TOP := els_psramc
train_fw_rules_FLIST := dv/tests/top/files.f
train_fw_rules_PYPATH := dv/tests/train

# NO COMMON WINDOW IN THE MEASUREMENT OF A SET LOAD AND OF A FIRMWARE WRITE
TESTS += train_measure_no_window
train_measure_no_window_MODULE := test_train_measure_no_window
train_measure_no_window_TOP := els_psramc
train_measure_no_window_FLIST := dv/tests/top/files.f
train_measure_no_window_PYPATH := dv/tests/train

# A SWITCH BACK ONTO A SET RESTORED AFTER A RESET
TESTS += train_restore_back
train_restore_back_MODULE := test_train_restore_back
train_restore_back_TOP := els_psramc
train_restore_back_FLIST := dv/tests/top/files.f
train_restore_back_PYPATH := dv/tests/train

# EYES IN THE MIDDLE OF THE TAP RANGE AT SMALL TAP SIZES, AND A RESTORED SET AFTER A RESET
TRAIN_RANGE := train_mid_eye train_restore_switch
TESTS += $(TRAIN_RANGE)
train_mid_eye_MODULE := test_train_mid_eye
train_restore_switch_MODULE := test_train_restore_switch
$(foreach t,$(TRAIN_RANGE),$(eval $(t)_TOP := els_psramc))
$(foreach t,$(TRAIN_RANGE),$(eval $(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(TRAIN_RANGE),$(eval $(t)_PYPATH := dv/tests/train))
