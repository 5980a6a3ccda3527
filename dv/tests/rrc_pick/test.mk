TOPLEVEL = npl_rrc_pick
COCOTB_TEST_MODULES = test_rrc_pick
