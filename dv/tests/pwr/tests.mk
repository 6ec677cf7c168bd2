TESTS += pwr_entry pwr_wake pwr_reset pwr_relock pwr_sparse pwr_xip

pwr_entry_MODULE := test_pwr_entry
pwr_wake_MODULE := test_pwr_wake
pwr_reset_MODULE := test_pwr_reset
pwr_relock_MODULE := test_pwr_relock
pwr_sparse_MODULE := test_pwr_sparse
pwr_xip_MODULE := test_pwr_xip

$(foreach t,entry wake reset relock sparse xip,$(eval pwr_$(t)_TOP := els_psramc))
$(foreach t,entry wake reset relock sparse xip,$(eval pwr_$(t)_FLIST := dv/tests/top/files.f))
$(foreach t,entry wake reset relock sparse xip,$(eval pwr_$(t)_PYPATH := dv/tests/pwr))
