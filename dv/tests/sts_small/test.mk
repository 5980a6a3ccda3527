include dv/tests/sts/test.mk
BUILD = small
PYTHONPATH_EXTRA = dv/tests/sts
