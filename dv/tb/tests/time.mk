# Time base tests, run by test-top and vtest-top
DIRECTED_TESTS += pps_in pps_out rate_adjust step_forward step_busy step_record_wait step_record_discard
