TOPLEVEL = npl_acq
COCOTB_TEST_MODULES = test_acq_mf,test_acq_search,test_mutants,test_acq_short
