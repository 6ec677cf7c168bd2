TESTS += trk_unit
trk_unit_TOP := els_trk
trk_unit_MODULE := test_trk
trk_unit_PYPATH := dv/unit/trk
trk_unit_FLIST := dv/unit/trk/trk.f

TESTS += trk_probe_unit
trk_probe_unit_TOP := tb_trk_probe
trk_probe_unit_MODULE := test_trk_probe
trk_probe_unit_PYPATH := dv/unit/trk
trk_probe_unit_FLIST := dv/unit/trk/trk_probe.f
