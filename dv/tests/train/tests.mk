# TRAINING TIME, one target per tap-size corner
TRAIN_TIME := train_time_28 train_time_40 train_time_52
TESTS += $(TRAIN_TIME)
$(foreach t,28 40 52,$(eval train_time_$(t)_MODULE := test_train_time))
$(foreach t,28 40 52,$(eval train_time_$(t)_ARGS := +TAP_PS=$(t)))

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
