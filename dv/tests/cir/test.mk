TOPLEVEL = npl_cir
COCOTB_TEST_MODULES = test_cir
