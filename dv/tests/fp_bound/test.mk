KIND = pytest
PYTEST_PATHS = dv/tests/fp_bound/test_fp_bound.py
