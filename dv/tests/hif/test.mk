TOPLEVEL = npl_hif
COCOTB_TEST_MODULES = test_hif
