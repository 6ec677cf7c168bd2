TESTS += sys_port_unit
sys_port_unit_TOP := els_sys_port
sys_port_unit_MODULE := test_sys_port
sys_port_unit_FLIST := dv/unit/sys_port/files.f
sys_port_unit_PYPATH := dv/unit/sys_port
