TOPLEVEL = npl_rrc_pick
COCOTB_TEST_MODULES = test_rrc_pick
PARAMS = SESSIONS=1
PYTHONPATH_EXTRA = dv/tests/rrc_pick
