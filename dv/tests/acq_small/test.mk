TOPLEVEL = npl_acq
COCOTB_TEST_MODULES = test_acq_small
BUILD = small
PYTHONPATH_EXTRA = dv/tests/acq
