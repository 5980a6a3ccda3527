TOPLEVEL = npl_pay_vit
COCOTB_TEST_MODULES = test_viterbi
