TESTS += xip_unit
xip_unit_TOP := els_xip
xip_unit_MODULE := test_xip
xip_unit_FLIST := dv/unit/xip/xip_unit.f
xip_unit_PYPATH := dv/unit/xip
