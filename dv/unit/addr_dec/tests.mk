TESTS += addr_dec_unit
addr_dec_unit_TOP := els_addr_dec
addr_dec_unit_MODULE := test_addr_dec
addr_dec_unit_FLIST := dv/unit/addr_dec/addr_dec.f
addr_dec_unit_PYPATH := dv/unit/addr_dec

TESTS += addr_dec_reset
addr_dec_reset_TOP := els_addr_dec
addr_dec_reset_MODULE := test_addr_dec_reset
addr_dec_reset_FLIST := dv/unit/addr_dec/addr_dec.f
addr_dec_reset_PYPATH := dv/unit/addr_dec
