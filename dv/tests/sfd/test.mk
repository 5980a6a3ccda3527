TOPLEVEL = npl_sfd
COCOTB_TEST_MODULES = test_sfd
