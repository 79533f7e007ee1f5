# Alarm latency tests, run by test-top and vtest-top
ALARM_SNAPS := 64 128 192 256
DIRECTED_TESTS += $(foreach mode,one all busy,$(addprefix alarm_lane7_$(mode)_,$(ALARM_SNAPS))) \
	alarm_10g_snap256 alarm_1g_snap256 xtap_alarm_1g_snap256
