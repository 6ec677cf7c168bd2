TESTS += regs_unit
regs_unit_TOP := tb_regs
regs_unit_MODULE := test_regs
regs_unit_FLIST := dv/unit/regs/regs.f
regs_unit_PYPATH := dv/unit/regs
