TOPLEVEL = npl_rrc_tof
COCOTB_TEST_MODULES = test_rrc_tof
