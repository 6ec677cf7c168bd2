TESTS += pwr_unit
pwr_unit_TOP := els_pwr
pwr_unit_MODULE := test_pwr
pwr_unit_FLIST := dv/unit/pwr/pwr.f
pwr_unit_PYPATH := dv/unit/pwr
