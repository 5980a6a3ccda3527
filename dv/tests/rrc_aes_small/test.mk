TOPLEVEL = npl_rrc_aes_tb
SOURCES = dv/tests/rrc_aes/npl_rrc_aes_tb.v
COCOTB_TEST_MODULES = test_rrc_aes
BUILD = small
PYTHONPATH_EXTRA = dv/tests/rrc_aes
