TOPLEVEL = npl_sts_tb
DUT = npl_sts_tb
SOURCES = dv/tests/sts/npl_sts_tb.v
COCOTB_TEST_MODULES = test_sts,test_mutants
