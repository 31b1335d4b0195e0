UNIT_TESTS += test-model

test-model:
	cd dv/model && $(PYTHON) tests/run.py --seed $(SEED)
