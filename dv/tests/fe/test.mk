TOPLEVEL = npl_fe
COCOTB_TEST_MODULES = test_fe,test_mutants
