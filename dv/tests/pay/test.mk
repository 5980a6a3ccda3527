TOPLEVEL = npl_pay
COCOTB_TEST_MODULES = test_pay,test_pay_sts
