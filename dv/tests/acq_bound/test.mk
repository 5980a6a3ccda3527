KIND = pytest
PYTEST_PATHS = dv/tests/acq_bound/test_acq_bound.py
PYTHONPATH_EXTRA = dv/tests/acq_target dv/tests/acq
