# Alarm latency tests at a late stream key and at a near switch, run by test-top and vtest-top
DIRECTED_TESTS += alarm_late_key_1g alarm_late_key_10g alarm_late_key_10g_all alarm_near_switch_1g alarm_near_switch_10g \
	alarm_near_switch_held_1g alarm_near_switch_held_10g
