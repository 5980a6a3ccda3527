include dv/tests/fe/test.mk
BUILD = small
PYTHONPATH_EXTRA = dv/tests/fe
