include dv/tests/trk/test.mk
BUILD = small
PYTHONPATH_EXTRA = dv/tests/trk
