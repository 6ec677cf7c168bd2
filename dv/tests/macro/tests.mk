# REGISTER-FILE MACRO BUILD
# The buffers as synthesis and layout deliver them, on the register-file macro (ELS_RAM_MACRO)
# with its simulation model, under the buffer unit test and four top-level tests
MACRO_TESTS := bufs_unit top_smoke traffic_ports top_mixed_hmin
TESTS += $(addsuffix _macro,$(MACRO_TESTS))
bufs_unit_macro_FLIST := dv/tests/macro/bufs.f
top_smoke_macro_FLIST := dv/tests/macro/top.f
traffic_ports_macro_FLIST := dv/tests/macro/top.f
top_mixed_hmin_macro_FLIST := dv/tests/macro/top.f
$(foreach t,$(MACRO_TESTS),$(foreach v,TOP MODULE PYPATH ARGS,\
  $(eval $(t)_macro_$(v) = $$($(t)_$(v)))))
