# Schedule tests, run by test-top and vtest-top
DIRECTED_TESTS += sched_codes sched_change_traffic sched_17_steps sched_last_close sched_last_short_cycle sched_last_open_none \
	sched_last_switch sched_last_on_close \
	sched_last_saturate_zero sched_exact_placed
