TOPLEVEL = npl_fp
COCOTB_TEST_MODULES = test_fp,test_mutants
