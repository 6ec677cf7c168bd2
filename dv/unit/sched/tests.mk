TESTS += sched_unit
sched_unit_TOP := els_sched
sched_unit_MODULE := test_sched
sched_unit_FLIST := dv/unit/sched/sched.f
sched_unit_PYPATH := dv/unit/sched
