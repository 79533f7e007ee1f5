# Statistics tests, run by test-top and vtest-top
DIRECTED_TESTS +=
