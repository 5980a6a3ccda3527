TOPLEVEL = npl_sts_key_tb
DUT = npl_sts_key_tb
SOURCES = dv/tests/sts_key/npl_sts_key_tb.v
PYTHONPATH_EXTRA = dv/tests/sts dv/tests/key
COCOTB_TEST_MODULES = test_sts_key
