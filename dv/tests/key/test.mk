TOPLEVEL = npl_key
COCOTB_TEST_MODULES = test_key,test_mutants,test_key_block
