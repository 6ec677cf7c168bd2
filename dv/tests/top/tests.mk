TESTS += top_smoke
top_smoke_TOP := els_psramc
top_smoke_MODULE := test_smoke
top_smoke_FLIST := dv/tests/top/files.f
top_smoke_PYPATH := dv/tests/top
top_smoke_RANDOM_INIT := 1

TESTS += top_dev_order
top_dev_order_TOP := els_psramc
top_dev_order_MODULE := test_dev_order
top_dev_order_FLIST := dv/tests/top/files.f
top_dev_order_PYPATH := dv/tests/top
top_dev_order_RANDOM_INIT := 1

TESTS += top_cs_limit
top_cs_limit_TOP := els_psramc
top_cs_limit_MODULE := test_cs_limit
top_cs_limit_FLIST := dv/tests/top/files.f
top_cs_limit_PYPATH := dv/tests/top

TESTS += top_wrap_split
top_wrap_split_TOP := els_psramc
top_wrap_split_MODULE := test_wrap_split
top_wrap_split_FLIST := dv/tests/top/files.f
top_wrap_split_PYPATH := dv/tests/top

TESTS += top_page_split
top_page_split_TOP := els_psramc
top_page_split_MODULE := test_page_split
top_page_split_FLIST := dv/tests/top/files.f
top_page_split_PYPATH := dv/tests/top

TESTS += top_rwds_pause
top_rwds_pause_TOP := els_psramc
top_rwds_pause_MODULE := test_rwds_pause
top_rwds_pause_FLIST := dv/tests/top/files.f
top_rwds_pause_PYPATH := dv/tests/top

TESTS += top_no_rwds
top_no_rwds_TOP := els_psramc
top_no_rwds_MODULE := test_no_rwds
top_no_rwds_FLIST := dv/tests/top/files.f
top_no_rwds_PYPATH := dv/tests/top

TESTS += top_merge
top_merge_TOP := els_psramc
top_merge_MODULE := test_merge
top_merge_FLIST := dv/tests/top/files.f
top_merge_PYPATH := dv/tests/top

TESTS += top_mnt
top_mnt_TOP := els_psramc
top_mnt_MODULE := test_mnt
top_mnt_FLIST := dv/tests/top/files.f
top_mnt_PYPATH := dv/tests/top

TESTS += top_latency
top_latency_TOP := els_psramc
top_latency_MODULE := test_latency
top_latency_FLIST := dv/tests/top/files.f
top_latency_PYPATH := dv/tests/top

TESTS += top_eye
top_eye_TOP := els_psramc
top_eye_MODULE := test_eye
top_eye_FLIST := dv/tests/top/files.f
top_eye_PYPATH := dv/tests/top

TESTS += top_reset
top_reset_TOP := els_psramc
top_reset_MODULE := test_reset
top_reset_FLIST := dv/tests/top/files.f
top_reset_PYPATH := dv/tests/top
top_reset_RANDOM_INIT := 1

TESTS += top_rules
top_rules_TOP := els_psramc
top_rules_MODULE := test_rules
top_rules_FLIST := dv/tests/top/files.f
top_rules_PYPATH := dv/tests/top

TESTS += top_review
top_review_TOP := els_psramc
top_review_MODULE := test_review
top_review_FLIST := dv/tests/top/files.f
top_review_PYPATH := dv/tests/top

TESTS += top_trk_limit
top_trk_limit_TOP := els_psramc
top_trk_limit_MODULE := test_trk_limit
top_trk_limit_FLIST := dv/tests/top/files.f
top_trk_limit_PYPATH := dv/tests/top

TESTS += top_cs_high_time
top_cs_high_time_TOP := els_psramc
top_cs_high_time_MODULE := test_cs_high_time
top_cs_high_time_FLIST := dv/tests/top/files.f
top_cs_high_time_PYPATH := dv/tests/top

TESTS += top_reset_return
top_reset_return_TOP := els_psramc
top_reset_return_MODULE := test_reset_return
top_reset_return_FLIST := dv/tests/top/files.f
top_reset_return_PYPATH := dv/tests/top

TESTS += top_burst_codes
top_burst_codes_TOP := els_psramc
top_burst_codes_MODULE := test_burst_codes
top_burst_codes_FLIST := dv/tests/top/files.f
top_burst_codes_PYPATH := dv/tests/top

TESTS += top_rwds_short_pause
top_rwds_short_pause_TOP := els_psramc
top_rwds_short_pause_MODULE := test_rwds_short_pause
top_rwds_short_pause_FLIST := dv/tests/top/files.f
top_rwds_short_pause_PYPATH := dv/tests/top

TESTS += top_read_resume
top_read_resume_TOP := els_psramc
top_read_resume_MODULE := test_read_resume
top_read_resume_FLIST := dv/tests/top/files.f
top_read_resume_PYPATH := dv/tests/top

TESTS += top_page_end_pause
top_page_end_pause_TOP := els_psramc
top_page_end_pause_MODULE := test_page_end_pause
top_page_end_pause_FLIST := dv/tests/top/files.f
top_page_end_pause_PYPATH := dv/tests/top

# The same test on the build with the buffer RAM macro
TESTS += top_reset_return_macro
top_reset_return_macro_TOP := els_psramc
top_reset_return_macro_MODULE := test_reset_return
top_reset_return_macro_FLIST := dv/tests/top/files.f
top_reset_return_macro_PYPATH := dv/tests/top
top_reset_return_macro_ARGS := -DELS_RAM_MACRO $(ROOT)/dv/macros/fakeregfile_128x64.v

TESTS += top_mixed_hmin
top_mixed_hmin_TOP := els_psramc
top_mixed_hmin_MODULE := test_mixed_hmin
top_mixed_hmin_FLIST := dv/tests/top/files.f
top_mixed_hmin_PYPATH := dv/tests/top

TESTS += top_live_code_writes
top_live_code_writes_TOP := els_psramc
top_live_code_writes_MODULE := test_live_code_writes
top_live_code_writes_FLIST := dv/tests/top/files.f
top_live_code_writes_PYPATH := dv/tests/top
