# Ring and interrupt tests, run by test-top and vtest-top
DIRECTED_TESTS += ring_tail_chunks ring_full_counted ring_violation_full ring_error_restart ring_coalesce_count \
	ring_coalesce_timer
