# Schedule tests, run by test-top and vtest-top
DIRECTED_TESTS += sched_codes sched_change_traffic
