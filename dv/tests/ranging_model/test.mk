KIND = pytest
PYTEST_PATHS = dv/tests/ranging_model
PYTHONPATH_EXTRA = dv/model dv/tests/top_ranging
