# Port activation tests, run by test-top and vtest-top
DIRECTED_TESTS += port_toggle rx_clock_stop
