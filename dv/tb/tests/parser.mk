# Parser field tests, run by test-top and vtest-top
DIRECTED_TESTS += parser_fields

.PHONY: traffic-parser

# Regenerate the parser traffic
traffic-parser:
	$(PYTHON) $(CASES_DIR)/gen_parser.py --out $(CASES_DIR)
