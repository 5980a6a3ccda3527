KIND = pytest
PYTEST_PATHS = dv/tests/slip_bound/test_slip_bound.py
