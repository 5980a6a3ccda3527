KIND = pytest
PYTEST_PATHS = dv/tests/model
PYTHONPATH_EXTRA = dv/model
