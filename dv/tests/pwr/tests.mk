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

# A MILLION-CYCLE DEEP POWER-DOWN AFTER THE RATE IS LEARNED, on the drift bench
TESTS += pwr_relock_long
pwr_relock_long_MODULE := test_pwr_relock_long
pwr_relock_long_TOP := els_psramc
pwr_relock_long_FLIST := dv/tests/top/files.f
pwr_relock_long_PYPATH := dv/tests/pwr

# PROBES AFTER pwr_req, at the make seed and at seeds 2 and 3, each over 24 scenarios. Seeds 4 to
# 20 take about 7 minutes each and are registered only with STRESS=1
PWR_PROBE := pwr_probe pwr_probe_s2 pwr_probe_s3
ifdef STRESS
PWR_PROBE += $(foreach s,$(shell seq 4 20),pwr_probe_s$(s))
endif
TESTS += $(PWR_PROBE)
$(foreach s,$(shell seq 4 20),$(eval pwr_probe_s$(s)_ARGS := +PROBE_SEED=$(s)))
$(foreach t,$(PWR_PROBE),$(eval $(t)_MODULE := test_pwr_probe))
$(foreach t,$(PWR_PROBE),$(eval $(t)_TOP := els_psramc))
$(foreach t,$(PWR_PROBE),$(eval $(t)_FLIST := dv/tests/top/files.f))
$(foreach t,$(PWR_PROBE),$(eval $(t)_PYPATH := dv/tests/pwr))
pwr_probe_s2_ARGS := +PROBE_SEED=2
pwr_probe_s3_ARGS := +PROBE_SEED=3

TESTS += pwr_sleep_cap
pwr_sleep_cap_MODULE := test_pwr_sleep_cap
pwr_sleep_cap_TOP := els_psramc
pwr_sleep_cap_FLIST := dv/tests/top/files.f
pwr_sleep_cap_PYPATH := dv/tests/pwr

TESTS += pwr_untracked
pwr_untracked_MODULE := test_pwr_untracked
pwr_untracked_TOP := els_psramc
pwr_untracked_FLIST := dv/tests/top/files.f
pwr_untracked_PYPATH := dv/tests/pwr

# A SLEEP CYCLE OF FIRMWARE CODES WRITTEN AFTER RESET
TESTS += pwr_fw_codes
pwr_fw_codes_MODULE := test_pwr_fw_codes
pwr_fw_codes_TOP := els_psramc
pwr_fw_codes_FLIST := dv/tests/top/files.f
pwr_fw_codes_PYPATH := dv/tests/pwr
