include dv/tests/hif/test.mk
BUILD = small
PYTHONPATH_EXTRA = dv/tests/hif
