KIND = pytest
PYTEST_PATHS = dv/tests/regs_h
