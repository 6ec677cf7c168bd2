TESTS += common_unit
common_unit_TOP := els_rst_sync
common_unit_MODULE := test_common
common_unit_FLIST := dv/unit/common/common.f
common_unit_PYPATH := dv/unit/common
