include dv/tests/tx/test.mk
BUILD = small
PYTHONPATH_EXTRA = dv/tests/tx
