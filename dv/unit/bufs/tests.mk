TESTS += bufs_unit
bufs_unit_TOP := tb_bufs
bufs_unit_MODULE := test_bufs
bufs_unit_FLIST := dv/unit/bufs/bufs.f
bufs_unit_PYPATH := dv/unit/bufs
