TESTS += pred_rtl_unit
pred_rtl_unit_TOP := els_pred
pred_rtl_unit_MODULE := test_pred_rtl
pred_rtl_unit_FLIST := dv/unit/pred_rtl/pred_rtl.f
pred_rtl_unit_PYPATH := dv/unit/pred_rtl
