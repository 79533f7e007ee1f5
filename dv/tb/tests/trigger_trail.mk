# Trigger tests with the read side trailing, run by test-top and vtest-top
DIRECTED_TESTS += trigger_trail_rearm trigger_trail_window_list trigger_trail_sfd_drops trigger_trail_clear
