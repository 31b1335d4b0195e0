UNIT_TESTS += test-regs-header

test-regs-header:
	$(PYTHON) dv/units/regs/check_header.py --root .
