TESTS += trk_unit
trk_unit_TOP := els_trk
trk_unit_MODULE := test_trk
trk_unit_PYPATH := dv/unit/trk
trk_unit_FLIST := dv/unit/trk/trk.f
