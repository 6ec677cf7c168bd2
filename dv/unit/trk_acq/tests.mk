TESTS += trk_acq_unit
trk_acq_unit_TOP := els_trk_cs
trk_acq_unit_MODULE := test_trk_acq
trk_acq_unit_PYPATH := dv/unit/trk_acq
trk_acq_unit_FLIST := dv/unit/trk_acq/trk_acq.f
