TESTS += pred_unit
pred_unit_TOP := els_pred
pred_unit_MODULE := test_pred
pred_unit_FLIST := dv/unit/pred/pred.f
pred_unit_PYPATH := dv/unit/pred
pred_unit_RANDOM_INIT := 1
