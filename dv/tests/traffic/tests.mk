TESTS += traffic_ports traffic_xip traffic_chain traffic_reset traffic_random traffic_bw

traffic_ports_MODULE := test_ports
traffic_xip_MODULE := test_xip
traffic_chain_MODULE := test_chain
traffic_reset_MODULE := test_reset_traffic
traffic_random_MODULE := test_random
traffic_bw_MODULE := test_bandwidth

$(foreach t,ports xip chain reset random bw,$(eval traffic_$(t)_TOP := els_psramc))
$(foreach t,ports xip chain reset random bw,$(eval traffic_$(t)_FLIST := dv/tests/top/files.f))
$(foreach t,ports xip chain reset random bw,$(eval traffic_$(t)_PYPATH := dv/tests/traffic))

# TRAFFIC ACCEPTED BEFORE A RATIO SWITCH WHOSE TRAINING FAILS
TESTS += traffic_ratio_fail
traffic_ratio_fail_MODULE := test_ratio_fail
traffic_ratio_fail_TOP := els_psramc
traffic_ratio_fail_FLIST := dv/tests/top/files.f
traffic_ratio_fail_PYPATH := dv/tests/traffic
