KIND = pytest
PYTEST_PATHS = dv/tests/pay_loop
PYTHONPATH_EXTRA = dv/model dv/tests/pay_loop
