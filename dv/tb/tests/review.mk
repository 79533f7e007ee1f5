# Second code review tests, run by test-top and vtest-top
DIRECTED_TESTS += review_bank_release review_bank_rx_reset review_discard_reset review_step_lost review_ring_disable \
	review_timeout_lost review_stream_load
