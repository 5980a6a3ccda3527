TOPLEVEL = npl_rrc
COCOTB_TEST_MODULES = test_rrc,test_sched
BUILD = small
PYTHONPATH_EXTRA = dv/tests/rrc
