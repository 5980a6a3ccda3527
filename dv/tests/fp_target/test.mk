TOPLEVEL = npl_fp_target_tb
DUT = npl_fp
SOURCES = dv/tests/fp_target/npl_fp_target_tb.v
COCOTB_TEST_MODULES = test_fp_target,test_sts_attacks
