DRIFT_TESTS := fixed variable sensor clk4 rules trk_error starve sleep reset
TESTS += $(addprefix drift_,$(DRIFT_TESTS))

$(foreach t,$(DRIFT_TESTS),$(eval drift_$(t)_TOP := els_psramc))
$(foreach t,$(DRIFT_TESTS),$(eval drift_$(t)_MODULE := test_drift_$(t)))
$(foreach t,$(DRIFT_TESTS),$(eval drift_$(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(DRIFT_TESTS),$(eval drift_$(t)_PYPATH := dv/tests/drift))
