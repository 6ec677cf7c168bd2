TESTS += train_unit
train_unit_TOP := els_chan
train_unit_MODULE := test_train
train_unit_FLIST := dv/unit/train/train.f
train_unit_PYPATH := dv/unit/train

TESTS += train_step1_unit
train_step1_unit_TOP := els_chan
train_step1_unit_MODULE := test_train_step1
train_step1_unit_FLIST := dv/unit/train/train.f
train_step1_unit_PYPATH := dv/unit/train

TESTS += train_slot_unit
train_slot_unit_TOP := els_chan
train_slot_unit_MODULE := test_train_slot
train_slot_unit_FLIST := dv/unit/train/train.f
train_slot_unit_PYPATH := dv/unit/train
