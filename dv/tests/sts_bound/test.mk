KIND = pytest
PYTEST_PATHS = dv/tests/sts_bound/test_sts_bound.py
