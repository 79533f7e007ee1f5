# Specification cases, run by test-top and vtest-top
DIRECTED_TESTS += spec_violation_drops spec_violation_drops_full spec_restart_running spec_commit_refused spec_gcl_busy spec_trig_fired
