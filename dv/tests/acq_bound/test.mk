KIND = pytest
PYTEST_PATHS = dv/tests/acq_bound/test_acq_bound.py
