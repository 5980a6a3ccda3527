include dv/tests/fe/test.mk
BUILD = wide
PYTHONPATH_EXTRA = dv/tests/fe
