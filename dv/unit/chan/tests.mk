TESTS += chan_unit
chan_unit_TOP := els_chan
chan_unit_MODULE := test_chan
chan_unit_FLIST := dv/unit/chan/chan.f
chan_unit_PYPATH := dv/unit/chan

TESTS += chan_path_unit
chan_path_unit_TOP := tb_chan_path
chan_path_unit_MODULE := test_chan_path
chan_path_unit_FLIST := dv/unit/chan/chan_path.f
chan_path_unit_PYPATH := dv/unit/chan

TESTS += chan_allow_unit
chan_allow_unit_TOP := els_chan
chan_allow_unit_MODULE := test_chan_allow
chan_allow_unit_FLIST := dv/unit/chan/chan.f
chan_allow_unit_PYPATH := dv/unit/chan
