# Change lead tests of schedule commits, run by test-top and vtest-top
DIRECTED_TESTS += lead_straddle_1g lead_held_10g lead_held_1g lead_end_1g lead_boundary
