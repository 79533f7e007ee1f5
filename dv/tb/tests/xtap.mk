# Cross-tap matching tests, run by test-top and vtest-top
DIRECTED_TESTS += xtap_forward xtap_inject xtap_sr5 xtap_long_frame xtap_alarm_10g xtap_alarm_1g
