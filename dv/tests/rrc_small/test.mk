TOPLEVEL = npl_rrc
COCOTB_TEST_MODULES = test_rrc
BUILD = small
PYTHONPATH_EXTRA = dv/tests/rrc
